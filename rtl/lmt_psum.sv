// Partial sums, message rows and slot log
//
// Every slot keeps, per stage t, the 2^t partial sums of the last finished left
// child at that stage in its own lmt_psum_slot, read through a per-stage
// copy-on-write pointer in lmt_psum_ptr. A commit combines and stores within the
// slots in one cycle, while the pointers follow in the same cycle. Message rows
// and the slot log are double-buffered with user counts in lmt_psum_log, and the
// result writer reads two log entries and two 32-bit row blocks a cycle.
module lmt_psum
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit IHP_MACRO = 1'b0,
  localparam int CHUNK_W = POS_W - 4,
  localparam int BLOCK_W = POS_W - $clog2(LEAF_MAX)
) (
  input logic clk,
  input logic rst_n,

  // job start
  input logic seq_dp_start,
  input lmt_prep_t seq_dp_prep,
  input logic [FLIPS_W-1:0] seq_dp_attempt,
  output logic [1:0] psum_seq_msg_free,

  // left partial sums for G steps
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_g_s1,
  input logic [N_LOG_W-1:0] seq_dp_step_stage_s1,
  input logic [PE_GROUPS-1:0] seq_dp_grp_valid_s1,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] seq_dp_grp_slot_s1,
  input logic [PE_GROUPS-1:0][CHUNK_W-1:0] seq_dp_grp_chunk_s1,
  output logic [PE_NUM-1:0] psum_pe_beta,

  // leaf commit
  input logic pm_dp_commit_valid,
  input logic pm_dp_commit_fork,
  input logic [LEAF_LOG_W-1:0] pm_dp_commit_size_log2,
  input lmt_dec_t pm_dp_commit,

  // slot log read, an even and an odd entry a read
  input logic rw_psum_log_rd_en,
  input logic rw_psum_log_half,
  input logic [CNT_W-2:0] rw_psum_log_addr,
  output lmt_slot_log_t [1:0] psum_rw_log,
  output logic [CNT_W-1:0] psum_rw_log_count,

  // message row read, two blocks of 32 bits a read
  input logic rw_psum_blk_rd_en,
  input logic rw_psum_blk_half,
  input logic [1:0][SLOT_W-1:0] rw_psum_blk_slot,
  input logic [1:0][BLOCK_W-1:0] rw_psum_blk_index,
  output logic [1:0][LEAF_MAX-1:0] psum_rw_blk_bits,

  // message half release
  input logic rw_psum_msg_release,
  input logic rw_psum_msg_release_half
);

  localparam int N_MAX_LOG = $clog2(N_MAX);
  localparam int STAGE_SEL_W = $clog2(N_MAX_LOG);
  localparam int ROW_W = N_MAX - 1;
  localparam int LEFT_W = N_MAX / 2;
  localparam int WORDS = (LEFT_W > PE_NUM) ? LEFT_W / PE_NUM : 1;
  localparam int WORD_SEL_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int BLOCK_LOG = $clog2(LEAF_MAX);

  logic [L_MAX-1:0][ROW_W-1:0] psum_row;
  logic [L_MAX-1:0][N_MAX_LOG-1:0][SLOT_W-1:0] parent_ptr;
  logic [L_MAX-1:0][N_MAX_LOG-1:0] store_en;
  logic [STAGE_SEL_W-1:0] left_stage;
  logic [WORD_SEL_W-1:0] left_word_sel;
  logic [L_MAX-1:0][PE_GROUPS-1:0][PE_PER_GROUP-1:0] left_word;
  logic msg_wr_half;
  logic [LEAF_MAX-1:0] msg_wr_mask;
  logic [L_MAX-1:0][LEAF_MAX-1:0] msg_wr_bits;

  // pointers and G-step partial sums
  lmt_psum_ptr #(
    .N_MAX(N_MAX)
  ) u_ptr (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dp_start(seq_dp_start),
    .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
    .seq_dp_step_g_s1(seq_dp_step_g_s1),
    .seq_dp_step_stage_s1(seq_dp_step_stage_s1),
    .seq_dp_grp_valid_s1(seq_dp_grp_valid_s1),
    .seq_dp_grp_slot_s1(seq_dp_grp_slot_s1),
    .seq_dp_grp_chunk_s1(seq_dp_grp_chunk_s1),
    .psum_pe_beta(psum_pe_beta),
    .pm_dp_commit_valid(pm_dp_commit_valid),
    .pm_dp_commit_slot_valid(pm_dp_commit.slot_valid),
    .pm_dp_commit_src_slot(pm_dp_commit.src_slot),
    .store_en(store_en),
    .left_word(left_word),
    .parent_ptr(parent_ptr),
    .left_stage(left_stage),
    .left_word_sel(left_word_sel)
  );

  // one instance per slot
  for (genvar q = 0; q < L_MAX; q++) begin : g_slot
    lmt_psum_slot #(
      .N_MAX(N_MAX)
    ) u_slot (
      .clk(clk),
      .rows(psum_row),
      .commit_valid(pm_dp_commit_valid),
      .commit_slot_valid(pm_dp_commit.slot_valid[q]),
      .commit_parent_ptr(parent_ptr[q][N_MAX_LOG-2:0]),
      .commit_size_log2(pm_dp_commit_size_log2),
      .commit_first_bit(pm_dp_commit.first_bit[N_MAX_LOG-1:0]),
      .commit_bits(pm_dp_commit.bits[q]),
      .store_en(store_en[q]),
      .left_stage(left_stage),
      .left_word_sel(left_word_sel),
      .left_word(left_word[q]),
      .row(psum_row[q])
    );
  end

  // message halves and slot log
  lmt_psum_log #(
    .N_MAX(N_MAX),
    .IHP_MACRO(IHP_MACRO)
  ) u_log (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dp_start(seq_dp_start),
    .seq_dp_prep(seq_dp_prep),
    .seq_dp_attempt(seq_dp_attempt),
    .psum_seq_msg_free(psum_seq_msg_free),
    .pm_dp_commit_valid(pm_dp_commit_valid),
    .pm_dp_commit_fork(pm_dp_commit_fork),
    .pm_dp_commit_first_bit(pm_dp_commit.first_bit),
    .pm_dp_commit_src_slot(pm_dp_commit.src_slot),
    .pm_dp_commit_bits(pm_dp_commit.bits),
    .pm_dp_commit_info_mask(pm_dp_commit.info_mask),
    .msg_wr_half(msg_wr_half),
    .msg_wr_mask(msg_wr_mask),
    .msg_wr_bits(msg_wr_bits),
    .rw_psum_log_rd_en(rw_psum_log_rd_en),
    .rw_psum_log_half(rw_psum_log_half),
    .rw_psum_log_addr(rw_psum_log_addr),
    .psum_rw_log(psum_rw_log),
    .psum_rw_log_count(psum_rw_log_count),
    .rw_psum_msg_release(rw_psum_msg_release),
    .rw_psum_msg_release_half(rw_psum_msg_release_half)
  );

  // message rows
  lmt_msg_rows #(
    .N_MAX(N_MAX),
    .IHP_MACRO(IHP_MACRO)
  ) u_msg_rows (
    .clk(clk),
    .wr_en(pm_dp_commit_valid),
    .wr_half(msg_wr_half),
    .wr_block(pm_dp_commit.first_bit[POS_W-1:BLOCK_LOG]),
    .wr_slot_valid(pm_dp_commit.slot_valid),
    .wr_mask(msg_wr_mask),
    .wr_bits(msg_wr_bits),
    .rd_en(rw_psum_blk_rd_en),
    .rd_half(rw_psum_blk_half),
    .rd_slot(rw_psum_blk_slot),
    .rd_block(rw_psum_blk_index),
    .rd_bits(psum_rw_blk_bits)
  );

  logic unused_inputs;
  assign unused_inputs = ^{pm_dp_commit.first_info, pm_dp_commit.last};

endmodule
