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
// and the list positions' state sit in one lmt_pm_lane per lane, and
// lmt_pm_commit forms the commits and queues the decisions.
module lmt_pm_unit
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // job start and abort
  input logic seq_dp_start,
  input lmt_prep_t seq_dp_prep,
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
  output logic [L_MAX-1:0][SLOT_W-1:0] pm_crc_list_pos
);

  localparam int FLIGHT_W = 3;

  // job state
  logic running_q;
  logic [LIST_LOG_W-1:0] list_log2_q;
  logic single_path;
  logic [FLIGHT_W-1:0] flight_q;
  logic hold_q;

  assign single_path = (list_log2_q == '0);

  // list state from the path manager
  logic [L_MAX-1:0] path_pos_valid;
  logic [L_MAX-1:0][SLOT_W-1:0] path_pos_slot;
  logic [LIST_LOG_W-1:0] path_log2;
  logic [L_MAX-1:0] path_slot_valid;
  logic [L_MAX-1:0][SLOT_W-1:0] path_src_slot;

  // leaf boundary at execute: R0 leaves commit here, forking leaves hold
  logic leaf_s1;
  logic leaf_s1_r0;
  logic leaf_s1_fork;

  assign leaf_s1 = seq_dp_step_valid_s1 && seq_dp_step_leaf_s1 && seq_dp_step_last_s1
                   && !seq_dp_abort;
  assign leaf_s1_r0 = leaf_s1 && (seq_dp_leaf_s1.cls == LEAF_R0);
  assign leaf_s1_fork = leaf_s1 && (seq_dp_leaf_s1.cls != LEAF_R0);

  // fork pipeline stages, one fork step in flight at a time
  logic fork_sort_q;
  logic fork_merge_q;
  logic fork_set_q;
  logic fork_set;
  logic fork_out_q;
  logic step_q;
  logic step_last_q;
  logic out_step_q;
  logic out_last_q;
  lmt_leaf_t leaf_q;

  // per-position state of the step in flight, held in the lanes
  lmt_leaf_red_t [L_MAX-1:0] red_q;
  logic [L_MAX-1:0][LEAF_MAX-1:0] kept_word_q;
  logic [L_MAX-1:0][LEAF_MAX-1:0] alt_word_q;
  logic [L_MAX-1:0][PM_W-1:0] pm_q;

  // survivor set and order, from the merge or, at list size 1, the kept child
  lmt_child_t [L_MAX-1:0] kept_child_q;
  lmt_child_t [L_MAX-1:0] alt_child_q;
  logic sort_valid;
  lmt_child_t [L_MAX-1:0] sort_kept;
  lmt_child_t [L_MAX-1:0] sort_alt;
  logic unused_sort_alt_valid;
  logic merge_set_valid;
  lmt_child_t [L_MAX-1:0] merge_set_child;
  logic [L_MAX-1:0][SLOT_W-1:0] merge_set_rank;
  logic merge_out_valid;
  lmt_child_t [L_MAX-1:0] merge_out_child;
  lmt_child_t [L_MAX-1:0] set_child;
  logic [L_MAX-1:0][SLOT_W-1:0] set_rank;
  logic [L_MAX-1:0][SLOT_W-1:0] set_slot;
  logic [L_MAX-1:0] set_valid;
  logic [L_MAX-1:0][LEAF_MAX-1:0] set_bits;
  lmt_child_t [L_MAX-1:0] out_child;
  logic [PM_W-1:0] set_best_pm;

  always_comb begin
    set_child = merge_set_child;
    set_rank  = merge_set_rank;
    out_child = merge_out_child;
    if (single_path) begin
      set_child = '0;
      set_child[0] = kept_child_q[0];
      out_child = '0;
      out_child[0].valid = 1'b1;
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

  // front: one step of every path, from the reductions or from the survivors
  logic front_reduce;
  logic front_next;
  logic front_fork;
  logic front_r0;
  lmt_leaf_cls_e front_cls;
  logic [LEAF_LOG_W-1:0] front_size_log2;
  logic [L_MAX-1:0][SLOT_W-1:0] lane_pos;
  lmt_leaf_red_t [L_MAX-1:0] lane_red;
  logic [L_MAX-1:0][LEAF_MAX-1:0] lane_kept_word;
  logic [L_MAX-1:0][LEAF_MAX-1:0] lane_alt_word;
  logic [L_MAX-1:0] lane_last;

  assign front_reduce = red_pm_valid && running_q && !seq_dp_abort;
  assign front_next = fork_set && !step_last_q;
  assign front_cls = front_reduce ? red_pm_leaf.cls : leaf_q.cls;
  assign front_size_log2 = front_reduce ? red_pm_leaf.size_log2 : leaf_q.size_log2;
  assign front_fork = front_reduce ? (red_pm_leaf.cls != LEAF_R0) : front_next;
  assign front_r0 = front_reduce && (red_pm_leaf.cls == LEAF_R0);

  for (genvar i = 0; i < L_MAX; i++) begin : g_lane
    lmt_pm_lane u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .lane(SLOT_W'(i)),
      .seq_dp_start(seq_dp_start),
      .front_next(front_next),
      .front_fork(front_fork),
      .front_r0(front_r0),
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

  // sort and merge
  lmt_child_sort u_sort_kept (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(fork_sort_q && !single_path),
    .in_child(kept_child_q),
    .out_valid(sort_valid),
    .out_child(sort_kept)
  );

  lmt_child_sort u_sort_alt (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(fork_sort_q && !single_path),
    .in_child(alt_child_q),
    .out_valid(unused_sort_alt_valid),
    .out_child(sort_alt)
  );

  lmt_survivor_sel u_survivor_sel (
    .clk(clk),
    .rst_n(rst_n),
    .list_log2(list_log2_q),
    .in_valid(sort_valid),
    .in_kept(sort_kept),
    .in_alt(sort_alt),
    .set_valid(merge_set_valid),
    .set_child(merge_set_child),
    .set_rank(merge_set_rank),
    .out_valid(merge_out_valid),
    .out_child(merge_out_child)
  );

  lmt_path_mgr u_path_mgr (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dp_start(seq_dp_start),
    .set_valid(fork_set),
    .set_first_step(!step_q),
    .set_child(set_child),
    .set_rank(set_rank),
    .set_slot(set_slot),
    .pos_valid(path_pos_valid),
    .pos_slot(path_pos_slot),
    .path_log2(path_log2),
    .slot_valid(path_slot_valid),
    .src_slot(path_src_slot)
  );

  // pipeline control; at list size 1 the set stage is the cycle after the front
  assign fork_set = single_path ? fork_sort_q : fork_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fork_sort_q <= 1'b0;
      fork_merge_q <= 1'b0;
      fork_set_q <= 1'b0;
      fork_out_q <= 1'b0;
      step_q <= 1'b0;
      step_last_q <= 1'b0;
      out_step_q <= 1'b0;
      out_last_q <= 1'b0;
    end else if (seq_dp_start || seq_dp_abort) begin
      fork_sort_q  <= 1'b0;
      fork_merge_q <= 1'b0;
      fork_set_q   <= 1'b0;
      fork_out_q   <= 1'b0;
    end else begin
      fork_sort_q  <= front_fork;
      fork_merge_q <= fork_sort_q && !single_path;
      fork_set_q   <= fork_merge_q;
      fork_out_q   <= fork_set;
      if (front_fork) begin
        step_q <= front_next;
        step_last_q <= lane_last[0];
      end
      if (fork_set) begin
        out_step_q <= step_q;
        out_last_q <= step_last_q;
      end
    end
  end

  // commits, decisions and path state by slot
  logic fork_commit;
  logic queue_hold;
  logic queue_empty;

  assign fork_commit = fork_out_q && out_last_q && !seq_dp_abort;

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
      list_log2_q <= seq_dp_prep.job.list_log2;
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

  assign pm_seq_pos_valid = path_pos_valid;
  assign pm_seq_pos_slot = path_pos_slot;
  assign pm_seq_path_log2 = path_log2;
  assign pm_crc_slot_valid = path_slot_valid;
  assign pm_seq_hold = leaf_s1_fork || hold_q || queue_hold;
  assign pm_seq_dec_idle = queue_empty && (flight_q == '0) && !seq_dp_abort;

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
  assign unused_signals = ^{seq_dp_prep, sel_valid, sel_first_bit, sel_step, sel_parent, sel_alt,
                            sel_pm, sel_pos_valid, leaf_valid, leaf_first_bit, leaf_pm,
                            leaf_pos_valid, merge_out_valid, unused_sort_alt_valid,
                            merge_set_valid, lane_last[L_MAX-1:1]};

endmodule
