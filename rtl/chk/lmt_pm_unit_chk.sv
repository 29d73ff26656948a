// PM unit handshake, pipeline and list checks
module lmt_pm_unit_chk
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic seq_dp_abort,
  input logic discard_q,
  input logic pm_crc_dec_valid,
  input logic crc_pm_dec_ready,
  input lmt_dec_t pm_crc_dec,
  input logic queue_push,
  input logic queue_in_ready,
  input logic pm_dp_commit_valid,
  input logic pm_dp_commit_fork,
  input logic [L_MAX-1:0][SLOT_W-1:0] commit_src_slot,
  input logic front_reduce,
  input logic front_next,
  input logic fork_sort_q,
  input logic fork_merge_q,
  input logic fork_set_q,
  input logic fork_out_q,
  input logic leaf_s1_fork,
  input logic hold_q,
  input logic [2:0] flight_q,
  input logic flight_up,
  input logic sel_valid,
  input logic [L_MAX-1:0] sel_pos_valid,
  input logic [L_MAX-1:0][PM_W-1:0] sel_pm
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // decisions held until taken, unless an abort empties the queue
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_crc_dec_valid && !crc_pm_dec_ready && !seq_dp_abort
    |=> (pm_crc_dec_valid && $stable(
      pm_crc_dec
  )) || discard_q);

  // the sequencer hold leaves room for every leaf in flight
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_push |-> queue_in_ready);

  // no leaf commits while an aborted job empties its queue
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_dp_commit_valid |-> !discard_q);

  // one fork step in flight, and a new leaf only once the last one has committed
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    front_reduce |-> !front_next && !fork_sort_q && !fork_merge_q && !fork_set_q && !fork_out_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) leaf_s1_fork |-> !hold_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flight_up |-> flight_q != '1);

  // an R0 commit moves no path
  for (genvar q = 0; q < L_MAX; q++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pm_dp_commit_valid && !pm_dp_commit_fork |-> commit_src_slot[q] == SLOT_W'(q));
  end

  // survivors fill list positions from 0, renormalized and in metric order
  for (genvar p = 0; p + 1 < L_MAX; p++) begin : g_pos
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sel_valid && sel_pos_valid[p+1] |-> sel_pos_valid[p] && sel_pm[p] <= sel_pm[p+1]);
  end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sel_valid |-> sel_pos_valid[0] && sel_pm[0] == '0);

endmodule

bind lmt_pm_unit lmt_pm_unit_chk u_lmt_pm_unit_chk (
  .clk(clk),
  .rst_n(rst_n),
  .seq_dp_abort(seq_dp_abort),
  .discard_q(u_commit.discard_q),
  .pm_crc_dec_valid(pm_crc_dec_valid),
  .crc_pm_dec_ready(crc_pm_dec_ready),
  .pm_crc_dec(pm_crc_dec),
  .queue_push(u_commit.queue_push),
  .queue_in_ready(u_commit.queue_in_ready),
  .pm_dp_commit_valid(pm_dp_commit_valid),
  .pm_dp_commit_fork(pm_dp_commit_fork),
  .commit_src_slot(pm_dp_commit.src_slot),
  .front_reduce(u_ctrl.front_reduce),
  .front_next(front_next),
  .fork_sort_q(u_ctrl.fork_sort_q),
  .fork_merge_q(u_ctrl.fork_merge_q),
  .fork_set_q(u_ctrl.fork_set_q),
  .fork_out_q(fork_out_q),
  .leaf_s1_fork(u_ctrl.leaf_s1_fork),
  .hold_q(u_ctrl.hold_q),
  .flight_q(u_ctrl.flight_q),
  .flight_up(u_ctrl.flight_up),
  .sel_valid(sel_valid),
  .sel_pos_valid(sel_pos_valid),
  .sel_pm(sel_pm)
);
