// PM unit pipeline control and job state
//
// We track the job, the leaves between execute and commit and the one fork
// step in flight through its sort, merge, set and output stages, and hold the
// sequencer while a forking leaf is open. At list size 1 the sort and merge
// are skipped, so the set stage follows the front at once and the survivor set
// is the kept child of position 0. The front takes a new leaf from the
// reductions or the next step of the current leaf from the survivors. We also
// number the fork steps of every attempt, pass each step's retry candidate to
// the candidate list, and mark the retry step of a later attempt, whose
// children the lanes complement for the sorters.
module lmt_pm_ctrl
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // job start and abort
  input logic seq_dp_start,
  input logic [LIST_LOG_W-1:0] seq_dp_list_log2,
  input logic [FLIPS_W-1:0] seq_dp_attempt,
  input logic seq_dp_abort,

  // leaf boundary at execute
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_last_s1,
  input logic seq_dp_step_leaf_s1,
  input lmt_leaf_cls_e seq_dp_leaf_cls_s1,

  // leaf reductions
  input logic red_pm_valid,
  input lmt_leaf_t red_pm_leaf,

  // job state
  output logic running_q,
  output logic [LIST_LOG_W-1:0] list_log2_q,
  output logic [FLIPS_W-1:0] attempt_q,

  // front of the step in flight
  output logic leaf_s1_r0,
  output logic front_next,
  output logic front_fork,
  output logic front_r0,
  output logic front_retry,
  output logic front_complement,
  output lmt_leaf_cls_e front_cls,
  output logic [LEAF_LOG_W-1:0] front_size_log2,
  output lmt_leaf_t leaf_q,
  input logic lane_last,

  // sort, merge and set stages
  output logic sort_start,
  input lmt_child_t kept_child,
  input lmt_child_t alt_child,
  output logic merge_retry,
  input lmt_child_t [L_MAX-1:0] merge_set_child,
  input logic [L_MAX-1:0][SLOT_W-1:0] merge_set_rank,
  input logic merge_set_cand,
  input logic [PM_W-1:0] merge_set_gap,
  input lmt_child_t [L_MAX-1:0] merge_out_child,
  output logic fork_set,
  output logic set_first_step,
  output lmt_child_t [L_MAX-1:0] set_child,
  output logic [L_MAX-1:0][SLOT_W-1:0] set_rank,
  output logic [L_MAX-1:0] set_valid,
  output logic [PM_W-1:0] set_best_pm,

  // output stage and commit
  output logic fork_out_q,
  output lmt_child_t [L_MAX-1:0] out_child,
  output logic step_last_q,
  output logic fork_commit,

  // retry candidate of the last step, and the retry step from the list
  output logic cand_valid_q,
  output logic [PM_W-1:0] cand_gap_q,
  output logic [STEP_W-1:0] cand_step_q,
  input logic [STEP_W-1:0] flip_step,

  // sequencer hold and idle
  input  logic queue_hold,
  input  logic queue_empty,
  output logic pm_seq_hold,
  output logic pm_seq_dec_idle
);

  localparam int FLIGHT_W = 3;

  logic single_path;
  logic [FLIGHT_W-1:0] flight_q;
  logic hold_q;

  assign single_path = (list_log2_q == '0);

  // leaf boundary at execute: R0 leaves commit here, forking leaves hold
  logic leaf_s1;
  logic leaf_s1_fork;

  assign leaf_s1 = seq_dp_step_valid_s1 && seq_dp_step_leaf_s1 && seq_dp_step_last_s1
                   && !seq_dp_abort;
  assign leaf_s1_r0 = leaf_s1 && (seq_dp_leaf_cls_s1 == LEAF_R0);
  assign leaf_s1_fork = leaf_s1 && (seq_dp_leaf_cls_s1 != LEAF_R0);

  // fork pipeline stages, one fork step in flight at a time
  logic fork_sort_q;
  logic fork_merge_q;
  logic fork_set_q;
  logic step_q;
  logic out_last_q;

  // retry step flags by stage
  logic retry_sort_q;
  logic retry_merge_q;
  logic retry_set_q;
  logic retry_out_q;
  logic retry_set;

  assign retry_set   = single_path ? retry_sort_q : retry_set_q;
  assign merge_retry = retry_merge_q;

  // Survivor set and order, from the merge or, at list size 1, the kept child.
  // A retry step at list size 1 keeps the alternative child instead.
  always_comb begin
    set_child = merge_set_child;
    set_rank  = merge_set_rank;
    out_child = merge_out_child;
    if (single_path) begin
      set_child = '0;
      set_child[0] = retry_sort_q ? alt_child : kept_child;
      out_child = '0;
      out_child[0].valid = 1'b1;
      out_child[0].alt = retry_out_q;
      for (int i = 0; i < L_MAX; i++) begin
        set_rank[i] = SLOT_W'(i);
      end
    end
    set_best_pm = '0;
    for (int i = 0; i < L_MAX; i++) begin
      set_valid[i] = set_child[i].valid;
      if (set_child[i].valid && (set_rank[i] == '0)) begin
        set_best_pm = set_child[i].pm;
      end
    end
  end

  // front: a new leaf from the reductions or the next step from the survivors
  logic front_reduce;

  assign front_reduce = red_pm_valid && running_q && !seq_dp_abort;
  assign front_next = fork_set && !step_last_q;
  assign front_cls = front_reduce ? red_pm_leaf.cls : leaf_q.cls;
  assign front_size_log2 = front_reduce ? red_pm_leaf.size_log2 : leaf_q.size_log2;
  assign front_fork = front_reduce ? (red_pm_leaf.cls != LEAF_R0) : front_next;
  assign front_r0 = front_reduce && (red_pm_leaf.cls == LEAF_R0);

  // Nothing reads leaf_q before its first load, but we reset it anyway. The
  // netlist folds the commit enable into the information count, whose logic
  // then takes the class and size of leaf_q on reconvergent paths, so an unknown
  // power-up value made the count unknown in gate-level simulation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_q <= '0;
    end else if (front_reduce) begin
      leaf_q <= red_pm_leaf;
    end
  end

  // pipeline control; at list size 1 the set stage is the cycle after the front
  assign sort_start = fork_sort_q && !single_path;
  assign fork_set = single_path ? fork_sort_q : fork_set_q;
  assign set_first_step = !step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fork_sort_q <= 1'b0;
      fork_merge_q <= 1'b0;
      fork_set_q <= 1'b0;
      fork_out_q <= 1'b0;
      step_q <= 1'b0;
      step_last_q <= 1'b0;
      out_last_q <= 1'b0;
      retry_sort_q <= 1'b0;
      retry_merge_q <= 1'b0;
      retry_set_q <= 1'b0;
      retry_out_q <= 1'b0;
    end else if (seq_dp_start || seq_dp_abort) begin
      fork_sort_q <= 1'b0;
      fork_merge_q <= 1'b0;
      fork_set_q <= 1'b0;
      fork_out_q <= 1'b0;
      retry_sort_q <= 1'b0;
      retry_merge_q <= 1'b0;
      retry_set_q <= 1'b0;
      retry_out_q <= 1'b0;
    end else begin
      fork_sort_q <= front_fork;
      fork_merge_q <= sort_start;
      fork_set_q <= fork_merge_q;
      fork_out_q <= fork_set;
      retry_sort_q <= front_retry;
      retry_merge_q <= sort_start && retry_sort_q;
      retry_set_q <= retry_merge_q;
      retry_out_q <= fork_set && retry_set;
      if (front_fork) begin
        step_q <= front_next;
        step_last_q <= lane_last;
      end
      if (fork_set) begin
        out_last_q <= step_last_q;
      end
    end
  end

  assign fork_commit = fork_out_q && out_last_q && !seq_dp_abort;

  // fork steps of the attempt, numbered at the front
  logic [STEP_W-1:0] step_count_q;
  logic [STEP_W-1:0] retry_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_count_q <= '0;
      retry_step_q <= '0;
      attempt_q <= '0;
    end else if (seq_dp_start) begin
      step_count_q <= '0;
      retry_step_q <= flip_step;
      attempt_q <= seq_dp_attempt;
    end else if (front_fork && !seq_dp_abort) begin
      step_count_q <= step_count_q + 1'b1;
    end
  end

  // The lanes take the complement only with a fork at the front, so it comes
  // from registers alone.
  logic retry_here;

  assign retry_here = (attempt_q != '0) && (step_count_q == retry_step_q);
  assign front_retry = front_fork && retry_here;
  assign front_complement = retry_here && !single_path;

  // Retry candidate at the set stage. The front has numbered the next step by
  // then, or none has come, so the count is one past this step. At list size 1
  // the kept child ranks first and the alternative second.
  logic set_cand;
  logic [PM_W-1:0] set_gap;

  always_comb begin
    set_cand = merge_set_cand;
    set_gap  = merge_set_gap;
    if (single_path) begin
      set_cand = kept_child.valid && (alt_child.pm != PM_MAX);
      set_gap  = alt_child.pm - kept_child.pm;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= fork_set && set_cand && !seq_dp_start && !seq_dp_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (fork_set) begin
      cand_gap_q  <= set_gap;
      cand_step_q <= step_count_q - 1'b1;
    end
  end

  // job state, leaves in flight and the sequencer hold
  logic flight_up;
  logic flight_down;

  assign flight_up   = leaf_s1;
  assign flight_down = front_r0 || fork_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      list_log2_q <= '0;
      flight_q <= '0;
      hold_q <= 1'b0;
    end else if (seq_dp_start) begin
      running_q <= 1'b1;
      list_log2_q <= seq_dp_list_log2;
      flight_q <= '0;
      hold_q <= 1'b0;
    end else if (seq_dp_abort) begin
      running_q <= 1'b0;
      flight_q <= '0;
      hold_q <= 1'b0;
    end else begin
      if (flight_up != flight_down) begin
        flight_q <= flight_up ? flight_q + 1'b1 : flight_q - 1'b1;
      end
      if (leaf_s1_fork) begin
        hold_q <= 1'b1;
      end else if (fork_commit) begin
        hold_q <= 1'b0;
      end
    end
  end

  assign pm_seq_hold = leaf_s1_fork || hold_q || queue_hold;
  assign pm_seq_dec_idle = queue_empty && (flight_q == '0) && !seq_dp_abort;

endmodule
