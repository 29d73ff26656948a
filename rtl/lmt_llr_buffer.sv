// LLR buffer: eight two-port banks, each read through port B and, with READ_A, port A too
module lmt_llr_buffer
  import lmt_pkg::*;
#(
  parameter int DEPTH = BUF_DEPTH_DL,
  parameter bit IHP_MACRO = 1'b0,
  parameter bit READ_A = 1'b0
) (
  input logic clk,

  input logic [BUF_BANKS-1:0] wr_en,
  input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] wr_addr,
  input logic [BUF_BANKS-1:0][LLR_CH_W-1:0] wr_llr,

  input logic [BUF_BANKS-1:0] rd_en,
  input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] rd_addr,
  output logic [BUF_BANKS-1:0][LLR_CH_W-1:0] rd_llr,

  input logic [BUF_BANKS-1:0] rd_a_en,
  input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] rd_a_addr,
  output logic [BUF_BANKS-1:0][LLR_CH_W-1:0] rd_a_llr
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_bank
    lmt_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(LLR_CH_W),
      .IHP_MACRO(IHP_MACRO),
      .A_READ(READ_A)
    ) u_ram (
      .clk(clk),
      .wr_en(wr_en[bank]),
      .wr_addr(wr_addr[bank][ADDR_W-1:0]),
      .wr_data(wr_llr[bank]),
      .rd_en(rd_en[bank]),
      .rd_addr(rd_addr[bank][ADDR_W-1:0]),
      .rd_data(rd_llr[bank]),
      .rd_a_en(rd_a_en[bank]),
      .rd_a_addr(rd_a_addr[bank][ADDR_W-1:0]),
      .rd_a_data(rd_a_llr[bank])
    );
  end

  // upper address bits are spare when DEPTH is a power of two
  if (ADDR_W < BUF_BANK_ADDR_W) begin : g_spare
    logic unused_addr;
    always_comb begin
      unused_addr = 1'b0;
      for (int bank = 0; bank < BUF_BANKS; bank++) begin
        unused_addr ^= ^wr_addr[bank][BUF_BANK_ADDR_W-1:ADDR_W];
        unused_addr ^= ^rd_addr[bank][BUF_BANK_ADDR_W-1:ADDR_W];
        unused_addr ^= ^rd_a_addr[bank][BUF_BANK_ADDR_W-1:ADDR_W];
      end
    end
  end

endmodule
