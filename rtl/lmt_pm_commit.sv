// Leaf commits, decision queue and path state for the CRC unit
//
// A forking leaf commits after its last step with the message bits of the
// survivors, gathered by slot at the set stage. An R0 leaf commits at execute
// and moves no path. Every commit goes to the partial sums, and the decisions
// go to the CRC unit through a short queue that an abort empties without
// delivery.
module lmt_pm_commit
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // job start and abort
  input logic seq_dp_start,
  input logic seq_dp_abort,

  // R0 leaf at execute
  input lmt_leaf_t seq_dp_leaf_s1,
  input logic leaf_s1_r0,

  // last step of a forking leaf
  input lmt_leaf_t leaf_q,
  input logic fork_set,
  input logic fork_step_last,
  input logic fork_commit,

  // survivors at the set stage
  input logic [L_MAX-1:0] set_valid,
  input logic [L_MAX-1:0][SLOT_W-1:0] set_slot,
  input logic [L_MAX-1:0][LEAF_MAX-1:0] set_bits,

  // list state from the path manager
  input logic [L_MAX-1:0] path_pos_valid,
  input logic [L_MAX-1:0][SLOT_W-1:0] path_pos_slot,
  input logic [L_MAX-1:0] path_slot_valid,
  input logic [L_MAX-1:0][SLOT_W-1:0] path_src_slot,
  input logic [L_MAX-1:0][PM_W-1:0] pm_q,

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
  output logic [L_MAX-1:0][  PM_W-1:0] pm_crc_pm,
  output logic [L_MAX-1:0][SLOT_W-1:0] pm_crc_list_pos,

  // queue state for the sequencer hold
  output logic queue_hold,
  output logic queue_empty
);

  localparam int DEC_W = $bits(lmt_dec_t);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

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

  // message bits of the last step's survivors, by slot
  logic [L_MAX-1:0][LEAF_MAX-1:0] commit_bits;
  logic [L_MAX-1:0][LEAF_MAX-1:0] commit_bits_q;

  always_comb begin
    commit_bits = '0;
    for (int i = 0; i < L_MAX; i++) begin
      if (set_valid[i]) begin
        commit_bits[set_slot[i]] = set_bits[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fork_set && fork_step_last) begin
      commit_bits_q <= commit_bits;
    end
  end

  // commit after the last fork step, or at execute for an R0 leaf
  logic [K_W-1:0] info_count_q;
  lmt_dec_t commit;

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

  // information bits decided before the leaf
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_count_q <= '0;
    end else if (seq_dp_start) begin
      info_count_q <= '0;
    end else if (fork_commit) begin
      info_count_q <= info_count_q + K_W'($countones(commit.info_mask));
    end
  end

  // path state by slot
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

  // decision queue
  logic queue_push;
  logic queue_in_ready;
  logic queue_out_valid;
  logic [DEC_W-1:0] queue_out_data;
  logic [QUEUE_CNT_W-1:0] queue_count;
  logic discard_q;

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
  assign queue_hold = (queue_count >= QUEUE_CNT_W'(QUEUE_DEPTH - 1));
  assign queue_empty = (queue_count == '0);

  logic unused_signals;
  assign unused_signals = ^{seq_dp_leaf_s1.cls, queue_in_ready};

endmodule
