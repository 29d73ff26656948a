// PM unit handshake, pipeline, list and retry checks
module lmt_pm_unit_chk
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic seq_dp_start,
  input logic [FLIPS_W-1:0] seq_dp_attempt,
  input logic [FLIPS_W-1:0] seq_dp_flips,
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
  input logic [L_MAX-1:0][PM_W-1:0] sel_pm,
  input logic [L_MAX-1:0][SLOT_W-1:0] sel_parent,
  input logic [L_MAX-1:0] sel_alt,
  input logic [LIST_LOG_W-1:0] list_log2_q,
  input logic single_path,
  input logic [FLIPS_W-1:0] attempt_q,
  input logic front_retry,
  input logic retry_sort_q,
  input logic retry_out_q,
  input lmt_child_t [L_MAX-1:0] kept_child_q,
  input logic pm_dp_commit_last,
  input logic [FLIPS_W-1:0] pm_crc_flip_count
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

  // survivors are distinct (parent, kind) pairs, retry steps included
  for (genvar p = 0; p < L_MAX; p++) begin : g_pair
    for (genvar r = p + 1; r < L_MAX; r++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        sel_valid && sel_pos_valid[p] && sel_pos_valid[r]
        |-> {sel_parent[p], sel_alt[p]} != {sel_parent[r], sel_alt[r]});
    end
  end

  // A later attempt starts only while the job has flips and candidates left,
  // and the list holds still through it.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_dp_start && seq_dp_attempt != '0
    |-> seq_dp_attempt <= pm_crc_flip_count && seq_dp_attempt <= seq_dp_flips);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    attempt_q != '0 && !seq_dp_start |=> $stable(
      pm_crc_flip_count
  ));

  // A retry step was a candidate of the first attempt, so more than L
  // children are valid, and at list size 1 the parent is.
  logic [L_MAX-1:0] kept_valid;
  logic [ SLOT_W:0] parent_count;

  always_comb begin
    for (int p = 0; p < L_MAX; p++) begin
      kept_valid[p] = kept_child_q[p].valid;
    end
    parent_count = (SLOT_W + 1)'($countones(kept_valid));
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    retry_sort_q |-> 2 * int'(parent_count) > (1 << list_log2_q));

  // one retry step in every later attempt, before its last leaf commits
  logic retry_seen_q;
  logic retry_sel_q;

  always @(posedge clk) begin
    retry_sel_q <= retry_out_q;
    if (!rst_n || seq_dp_start) begin
      retry_seen_q <= 1'b0;
    end else if (front_retry) begin
      retry_seen_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    front_retry |-> attempt_q != '0 && !retry_seen_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_dp_commit_valid && pm_dp_commit_last && attempt_q != '0 |-> retry_seen_q);

  // a retry step keeps a full list
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sel_valid && retry_sel_q |-> sel_pos_valid == L_MAX'((1 << (1 << list_log2_q)) - 1));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sel_valid && retry_sel_q && single_path |-> sel_alt[0]);

endmodule

bind lmt_pm_unit lmt_pm_unit_chk u_lmt_pm_unit_chk (
  .clk(clk),
  .rst_n(rst_n),
  .seq_dp_start(seq_dp_start),
  .seq_dp_attempt(seq_dp_attempt),
  .seq_dp_flips(seq_dp_prep.job.flips),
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
  .sel_pm(sel_pm),
  .sel_parent(sel_parent),
  .sel_alt(sel_alt),
  .list_log2_q(list_log2_q),
  .single_path(u_ctrl.single_path),
  .attempt_q(attempt_q),
  .front_retry(front_retry),
  .retry_sort_q(u_ctrl.retry_sort_q),
  .retry_out_q(u_ctrl.retry_out_q),
  .kept_child_q(kept_child_q),
  .pm_dp_commit_last(pm_dp_commit.last),
  .pm_crc_flip_count(pm_crc_flip_count)
);
