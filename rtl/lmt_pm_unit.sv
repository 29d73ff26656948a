// Path metrics, hard decisions and list state
//
// The unit takes a leaf's LLRs straight from the PE outputs of the step that
// produces it, decides the bits, updates the path metrics before any sort stage
// and commits the leaf to the partial sums and the path LLR pointers. At list
// size 1 the kept child is the only survivor, so a fork step commits in the
// same cycle and renormalization returns the PM to 0. Decisions queue for the
// CRC unit, and the sequencer holds while the queue cannot take two more.
module lmt_pm_unit
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // job start and abort
  input logic seq_dp_start,
  input lmt_prep_t seq_dp_prep,
  input logic seq_dp_abort,

  // leaf LLRs from the producing step
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_last_s1,
  input logic seq_dp_step_leaf_s1,
  input lmt_leaf_t seq_dp_leaf_s1,
  input logic [PE_GROUPS-1:0] seq_dp_grp_valid_s1,
  input logic signed [PE_NUM-1:0][LLR_W-1:0] pe_dp_llr,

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

  // path metrics and list order
  output logic [L_MAX-1:0] pm_crc_slot_valid,
  output logic [L_MAX-1:0][PM_W-1:0] pm_crc_pm,
  output logic [L_MAX-1:0][SLOT_W-1:0] pm_crc_list_pos
);

  localparam int DEC_W = $bits(lmt_dec_t);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  // list state seen by the sequencer
  logic [L_MAX-1:0] pos_valid_q;
  logic [L_MAX-1:0][SLOT_W-1:0] pos_slot_q;
  logic [LIST_LOG_W-1:0] path_log2_q;

  // path state seen by the CRC unit, kept until the next job's first leaf
  logic [L_MAX-1:0] slot_valid_q;
  logic [L_MAX-1:0][PM_W-1:0] pm_q;
  logic first_leaf_q;
  logic [K_W-1:0] info_count_q;
  logic discard_q;

  // leaf decision
  logic leaf_commit;
  logic leaf_fork;
  logic [L_MAX-1:0] slot_valid_cur;
  logic [L_MAX-1:0][PM_W-1:0] pm_cur;
  logic [L_MAX-1:0][PM_W-1:0] pm_next;
  logic [L_MAX-1:0] hard;
  logic signed [LLR_W-1:0] leaf_llr;
  logic [LLR_W-1:0] leaf_mag;
  logic [N_LOG_W-1:0] group_log2;
  lmt_dec_t commit;

  assign leaf_commit = seq_dp_step_valid_s1 && seq_dp_step_leaf_s1 && seq_dp_step_last_s1
                       && !seq_dp_abort;
  assign leaf_fork = (seq_dp_leaf_s1.cls == LEAF_BIT);
  assign group_log2 = N_LOG_W'(3) - N_LOG_W'(path_log2_q);
  assign slot_valid_cur = first_leaf_q ? L_MAX'(1) : slot_valid_q;
  assign pm_cur = first_leaf_q ? '0 : pm_q;

  always_comb begin
    hard = '0;
    pm_next = pm_cur;
    leaf_llr = '0;
    leaf_mag = '0;
    for (int p = 0; p < L_MAX; p++) begin
      if (pos_valid_q[p]) begin
        leaf_llr = pe_dp_llr[(p<<group_log2)*PE_PER_GROUP];
        leaf_mag = leaf_llr[LLR_W-1] ? -leaf_llr : leaf_llr;
        hard[pos_slot_q[p]] = leaf_llr[LLR_W-1];

        // frozen bit: penalty when the decision says 1, fork: renormalized kept child
        if (leaf_fork) begin
          pm_next[pos_slot_q[p]] = '0;
        end else if (leaf_llr[LLR_W-1]) begin
          pm_next[pos_slot_q[p]] = sat_pm({1'b0, pm_cur[pos_slot_q[p]]} + (PM_W + 1)'(leaf_mag));
        end
      end
    end
  end

  always_comb begin
    commit = '0;
    commit.slot_valid = slot_valid_cur;
    for (int q = 0; q < L_MAX; q++) begin
      commit.src_slot[q] = SLOT_W'(q);
      commit.bits[q][0]  = leaf_fork && hard[q];
    end
    commit.info_mask = LEAF_MAX'(leaf_fork);
    commit.first_info = info_count_q;
    commit.first_bit = seq_dp_leaf_s1.first_bit;
    commit.last = seq_dp_leaf_s1.last;
  end

  assign pm_dp_commit_valid = leaf_commit;
  assign pm_dp_commit_fork = leaf_fork;
  assign pm_dp_commit_size_log2 = seq_dp_leaf_s1.size_log2;
  assign pm_dp_commit = commit;

  // list and path state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_valid_q <= '0;
      pos_slot_q <= '0;
      path_log2_q <= '0;
      slot_valid_q <= '0;
      pm_q <= '0;
      first_leaf_q <= 1'b0;
      info_count_q <= '0;
    end else begin
      if (seq_dp_start) begin
        pos_valid_q <= L_MAX'(1);
        for (int p = 0; p < L_MAX; p++) begin
          pos_slot_q[p] <= SLOT_W'(p);
        end
        path_log2_q  <= '0;
        first_leaf_q <= 1'b1;
        info_count_q <= '0;
      end else begin
        if (leaf_commit) begin
          first_leaf_q <= 1'b0;
          slot_valid_q <= slot_valid_cur;
          pm_q <= pm_next;
          if (leaf_fork) begin
            info_count_q <= info_count_q + 1'b1;
          end
        end
      end
    end
  end

  assign pm_seq_pos_valid = pos_valid_q;
  assign pm_seq_pos_slot = pos_slot_q;
  assign pm_seq_path_log2 = path_log2_q;
  assign pm_crc_slot_valid = slot_valid_q;
  assign pm_crc_pm = pm_q;

  always_comb begin
    pm_crc_list_pos = '0;
    for (int p = 0; p < L_MAX; p++) begin
      pm_crc_list_pos[pos_slot_q[p]] = SLOT_W'(p);
    end
  end

  // decision queue to the CRC unit, emptied without delivery after an abort
  logic queue_push;
  logic queue_in_ready;
  logic queue_out_valid;
  logic [DEC_W-1:0] queue_out_data;
  logic [QUEUE_CNT_W-1:0] queue_count;

  assign queue_push = leaf_commit && (leaf_fork || seq_dp_leaf_s1.last);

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
  assign pm_seq_hold = (queue_count >= QUEUE_CNT_W'(QUEUE_DEPTH - 1));
  assign pm_seq_dec_idle = (queue_count == '0) && !seq_dp_abort;

  logic unused_inputs;
  assign unused_inputs = ^{seq_dp_prep, seq_dp_grp_valid_s1, queue_in_ready};

endmodule
