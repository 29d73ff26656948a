// Tree sequencer schedule, issue and job checks
module lmt_tree_seq_chk
  import lmt_pkg::*;
#(
  parameter bit SPECIAL_LEAVES = 1'b1
) (
  input logic clk,
  input logic rst_n,
  input logic build_write,
  input logic build_abort,
  input logic build_half_q,
  input logic [1:0] sched_valid_q,
  input logic sched_rd_en,
  input logic [CNT_W-1:0] sched_rd_index_q,
  input logic [CNT_W-1:0] sched_run_count,
  input logic step_wait,
  input logic issue,
  input logic ram_conflict,
  input logic load_leaf,
  input logic [LEAF_LOG_W-1:0] head_size_log2,
  input logic [N_LOG_W-1:0] job_n_log2,
  input logic [2:0] queue_count_q,
  input logic job_start,
  input lmt_job_t rr_job,
  input lmt_job_t sched_job,
  input logic seq_dp_start,
  input logic seq_crc_end,
  input logic seq_rr_ch_release,
  input logic ch_held_q,
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_leaf_s1,
  input logic seq_dp_step_last_s1,
  input logic [LEAF_LOG_W-1:0] leaf_size_log2_s1,
  input logic [POS_W-1:0] leaf_first_bit_s1
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic job_open_q;
  logic [POS_W-1:0] next_bit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q <= 1'b0;
      next_bit_q <= '0;
    end else begin
      if (seq_dp_start) begin
        job_open_q <= 1'b1;
        next_bit_q <= '0;
      end else if (seq_crc_end) begin
        job_open_q <= 1'b0;
      end
      if (seq_dp_step_valid_s1 && seq_dp_step_leaf_s1 && seq_dp_step_last_s1) begin
        next_bit_q <= leaf_first_bit_s1 + (POS_W'(1) << leaf_size_log2_s1);
      end
    end
  end

  // the builder writes only a claimed half, and the walker reads only written entries
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) build_write |-> sched_valid_q[build_half_q]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sched_rd_en |-> sched_rd_index_q < sched_run_count);

  // With special leaves a job always ends after its own schedule is built, so the builder is never stopped.
  // Bit-leaf schedules are long enough for an early termination to cut them.
  if (SPECIAL_LEAVES) begin : g_special
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !build_abort);
  end

  // no block issues into a macro conflict
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) issue |-> !ram_conflict);

  // leaves are contiguous, aligned and below the root
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    load_leaf |-> (N_LOG_W'(head_size_log2) <= job_n_log2));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_dp_step_valid_s1 && seq_dp_step_leaf_s1 && seq_dp_step_last_s1
    |-> leaf_first_bit_s1 == next_bit_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_count_q <= 3'd4);

  // the schedule half and the channel half belong to the same job
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_start |-> rr_job == sched_job);

  // a job that has started waits for its schedule at most N/64 plus its leaf count
  logic [CNT_W:0] job_wait_q;
  logic [CNT_W:0] wait_bound;

  assign wait_bound = ((job_n_log2 > N_LOG_W'(6)) ? ((CNT_W + 1)'(1) << (job_n_log2 - N_LOG_W'(6)))
                                                  : (CNT_W + 1)'(1)) + (CNT_W + 1)'(sched_run_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_wait_q <= '0;
    end else if (seq_dp_start) begin
      job_wait_q <= '0;
    end else if (step_wait) begin
      job_wait_q <= job_wait_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_crc_end |-> job_wait_q <= wait_bound);

  // one end per start, one channel release per job
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_dp_start |-> !job_open_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_crc_end |-> job_open_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_crc_end |-> !seq_dp_start);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_rr_ch_release |=> !ch_held_q && !seq_rr_ch_release);

endmodule

bind lmt_tree_seq lmt_tree_seq_chk #(
  .SPECIAL_LEAVES(SPECIAL_LEAVES)
) u_lmt_tree_seq_chk (
  .clk(clk),
  .rst_n(rst_n),
  .build_write(build_write),
  .build_abort(build_abort),
  .build_half_q(build_half_q),
  .sched_valid_q(sched_valid_q),
  .sched_rd_en(sched_rd_en),
  .sched_rd_index_q(sched_rd_index_q),
  .sched_run_count(sched_count_q[run_half_q]),
  .step_wait(sched_wait && (run_state_q == RUN_STEP)),
  .issue(issue),
  .ram_conflict(ram_conflict),
  .load_leaf(load_leaf),
  .head_size_log2(queue_head.size_log2),
  .job_n_log2(job_prep_q.code.n_log2),
  .queue_count_q(queue_count_q),
  .job_start(job_start),
  .rr_job(rr_seq_prep.job),
  .sched_job(sched_prep_q[run_half_q].job),
  .seq_dp_start(seq_dp_start),
  .seq_crc_end(seq_crc_end),
  .seq_rr_ch_release(seq_rr_ch_release),
  .ch_held_q(ch_held_q),
  .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
  .seq_dp_step_leaf_s1(seq_dp_step_leaf_s1),
  .seq_dp_step_last_s1(seq_dp_step_last_s1),
  .leaf_size_log2_s1(seq_dp_leaf_s1.size_log2),
  .leaf_first_bit_s1(seq_dp_leaf_s1.first_bit)
);
