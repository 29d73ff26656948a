// Path metrics, fork steps and list state
//
// Each leaf arrives as per-position reductions from lmt_leaf_reduce. An R0 leaf
// adds its amount to every path in place. A forking leaf runs its steps through
// one pipeline: the front evaluates the step per path and adds the kept and
// alternative amounts, two sorters order both child lists, survivor selection
// merges them, and the path manager maps the survivors to slots. The next step
// of the same leaf starts from the survivor set, so steps issue every three
// cycles, and the leaf commits once after its last step. At list size 1 the
// kept child is the only survivor and the sort and merge are skipped.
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

  localparam int DEC_W = $bits(lmt_dec_t);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int FLIGHT_W = 3;

  function automatic logic [LEAF_MAX-1:0] leaf_info_mask(input lmt_leaf_cls_e cls,
                                                         input logic [LEAF_LOG_W-1:0] size_log2);
    logic [LEAF_MAX-1:0] all_bits;
    all_bits = (LEAF_MAX'(1) << (1 << size_log2)) - LEAF_MAX'(1);
    case (cls)
      LEAF_BIT: return LEAF_MAX'(1);
      LEAF_REP: return LEAF_MAX'(1) << ((1 << size_log2) - 1);
      LEAF_SPC: return all_bits & ~LEAF_MAX'(1);
      LEAF_R1:  return all_bits;
      default:  return '0;
    endcase
  endfunction

  // job state
  logic running_q;
  logic [LIST_LOG_W-1:0] list_log2_q;
  logic single_path;
  logic [K_W-1:0] info_count_q;
  logic [L_MAX-1:0][PM_W-1:0] pm_q;
  logic [FLIGHT_W-1:0] flight_q;
  logic hold_q;
  logic discard_q;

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

  // per-position state of the step in flight
  lmt_leaf_red_t [L_MAX-1:0] red_q;
  logic [L_MAX-1:0][LEAF_MAX-1:0] kept_word_q;
  logic [L_MAX-1:0][LEAF_MAX-1:0] alt_word_q;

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
  logic [L_MAX-1:0] lane_valid;
  logic [L_MAX-1:0][PM_W-1:0] lane_pm;
  logic [L_MAX-1:0][SLOT_W-1:0] lane_pos;
  lmt_leaf_red_t [L_MAX-1:0] lane_red;
  logic [L_MAX-1:0][LEAF_MAX-1:0] lane_word;
  lmt_leaf_step_t [L_MAX-1:0] lane_step;

  assign front_reduce = red_pm_valid && running_q && !seq_dp_abort;
  assign front_next = fork_set && !step_last_q;
  assign front_cls = front_reduce ? red_pm_leaf.cls : leaf_q.cls;
  assign front_size_log2 = front_reduce ? red_pm_leaf.size_log2 : leaf_q.size_log2;
  assign front_fork = front_reduce ? (red_pm_leaf.cls != LEAF_R0) : front_next;
  assign front_r0 = front_reduce && (red_pm_leaf.cls == LEAF_R0);

  always_comb begin
    for (int i = 0; i < L_MAX; i++) begin
      if (front_next) begin
        lane_valid[i] = set_child[i].valid;
        lane_pm[i] = set_child[i].pm - set_best_pm;
        lane_pos[i] = set_rank[i];
        lane_red[i] = red_q[set_child[i].parent];
        lane_word[i] = set_child[i].alt ? alt_word_q[set_child[i].parent]
                                        : kept_word_q[set_child[i].parent];
      end else begin
        lane_valid[i] = path_pos_valid[i];
        lane_pm[i] = pm_q[i];
        lane_pos[i] = SLOT_W'(i);
        lane_red[i] = red_pm_red[i];
        lane_word[i] = '0;
      end
    end
  end

  for (genvar i = 0; i < L_MAX; i++) begin : g_lane
    lmt_leaf_eval u_leaf_eval (
      .cls(front_cls),
      .size_log2(front_size_log2),
      .step(front_next),
      .red(lane_red[i]),
      .word(lane_word[i]),
      .out(lane_step[i])
    );
  end

  // children with their PM update, and the per-position state they carry
  always_ff @(posedge clk) begin
    if (front_fork) begin
      for (int i = 0; i < L_MAX; i++) begin
        kept_child_q[i].valid <= lane_valid[i];
        kept_child_q[i].pm <= add_pm(lane_pm[i], lane_step[i].kept_add);
        kept_child_q[i].alt <= 1'b0;
        kept_child_q[i].parent <= lane_pos[i];
        alt_child_q[i].valid <= lane_valid[i];
        alt_child_q[i].pm <= add_pm(lane_pm[i], lane_step[i].alt_add);
        alt_child_q[i].alt <= 1'b1;
        alt_child_q[i].parent <= lane_pos[i];
      end
      for (int k = 0; k < L_MAX; k++) begin
        for (int i = 0; i < L_MAX; i++) begin
          if (lane_pos[i] == SLOT_W'(k)) begin
            red_q[k] <= lane_red[i];
            kept_word_q[k] <= lane_step[i].kept_word;
            alt_word_q[k] <= lane_step[i].alt_word;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (front_reduce) begin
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

  // message bits of the last step's survivors, by slot
  logic [L_MAX-1:0][LEAF_MAX-1:0] commit_bits;
  logic [L_MAX-1:0][LEAF_MAX-1:0] commit_bits_q;

  always_comb begin
    commit_bits = '0;
    for (int i = 0; i < L_MAX; i++) begin
      if (set_child[i].valid) begin
        commit_bits[set_slot[i]] = leaf_polar(
            set_child[i].alt ? alt_word_q[set_child[i].parent] : kept_word_q[set_child[i].parent]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fork_set && step_last_q) begin
      commit_bits_q <= commit_bits;
    end
  end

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
        step_last_q <= lane_step[0].last;
      end
      if (fork_set) begin
        out_step_q <= step_q;
        out_last_q <= step_last_q;
      end
    end
  end

  // commit after the last fork step, or at execute for an R0 leaf
  logic fork_commit;
  lmt_dec_t commit;

  assign fork_commit = fork_out_q && out_last_q && !seq_dp_abort;

  always_comb begin
    commit = '0;
    commit.slot_valid = path_slot_valid;
    commit.first_info = info_count_q;
    if (fork_commit) begin
      commit.src_slot = path_src_slot;
      commit.bits = commit_bits_q;
      commit.info_mask = leaf_info_mask(leaf_q.cls, leaf_q.size_log2);
      commit.first_bit = leaf_q.first_bit;
      commit.last = leaf_q.last;
    end else begin
      for (int q = 0; q < L_MAX; q++) begin
        commit.src_slot[q] = SLOT_W'(q);
      end
      commit.first_bit = seq_dp_leaf_s1.first_bit;
      commit.last = seq_dp_leaf_s1.last;
    end
  end

  assign pm_dp_commit_valid = fork_commit || leaf_s1_r0;
  assign pm_dp_commit_fork = fork_commit;
  assign pm_dp_commit_size_log2 = fork_commit ? leaf_q.size_log2 : seq_dp_leaf_s1.size_log2;
  assign pm_dp_commit = commit;

  // path metrics by list position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_q <= '0;
    end else if (seq_dp_start) begin
      pm_q <= '0;
    end else if (front_r0) begin
      for (int p = 0; p < L_MAX; p++) begin
        if (path_pos_valid[p]) begin
          pm_q[p] <= add_pm(pm_q[p], lane_step[p].kept_add);
        end
      end
    end else if (fork_out_q) begin
      for (int p = 0; p < L_MAX; p++) begin
        pm_q[p] <= out_child[p].valid ? out_child[p].pm : '0;
      end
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
      info_count_q <= '0;
      flight_q <= '0;
      hold_q <= 1'b0;
    end else if (seq_dp_start) begin
      running_q <= 1'b1;
      list_log2_q <= seq_dp_prep.job.list_log2;
      info_count_q <= '0;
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
      if (fork_commit) begin
        info_count_q <= info_count_q + K_W'($countones(commit.info_mask));
      end
    end
  end

  assign pm_seq_pos_valid = path_pos_valid;
  assign pm_seq_pos_slot  = path_pos_slot;
  assign pm_seq_path_log2 = path_log2;

  // path state by slot for the CRC unit
  always_comb begin
    pm_crc_pm = '0;
    pm_crc_list_pos = '0;
    for (int p = 0; p < L_MAX; p++) begin
      if (path_pos_valid[p]) begin
        pm_crc_pm[path_pos_slot[p]] = pm_q[p];
        pm_crc_list_pos[path_pos_slot[p]] = SLOT_W'(p);
      end
    end
  end

  assign pm_crc_slot_valid = path_slot_valid;

  // decision queue to the CRC unit, emptied without delivery after an abort
  logic queue_push;
  logic queue_in_ready;
  logic queue_out_valid;
  logic [DEC_W-1:0] queue_out_data;
  logic [QUEUE_CNT_W-1:0] queue_count;

  assign queue_push = fork_commit || (leaf_s1_r0 && seq_dp_leaf_s1.last);

  lmt_fifo #(
    .WIDTH(DEC_W),
    .DEPTH(QUEUE_DEPTH)
  ) u_dec_queue (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(queue_push),
    .in_ready(queue_in_ready),
    .in_data(commit),
    .out_valid(queue_out_valid),
    .out_ready(discard_q || crc_pm_dec_ready),
    .out_data(queue_out_data),
    .count(queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else if (seq_dp_abort) begin
      discard_q <= 1'b1;
    end else if (queue_count == '0) begin
      discard_q <= 1'b0;
    end
  end

  assign pm_crc_dec_valid = queue_out_valid && !discard_q;
  assign pm_crc_dec = queue_out_data;
  assign pm_seq_hold = leaf_s1_fork || hold_q || (queue_count >= QUEUE_CNT_W'(QUEUE_DEPTH - 1));
  assign pm_seq_dec_idle = (queue_count == '0) && (flight_q == '0) && !seq_dp_abort;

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
  assign unused_signals = ^{seq_dp_prep, queue_in_ready, sel_valid, sel_first_bit, sel_step,
                            sel_parent, sel_alt, sel_pm, sel_pos_valid, leaf_valid,
                            leaf_first_bit, leaf_pm, leaf_pos_valid, merge_out_valid,
                            unused_sort_alt_valid, merge_set_valid, lane_step};

endmodule
