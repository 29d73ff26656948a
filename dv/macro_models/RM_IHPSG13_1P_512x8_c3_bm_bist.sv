// Own behavioral model of the SG13G2 macro interface for simulation

module RM_IHPSG13_1P_512x8_c3_bm_bist (
  input logic A_CLK,
  input logic A_MEN,
  input logic A_WEN,
  input logic A_REN,
  input logic [8:0] A_ADDR,
  input logic [7:0] A_DIN,
  input logic A_DLY,
  output logic [7:0] A_DOUT,
  input logic [7:0] A_BM,
  input logic A_BIST_CLK,
  input logic A_BIST_EN,
  input logic A_BIST_MEN,
  input logic A_BIST_WEN,
  input logic A_BIST_REN,
  input logic [8:0] A_BIST_ADDR,
  input logic [7:0] A_BIST_DIN,
  input logic [7:0] A_BIST_BM
);

  lmt_sram_1p_model #(
    .ADDR_W(9),
    .DATA_W(8)
  ) u_model (
    .*
  );

endmodule
