// Checker for lmt_llr_ingest: stream handshake, buffer ownership, entry state, packet timeout
module lmt_llr_ingest_chk
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic s_axis_tready,
  input logic [BUF_BANKS-1:0] ing_buf_wr_en,
  input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] ing_buf_wr_addr,
  input logic buf_busy_q,
  input logic ctrl_ing_buf_release,
  input logic csr_fe_jobq_pop,
  input logic [JOBQ_DEPTH-1:0] csr_fe_jobq_valid,
  input logic [JOBQ_DEPTH-1:0] bound_q,
  input logic [JOBQ_DEPTH-1:0] missing_q,
  input logic [JOBQ_DEPTH-1:0] ended_q,
  input logic ing_csr_pkt_active,
  input logic pkt_bound_q,
  input logic pkt_entry_q,
  input logic timeout_count,
  input logic [TIMEOUT_CNT_W-1:0] timeout_cnt_q,
  input logic [TIMEOUT_CNT_W-1:0] timeout_limit,
  input logic ing_csr_missing,
  input logic ing_ctrl_close
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // no ready while in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  // the buffer is written only by its owner, inside one packet's space
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ing_buf_wr_en != '0 |-> buf_busy_q);
  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_bank
    a_write_in_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ing_buf_wr_en[bank] |-> ing_buf_wr_addr[bank] < BUF_BANK_ADDR_W'(BUF_DEPTH_DL));
  end
  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ctrl_ing_buf_release |-> buf_busy_q);

  // the search of a packet in progress stays in the queue
  a_packet_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ing_csr_pkt_active && pkt_bound_q && csr_fe_jobq_pop |-> pkt_entry_q);

  // A counted cycle at or past the limit closes the search at once and restarts
  // the count. The limit can drop below the count when PKT_TIMEOUT is written.
  a_timeout_closes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    timeout_count && timeout_cnt_q >= timeout_limit |-> ing_csr_missing);
  a_timeout_restarts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    timeout_count && timeout_cnt_q >= timeout_limit |=> timeout_cnt_q == '0);

  // The head search is closed in the cycle that the controller sees, and it is
  // never the search that leaves the queue then.
  a_head_close :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ing_ctrl_close |-> ing_csr_missing && !csr_fe_jobq_pop && !missing_q[0]);
  a_head_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ing_ctrl_close |=> missing_q[0]);

  // entry state belongs to queued searches only
  for (genvar entry = 0; entry < JOBQ_DEPTH; entry++) begin : g_entry
    a_state_queued :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !csr_fe_jobq_valid[entry] |-> !bound_q[entry] && !missing_q[entry] && !ended_q[entry]);
    a_bound_or_missing :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(bound_q[entry] && missing_q[entry]));
    a_ended_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ended_q[entry] |-> bound_q[entry]);
  end

endmodule

bind lmt_llr_ingest lmt_llr_ingest_chk u_chk (.*);
