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
  input logic [POS_W-1:0] leaf_first_bit_s1,
  input logic seq_dp_abort,
  input logic seq_dp_step_valid_s0,
  input logic rr_seq_prep_valid,
  input logic next_sched_valid,
  input logic [CNT_W-1:0] next_sched_count,
  input logic next_sched_building,
  input logic next_msg_free,
  input logic [FLIPS_W-1:0] seq_dp_attempt,
  input logic [FLIPS_W-1:0] job_flips,
  input logic start_q,
  input logic verdict_wait,
  input logic waiting_retry,
  input logic job_decoding,
  input logic job_done,
  input logic run_sched_valid,
  input logic crc_seq_verdict,
  input logic crc_seq_retry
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

  // Early drop bound
  //
  // The conditions of the bound are taken from the sequencer's inputs for the
  // next job at the drop. Channel LLRs ready is rate recovery's token
  // (rr_seq_prep_valid). Leaf schedule ready is the other schedule half claimed
  // with its first leaf written. The result of the candidate before the dropped
  // one having left the core is the free message half that the next job takes.
  // The result writer frees it at the end of its traceback, before the record's
  // last beat, so we check a few more drops than the specification bounds.
  localparam int DROP_BOUND = 8;
  localparam int DROP_AGE_W = 16;

  logic drop_ready;
  logic drop_open_q;
  logic drop_ready_q;
  logic drop_started_q;
  logic [DROP_AGE_W-1:0] drop_age_q;
  logic drop_first_step;
  logic drop_at_bound;

  assign drop_ready = rr_seq_prep_valid && next_sched_valid && (next_sched_count != '0) && next_msg_free;
  assign drop_first_step = drop_open_q && (drop_started_q || seq_dp_start) && seq_dp_step_valid_s0;
  assign drop_at_bound = drop_first_step && drop_ready_q && (drop_age_q == DROP_AGE_W'(DROP_BOUND));

  // cycles since the drop, until the next job's first step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_open_q <= 1'b0;
      drop_ready_q <= 1'b0;
      drop_started_q <= 1'b0;
      drop_age_q <= '0;
    end else if (seq_dp_abort) begin
      drop_open_q <= 1'b1;
      drop_ready_q <= drop_ready;
      drop_started_q <= 1'b0;
      drop_age_q <= DROP_AGE_W'(1);
    end else if (drop_open_q) begin
      if (drop_first_step) begin
        drop_open_q <= 1'b0;
      end
      if (seq_dp_start) begin
        drop_started_q <= 1'b1;
      end
      if (drop_age_q != '1) begin
        drop_age_q <= drop_age_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    drop_open_q && drop_ready_q && !drop_first_step |-> drop_age_q < DROP_AGE_W'(DROP_BOUND));

  // Attempts
  //
  // A retry follows only a verdict that asks for one, with the next attempt
  // number, and a job never runs more attempts than its flips.
  logic retry_due_q;
  logic [FLIPS_W-1:0] last_attempt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_due_q <= 1'b0;
      last_attempt_q <= '0;
    end else begin
      if (crc_seq_retry) begin
        retry_due_q <= 1'b1;
      end else if (seq_dp_start) begin
        retry_due_q <= 1'b0;
      end
      if (seq_dp_start) begin
        last_attempt_q <= seq_dp_attempt;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_dp_start |-> seq_dp_attempt <= job_flips && seq_dp_attempt <= FLIPS_W'(FLIPS_MAX));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_dp_start |-> (seq_dp_attempt != '0) == retry_due_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_dp_start && (seq_dp_attempt != '0) |-> seq_dp_attempt == last_attempt_q + 1'b1);

  // a job with flips waits for its verdict, and only such a job is told to retry
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) waiting_retry |-> job_flips != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) crc_seq_retry |-> crc_seq_verdict);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) crc_seq_retry |-> verdict_wait);

  // A job with flips holds its channel half and its schedule half from its
  // first start to its verdict, and gives them back only at a final verdict.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_decoding && (job_flips != '0) && !start_q |-> ch_held_q && run_sched_valid && !seq_rr_ch_release);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_done && (job_flips != '0) |-> crc_seq_verdict && !crc_seq_retry);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_rr_ch_release && (job_flips != '0) |-> $past(
      job_done
  ));

  // Retry start bound
  //
  // The retry's first decode step comes at most eight cycles after the verdict
  // that asked for it. Its shortest path is six: retry state, start, two cycles
  // of schedule read, leaf load and issue.
  localparam int RETRY_BOUND = 8;

  logic retry_open_q;
  logic retry_started_q;
  logic [DROP_AGE_W-1:0] retry_age_q;
  logic retry_first_step;

  assign retry_first_step = retry_open_q && (retry_started_q || seq_dp_start) && seq_dp_step_valid_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_open_q <= 1'b0;
      retry_started_q <= 1'b0;
      retry_age_q <= '0;
    end else if (crc_seq_retry) begin
      retry_open_q <= 1'b1;
      retry_started_q <= 1'b0;
      retry_age_q <= DROP_AGE_W'(1);
    end else if (retry_open_q) begin
      if (retry_first_step) begin
        retry_open_q <= 1'b0;
      end
      if (seq_dp_start) begin
        retry_started_q <= 1'b1;
      end
      if (retry_age_q != '1) begin
        retry_age_q <= retry_age_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    retry_open_q && !retry_first_step |-> retry_age_q < DROP_AGE_W'(RETRY_BOUND));

`ifdef LMT_DROP_LOG
  // one line per drop with the conditions at the drop, for +define+LMT_DROP_LOG
  logic drop_llr_q;
  logic drop_sched_q;
  logic drop_sched_built_q;
  logic drop_result_q;

  always_ff @(posedge clk) begin
    if (seq_dp_abort) begin
      drop_llr_q <= rr_seq_prep_valid;
      drop_sched_q <= next_sched_valid && (next_sched_count != '0);
      drop_sched_built_q <= next_sched_valid && !next_sched_building;
      drop_result_q <= next_msg_free;
    end
  end

  always @(posedge clk) begin
    if (rst_n && reset_seen && drop_first_step) begin
      $display("early drop: latency %0d, ready %0d, llr %0d, schedule %0d, built %0d, result %0d",
               drop_age_q, drop_ready_q, drop_llr_q, drop_sched_q, drop_sched_built_q,
               drop_result_q);
    end
  end
`else
  logic unused_log_inputs;
  assign unused_log_inputs = next_sched_building;
`endif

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
  .leaf_first_bit_s1(seq_dp_leaf_s1.first_bit),
  .seq_dp_abort(seq_dp_abort),
  .seq_dp_step_valid_s0(seq_dp_step_valid_s0),
  .rr_seq_prep_valid(rr_seq_prep_valid),
  .next_sched_valid(sched_valid_q[!run_half_q]),
  .next_sched_count(sched_count_q[!run_half_q]),
  .next_sched_building(build_busy && (build_half_q != run_half_q)),
  .next_msg_free(psum_seq_msg_free[!msg_half_q]),
  .seq_dp_attempt(seq_dp_attempt),
  .job_flips(job_prep_q.job.flips),
  .start_q(start_q),
  .verdict_wait(verdict_wait),
  .waiting_retry(run_state_q == RUN_VERDICT || run_state_q == RUN_RETRY),
  .job_decoding(run_state_q != RUN_IDLE),
  .job_done(job_done),
  .run_sched_valid(sched_valid_q[run_half_q]),
  .crc_seq_verdict(crc_seq_verdict),
  .crc_seq_retry(crc_seq_retry)
);
