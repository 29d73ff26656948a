// LLR buffer: eight two-port banks
module lmt_llr_buffer
  import lmt_pkg::*;
#(
  parameter int DEPTH = BUF_DEPTH_DL,
  parameter bit IHP_MACRO = 1'b0
) (
  input  logic clk,

  input  logic [BUF_BANKS-1:0] wr_en,
  input  logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] wr_addr,
  input  logic [BUF_BANKS-1:0][LLR_CH_W-1:0] wr_llr,

  input  logic [BUF_BANKS-1:0] rd_en,
  input  logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] rd_addr,
  output logic [BUF_BANKS-1:0][LLR_CH_W-1:0] rd_llr
);

endmodule
