// Path metrics, fork steps and list state
//
// Each leaf arrives as per-position reductions from lmt_leaf_reduce. An R0 leaf
// adds its amount to every path in place. A forking leaf runs its steps through
// one pipeline: the front evaluates the step per path and adds the kept and
// alternative amounts, two sorters order both child lists, survivor selection
// merges them, and the path manager maps the survivors to slots. The next step
// of the same leaf starts from the survivor set, so steps issue every three
// cycles, and the leaf commits once after its last step. At list size 1 the
// kept child is the only survivor and the sort and merge are skipped. The front
// and the list positions' state sit in one lmt_pm_lane per lane,
// lmt_pm_commit forms the commits and queues the decisions, and lmt_pm_ctrl
// holds the pipeline control and the job state. The first attempt of a job
// records its retry candidates in lmt_flip_list, and a later attempt keeps the
// worst children at the step that its list entry names.
module lmt_pm_unit
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // job start and abort
  input logic seq_dp_start,
  input lmt_prep_t seq_dp_prep,
  input logic [FLIPS_W-1:0] seq_dp_attempt,
  input logic seq_dp_abort,

  // leaf boundary at execute
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_last_s1,
  input logic seq_dp_step_leaf_s1,
  input lmt_leaf_t seq_dp_leaf_s1,

  // leaf reductions per list position
  input logic red_pm_valid,
  input lmt_leaf_t red_pm_leaf,
  input lmt_leaf_red_t [L_MAX-1:0] red_pm_red,

  // list state and flow control to the sequencer
  output logic pm_seq_hold,
  output logic pm_seq_dec_idle,
  output logic [L_MAX-1:0] pm_seq_pos_valid,
  output logic [L_MAX-1:0][SLOT_W-1:0] pm_seq_pos_slot,
  output logic [LIST_LOG_W-1:0] pm_seq_path_log2,

  // leaf commit to partial sums and path LLRs
  output logic pm_dp_commit_valid,
  output logic pm_dp_commit_fork,
  output logic [LEAF_LOG_W-1:0] pm_dp_commit_size_log2,
  output lmt_dec_t pm_dp_commit,

  // decisions to the CRC unit
  output logic pm_crc_dec_valid,
  input logic crc_pm_dec_ready,
  output lmt_dec_t pm_crc_dec,

  // path metrics and list order by slot
  output logic [L_MAX-1:0] pm_crc_slot_valid,
  output logic [L_MAX-1:0][PM_W-1:0] pm_crc_pm,
  output logic [L_MAX-1:0][SLOT_W-1:0] pm_crc_list_pos,

  // retry candidates in the list
  output logic [FLIPS_W-1:0] pm_crc_flip_count
);

  // job state and list state from the path manager
  logic running_q;
  logic [LIST_LOG_W-1:0] list_log2_q;
  logic [L_MAX-1:0] path_pos_valid;
  logic [L_MAX-1:0][SLOT_W-1:0] path_pos_slot;
  logic [LIST_LOG_W-1:0] path_log2;
  logic [L_MAX-1:0] path_slot_valid;
  logic [L_MAX-1:0][SLOT_W-1:0] path_src_slot;

  // fork pipeline, one fork step in flight at a time
  logic leaf_s1_r0;
  logic front_next;
  logic front_fork;
  logic front_r0;
  logic front_retry;
  logic front_complement;
  lmt_leaf_cls_e front_cls;
  logic [LEAF_LOG_W-1:0] front_size_log2;
  lmt_leaf_t leaf_q;
  logic sort_start;
  logic fork_set;
  logic set_first_step;
  logic fork_out_q;
  logic step_last_q;
  logic fork_commit;
  logic queue_hold;
  logic queue_empty;

  // per-position state of the step in flight, held in the lanes
  lmt_leaf_red_t [L_MAX-1:0] red_q;
  logic [L_MAX-1:0][LEAF_MAX-1:0] kept_word_q;
  logic [L_MAX-1:0][LEAF_MAX-1:0] alt_word_q;
  logic [L_MAX-1:0][PM_W-1:0] pm_q;
  logic [L_MAX-1:0][SLOT_W-1:0] lane_pos;
  lmt_leaf_red_t [L_MAX-1:0] lane_red;
  logic [L_MAX-1:0][LEAF_MAX-1:0] lane_kept_word;
  logic [L_MAX-1:0][LEAF_MAX-1:0] lane_alt_word;
  logic [L_MAX-1:0] lane_last;

  // survivor set and order
  lmt_child_t [L_MAX-1:0] kept_child_q;
  lmt_child_t [L_MAX-1:0] alt_child_q;
  logic sort_valid;
  lmt_child_t [L_MAX-1:0] sort_kept;
  lmt_child_t [L_MAX-1:0] sort_alt;
  logic unused_sort_alt_valid;
  logic merge_retry;
  logic merge_set_valid;
  lmt_child_t [L_MAX-1:0] merge_set_child;
  logic [L_MAX-1:0][SLOT_W-1:0] merge_set_rank;
  logic merge_set_cand;
  logic [PM_W-1:0] merge_set_gap;
  logic merge_out_valid;
  lmt_child_t [L_MAX-1:0] merge_out_child;
  lmt_child_t [L_MAX-1:0] set_child;
  logic [L_MAX-1:0][SLOT_W-1:0] set_rank;
  logic [L_MAX-1:0][SLOT_W-1:0] set_slot;
  logic [L_MAX-1:0] set_valid;
  logic [L_MAX-1:0][LEAF_MAX-1:0] set_bits;
  lmt_child_t [L_MAX-1:0] out_child;
  logic [PM_W-1:0] set_best_pm;

  // retry candidates and attempt
  logic [FLIPS_W-1:0] attempt_q;
  logic cand_valid_q;
  logic [PM_W-1:0] cand_gap_q;
  logic [STEP_W-1:0] cand_step_q;
  logic flip_clear;
  logic [$clog2(FLIP_ENTRIES)-1:0] flip_index;
  logic [STEP_W-1:0] flip_step;

  // pipeline control and job state
  lmt_pm_ctrl u_ctrl (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dp_start(seq_dp_start),
    .seq_dp_list_log2(seq_dp_prep.job.list_log2),
    .seq_dp_attempt(seq_dp_attempt),
    .seq_dp_abort(seq_dp_abort),
    .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
    .seq_dp_step_last_s1(seq_dp_step_last_s1),
    .seq_dp_step_leaf_s1(seq_dp_step_leaf_s1),
    .seq_dp_leaf_cls_s1(seq_dp_leaf_s1.cls),
    .red_pm_valid(red_pm_valid),
    .red_pm_leaf(red_pm_leaf),
    .running_q(running_q),
    .list_log2_q(list_log2_q),
    .attempt_q(attempt_q),
    .leaf_s1_r0(leaf_s1_r0),
    .front_next(front_next),
    .front_fork(front_fork),
    .front_r0(front_r0),
    .front_retry(front_retry),
    .front_complement(front_complement),
    .front_cls(front_cls),
    .front_size_log2(front_size_log2),
    .leaf_q(leaf_q),
    .lane_last(lane_last[0]),
    .sort_start(sort_start),
    .kept_child(kept_child_q[0]),
    .alt_child(alt_child_q[0]),
    .merge_retry(merge_retry),
    .merge_set_child(merge_set_child),
    .merge_set_rank(merge_set_rank),
    .merge_set_cand(merge_set_cand),
    .merge_set_gap(merge_set_gap),
    .merge_out_child(merge_out_child),
    .fork_set(fork_set),
    .set_first_step(set_first_step),
    .set_child(set_child),
    .set_rank(set_rank),
    .set_valid(set_valid),
    .set_best_pm(set_best_pm),
    .fork_out_q(fork_out_q),
    .out_child(out_child),
    .step_last_q(step_last_q),
    .fork_commit(fork_commit),
    .cand_valid_q(cand_valid_q),
    .cand_gap_q(cand_gap_q),
    .cand_step_q(cand_step_q),
    .flip_step(flip_step),
    .queue_hold(queue_hold),
    .queue_empty(queue_empty),
    .pm_seq_hold(pm_seq_hold),
    .pm_seq_dec_idle(pm_seq_dec_idle)
  );

  // front and list positions
  for (genvar i = 0; i < L_MAX; i++) begin : g_lane
    lmt_pm_lane u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .lane(SLOT_W'(i)),
      .seq_dp_start(seq_dp_start),
      .front_next(front_next),
      .front_fork(front_fork),
      .front_r0(front_r0),
      .front_complement(front_complement),
      .fork_out(fork_out_q),
      .cls(front_cls),
      .size_log2(front_size_log2),
      .pos_valid(path_pos_valid[i]),
      .red_pm_red(red_pm_red[i]),
      .set_child(set_child[i]),
      .set_rank(set_rank[i]),
      .set_best_pm(set_best_pm),
      .out_valid(out_child[i].valid),
      .out_pm(out_child[i].pm),
      .carry_red(red_q),
      .carry_kept_word(kept_word_q),
      .carry_alt_word(alt_word_q),
      .step_pos(lane_pos),
      .step_red(lane_red),
      .step_kept_word(lane_kept_word),
      .step_alt_word(lane_alt_word),
      .lane_pos(lane_pos[i]),
      .lane_red(lane_red[i]),
      .lane_kept_word(lane_kept_word[i]),
      .lane_alt_word(lane_alt_word[i]),
      .lane_last(lane_last[i]),
      .kept_child_q(kept_child_q[i]),
      .alt_child_q(alt_child_q[i]),
      .set_bits(set_bits[i]),
      .pm_q(pm_q[i]),
      .red_q(red_q[i]),
      .kept_word_q(kept_word_q[i]),
      .alt_word_q(alt_word_q[i])
    );
  end

  // sort and merge
  lmt_child_sort u_sort_kept (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(sort_start),
    .in_child(kept_child_q),
    .out_valid(sort_valid),
    .out_child(sort_kept)
  );

  lmt_child_sort u_sort_alt (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(sort_start),
    .in_child(alt_child_q),
    .out_valid(unused_sort_alt_valid),
    .out_child(sort_alt)
  );

  lmt_survivor_sel u_survivor_sel (
    .clk(clk),
    .rst_n(rst_n),
    .list_log2(list_log2_q),
    .in_valid(sort_valid),
    .in_retry(merge_retry),
    .in_kept(sort_kept),
    .in_alt(sort_alt),
    .set_valid(merge_set_valid),
    .set_child(merge_set_child),
    .set_rank(merge_set_rank),
    .set_cand(merge_set_cand),
    .set_gap(merge_set_gap),
    .out_valid(merge_out_valid),
    .out_child(merge_out_child)
  );

  // Candidate list, cleared at a job's first attempt. A later attempt reads
  // its retry step at its start.
  assign flip_clear = seq_dp_start && (seq_dp_attempt == '0);
  assign flip_index = $clog2(FLIP_ENTRIES)'(seq_dp_attempt - 1'b1);

  lmt_flip_list u_flip_list (
    .clk(clk),
    .rst_n(rst_n),
    .clear(flip_clear),
    .attempt(attempt_q),
    .cand_valid(cand_valid_q),
    .cand_gap(cand_gap_q),
    .cand_step(cand_step_q),
    .read_index(flip_index),
    .read_step(flip_step),
    .count(pm_crc_flip_count)
  );

  lmt_path_mgr u_path_mgr (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dp_start(seq_dp_start),
    .set_valid(fork_set),
    .set_first_step(set_first_step),
    .set_child(set_child),
    .set_rank(set_rank),
    .set_slot(set_slot),
    .pos_valid(path_pos_valid),
    .pos_slot(path_pos_slot),
    .path_log2(path_log2),
    .slot_valid(path_slot_valid),
    .src_slot(path_src_slot)
  );

  // commits, decisions and path state by slot
  lmt_pm_commit u_commit (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dp_start(seq_dp_start),
    .seq_dp_abort(seq_dp_abort),
    .seq_dp_leaf_s1(seq_dp_leaf_s1),
    .leaf_s1_r0(leaf_s1_r0),
    .leaf_q(leaf_q),
    .fork_set(fork_set),
    .fork_step_last(step_last_q),
    .fork_commit(fork_commit),
    .set_valid(set_valid),
    .set_slot(set_slot),
    .set_bits(set_bits),
    .path_pos_valid(path_pos_valid),
    .path_pos_slot(path_pos_slot),
    .path_slot_valid(path_slot_valid),
    .path_src_slot(path_src_slot),
    .pm_q(pm_q),
    .pm_dp_commit_valid(pm_dp_commit_valid),
    .pm_dp_commit_fork(pm_dp_commit_fork),
    .pm_dp_commit_size_log2(pm_dp_commit_size_log2),
    .pm_dp_commit(pm_dp_commit),
    .pm_crc_dec_valid(pm_crc_dec_valid),
    .crc_pm_dec_ready(crc_pm_dec_ready),
    .pm_crc_dec(pm_crc_dec),
    .pm_crc_pm(pm_crc_pm),
    .pm_crc_list_pos(pm_crc_list_pos),
    .queue_hold(queue_hold),
    .queue_empty(queue_empty)
  );

  assign pm_seq_pos_valid  = path_pos_valid;
  assign pm_seq_pos_slot   = path_pos_slot;
  assign pm_seq_path_log2  = path_log2;
  assign pm_crc_slot_valid = path_slot_valid;

  // trace for the testbench: every selection, and every leaf's PM update
  logic sel_valid;
  logic [POS_W-1:0] sel_first_bit;
  logic sel_step;
  logic [L_MAX-1:0][SLOT_W-1:0] sel_parent;
  logic [L_MAX-1:0] sel_alt;
  logic [L_MAX-1:0][PM_W-1:0] sel_pm;
  logic [L_MAX-1:0] sel_pos_valid;
  logic leaf_valid;
  logic [POS_W-1:0] leaf_first_bit;
  logic [L_MAX-1:0][PM_W-1:0] leaf_pm;
  logic [L_MAX-1:0] leaf_pos_valid;
  logic out_step_q;

  // Only the trace reads the step flag of the output stage, so we keep it here
  // rather than in lmt_pm_ctrl, where a port would keep it in the netlist.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_step_q <= 1'b0;
    end else if (fork_set && !seq_dp_start && !seq_dp_abort) begin
      out_step_q <= !set_first_step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid  <= 1'b0;
      leaf_valid <= 1'b0;
    end else begin
      sel_valid  <= fork_out_q && !seq_dp_abort && !seq_dp_start;
      leaf_valid <= (front_r0 || fork_commit) && !seq_dp_abort && !seq_dp_start;
    end
  end

  always_ff @(posedge clk) begin
    if (fork_out_q) begin
      sel_first_bit <= leaf_q.first_bit;
      sel_step <= out_step_q;
      for (int p = 0; p < L_MAX; p++) begin
        sel_parent[p] <= out_child[p].parent;
        sel_alt[p] <= out_child[p].alt;
        sel_pm[p] <= out_child[p].pm;
        sel_pos_valid[p] <= out_child[p].valid;
      end
    end
    if (front_r0 || fork_commit) begin
      leaf_first_bit <= front_r0 ? red_pm_leaf.first_bit : leaf_q.first_bit;
    end
  end

  assign leaf_pm = pm_q;
  assign leaf_pos_valid = path_pos_valid;

  logic unused_signals;
  assign unused_signals = ^{seq_dp_prep, running_q, front_retry, sel_valid, sel_first_bit, sel_step, sel_parent, sel_alt,
                            sel_pm, sel_pos_valid, leaf_valid, leaf_first_bit, leaf_pm,
                            leaf_pos_valid, merge_out_valid, unused_sort_alt_valid,
                            merge_set_valid, lane_last[L_MAX-1:1]};

endmodule
