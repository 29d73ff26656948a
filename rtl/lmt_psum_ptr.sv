// Partial sum pointers and left partial sums for G steps
//
// Every slot has one copy-on-write pointer per stage, naming the slot whose
// row holds its partial sums at that stage. A commit gives a slot its parent's
// pointers and points the stage it stores back to the slot itself. A G step
// picks one word per slot row, then every group takes its bits through the
// pointer of its own slot.
module lmt_psum_ptr
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  localparam int N_MAX_LOG = $clog2(N_MAX),
  localparam int STAGE_SEL_W = $clog2(N_MAX_LOG),
  localparam int LEFT_W = N_MAX / 2,
  localparam int WORDS = (LEFT_W > PE_NUM) ? LEFT_W / PE_NUM : 1,
  localparam int WORD_SEL_W = (WORDS > 1) ? $clog2(WORDS) : 1,
  localparam int CHUNK_W = POS_W - 4
) (
  input logic clk,
  input logic rst_n,

  // job start
  input logic seq_dp_start,

  // G step
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_g_s1,
  input logic [N_LOG_W-1:0] seq_dp_step_stage_s1,
  input logic [PE_GROUPS-1:0] seq_dp_grp_valid_s1,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] seq_dp_grp_slot_s1,
  input logic [PE_GROUPS-1:0][CHUNK_W-1:0] seq_dp_grp_chunk_s1,
  output logic [PE_NUM-1:0] psum_pe_beta,

  // leaf commit
  input logic pm_dp_commit_valid,
  input logic [L_MAX-1:0] pm_dp_commit_slot_valid,
  input logic [L_MAX-1:0][SLOT_W-1:0] pm_dp_commit_src_slot,

  // slots
  input logic [L_MAX-1:0][N_MAX_LOG-1:0] store_en,
  input logic [L_MAX-1:0][PE_GROUPS-1:0][PE_PER_GROUP-1:0] left_word,
  output logic [L_MAX-1:0][N_MAX_LOG-1:0][SLOT_W-1:0] parent_ptr,
  output logic [STAGE_SEL_W-1:0] left_stage,
  output logic [WORD_SEL_W-1:0] left_word_sel
);

  localparam int LANE_SEL_W = $clog2(PE_GROUPS);

  logic [L_MAX-1:0][N_MAX_LOG-1:0][SLOT_W-1:0] ptr_q;
  logic [L_MAX-1:0][N_MAX_LOG-1:0][SLOT_W-1:0] ptr_next;
  logic [N_LOG_W-1:0] step_left_stage;

  // G-step word select
  // Every group of a G step reads the same stage, and its chunk differs from
  // the others' only in the low LANE_SEL_W bits, so each slot offers one word
  // of PE_NUM bits and a group picks a copy and its chunk within that word.
  assign step_left_stage = seq_dp_step_stage_s1 - N_LOG_W'(1);
  assign left_stage = step_left_stage[STAGE_SEL_W-1:0];

  always_comb begin
    left_word_sel = '0;
    for (int g = 0; g < PE_GROUPS; g++) begin
      if (seq_dp_grp_valid_s1[g]) begin
        left_word_sel |= WORD_SEL_W'(seq_dp_grp_chunk_s1[g] >> LANE_SEL_W);
      end
    end
  end

  // left partial sums, bit i of the stage for lane i of the step
  always_comb begin
    psum_pe_beta = '0;
    for (int g = 0; g < PE_GROUPS; g++) begin
      if (seq_dp_step_valid_s1 && seq_dp_step_g_s1 && seq_dp_grp_valid_s1[g]) begin
        psum_pe_beta[g*PE_PER_GROUP+:PE_PER_GROUP] =
            left_word[ptr_q[seq_dp_grp_slot_s1[g]][left_stage]]
            [seq_dp_grp_chunk_s1[g][LANE_SEL_W-1:0]];
      end
    end
  end

  // Copy-on-write pointers. A committed slot takes its parent's pointers and
  // points the stage it stores back to itself.
  always_comb begin
    for (int q = 0; q < L_MAX; q++) begin
      parent_ptr[q] = ptr_q[pm_dp_commit_src_slot[q]];
      for (int t = 0; t < N_MAX_LOG; t++) begin
        if (seq_dp_start) begin
          ptr_next[q][t] = SLOT_W'(q);
        end else if (pm_dp_commit_valid && pm_dp_commit_slot_valid[q]) begin
          ptr_next[q][t] = store_en[q][t] ? SLOT_W'(q) : parent_ptr[q][t];
        end else begin
          ptr_next[q][t] = ptr_q[q][t];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < L_MAX; q++) begin
        for (int t = 0; t < N_MAX_LOG; t++) begin
          ptr_q[q][t] <= SLOT_W'(q);
        end
      end
    end else begin
      ptr_q <= ptr_next;
    end
  end

endmodule
