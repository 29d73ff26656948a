// LLR buffer checks of the uplink top: bank occupancy and read-write collisions
module lmt_ul_top_chk
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic [BUF_BANKS-1:0] fe_buf_wr_en,
  input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] fe_buf_wr_addr,
  input logic [BUF_BANKS-1:0] core_buf_rd_en,
  input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] core_buf_rd_addr
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_bank
    // the triangle layout stays inside the 1,152 entries of a bank
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fe_buf_wr_en[bank] |-> fe_buf_wr_addr[bank] < BUF_BANK_ADDR_W'(BUF_DEPTH_UL));
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_buf_rd_en[bank] |-> core_buf_rd_addr[bank] < BUF_BANK_ADDR_W'(BUF_DEPTH_UL));

    // the two-port macros leave a read of the entry being written undefined
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fe_buf_wr_en[bank] && core_buf_rd_en[bank]
      |-> fe_buf_wr_addr[bank] != core_buf_rd_addr[bank]);
  end

endmodule

bind lmt_ul lmt_ul_top_chk u_lmt_ul_top_chk (
  .clk(clk),
  .rst_n(rst_sync_n),
  .fe_buf_wr_en(fe_buf_wr_en),
  .fe_buf_wr_addr(fe_buf_wr_addr),
  .core_buf_rd_en(core_buf_rd_en),
  .core_buf_rd_addr(core_buf_rd_addr)
);
