// LLR buffer checks: port A reads against writes, and their address range
module lmt_llr_buffer_chk
  import lmt_pkg::*;
#(
  parameter int DEPTH  = BUF_DEPTH_DL,
  parameter bit READ_A = 1'b0
) (
  input logic clk,
  input logic [BUF_BANKS-1:0] wr_en,
  input logic [BUF_BANKS-1:0] rd_a_en,
  input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] rd_a_addr
);

  // The buffer has no reset, so these checks run from the first clock edge,
  // and the testbenches assert reset before it. The write enables come from
  // reset control state. A port A read also derives from the gather counters,
  // which have no reset, but it is gated by the walk state of rate recovery,
  // which is reset, and a job start loads the counters before its walk runs.
  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_bank
    // port A of a bank either writes or reads in one cycle
    a_read_a_no_write :
    assert property (@(posedge clk) !(wr_en[bank] && rd_a_en[bank]));

    // port A reads stay inside the bank, and only a READ_A buffer has them
    if (READ_A) begin : g_read_a
      a_read_a_range :
      assert property (@(posedge clk) rd_a_en[bank] |-> rd_a_addr[bank] < BUF_BANK_ADDR_W'(DEPTH));
    end else begin : g_no_read_a
      logic unused_addr;
      assign unused_addr = ^rd_a_addr[bank];

      a_read_a_off :
      assert property (@(posedge clk) !rd_a_en[bank]);
    end
  end

endmodule

bind lmt_llr_buffer lmt_llr_buffer_chk #(
  .DEPTH (DEPTH),
  .READ_A(READ_A)
) u_lmt_llr_buffer_chk (
  .clk(clk),
  .wr_en(wr_en),
  .rd_a_en(rd_a_en),
  .rd_a_addr(rd_a_addr)
);
