// Sequencer issue around forking leaves, checked at the core
module lmt_seq_hold_chk
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic seq_dp_start,
  input logic seq_dp_abort,
  input logic seq_dp_step_valid_s0,
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_leaf_s1,
  input logic seq_dp_step_last_s1,
  input lmt_leaf_cls_e leaf_cls_s1,
  input logic pm_seq_hold,
  input logic pm_dp_commit_valid,
  input logic pm_dp_commit_fork
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic leaf_end_s1;
  logic fork_end_s1;
  logic fork_commit;
  logic fork_open_q;

  assign leaf_end_s1 = seq_dp_step_valid_s1 && seq_dp_step_leaf_s1 && seq_dp_step_last_s1;
  assign fork_end_s1 = leaf_end_s1 && (leaf_cls_s1 != LEAF_R0);
  assign fork_commit = pm_dp_commit_valid && pm_dp_commit_fork;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fork_open_q <= 1'b0;
    end else if (seq_dp_start || seq_dp_abort) begin
      fork_open_q <= 1'b0;
    end else if (fork_end_s1 && !fork_commit) begin
      fork_open_q <= 1'b1;
    end else if (fork_commit) begin
      fork_open_q <= 1'b0;
    end
  end

  // nothing issues from a forking leaf's last block at s1 until the cycle after its commit
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fork_end_s1 |-> !seq_dp_step_valid_s0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fork_open_q |-> !seq_dp_step_valid_s0);

  // rate-0 leaves never hold the sequencer
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    leaf_end_s1 && (leaf_cls_s1 == LEAF_R0) |-> !pm_seq_hold);

endmodule

bind lmt_core lmt_seq_hold_chk u_lmt_seq_hold_chk (
  .clk(clk),
  .rst_n(rst_n),
  .seq_dp_start(seq_dp_start),
  .seq_dp_abort(seq_dp_abort),
  .seq_dp_step_valid_s0(seq_dp_step_valid_s0),
  .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
  .seq_dp_step_leaf_s1(seq_dp_step_leaf_s1),
  .seq_dp_step_last_s1(seq_dp_step_last_s1),
  .leaf_cls_s1(seq_dp_leaf_s1.cls),
  .pm_seq_hold(pm_seq_hold),
  .pm_dp_commit_valid(pm_dp_commit_valid),
  .pm_dp_commit_fork(pm_dp_commit_fork)
);
