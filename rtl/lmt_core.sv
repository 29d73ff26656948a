// Decoder core shared by both variants
//
// Code construction and rate recovery prepare the next job while the tree
// sequencer drives the PE array, path LLR memory, partial sums and PM unit
// through the current one. The CRC unit picks the winner and the result writer
// traces it back and emits the record. All unit boundaries are valid/ready or
// start/done pairs on double-buffered halves.
module lmt_core
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit IHP_MACRO = 1'b0,
  parameter bit SPECIAL_LEAVES = 1'b1,
  parameter bit CRC_ILV = 1'b0,
  parameter bit GATHER_WIDE = 1'b0
) (
  input logic clk,
  input logic rst_n,

  // job tokens
  input logic fe_core_job_valid,
  output logic core_fe_job_ready,
  input lmt_job_t fe_core_job,

  // LLRs of the current job in the buffer
  input logic [E_W-1:0] fe_core_llr_loaded,

  // LLR buffer read, one address per bank
  output logic [BUF_BANKS-1:0] core_buf_rd_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] core_buf_rd_addr,
  input logic [BUF_BANKS-1:0][LLR_CH_W-1:0] buf_core_rd_llr,

  // second LLR buffer read through port A, wide gather only
  output logic [BUF_BANKS-1:0] core_buf_rd_a_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] core_buf_rd_a_addr,
  input logic [BUF_BANKS-1:0][LLR_CH_W-1:0] buf_core_rd_a_llr,

  // LLR span of a job still to be read, and read completely
  output logic core_fe_llr_req,
  output logic [JOB_ID_W-1:0] core_fe_llr_req_id,
  output logic core_fe_llr_done,
  output logic [JOB_ID_W-1:0] core_fe_llr_done_id,

  // result records
  output logic core_fe_res_valid,
  input logic fe_core_res_ready,
  output lmt_res_hdr_t core_fe_res_hdr,
  output logic [RES_DATA_W-1:0] core_fe_res_data,
  output logic core_fe_res_last,

  output logic core_fe_idle
);

  localparam int CHUNK_W = POS_W - 4;
  localparam int CH_WR_LANES = GATHER_WIDE ? WIDE_LANES : LANES;

  // preparation
  logic ctor_rr_prep_valid;
  logic rr_ctor_prep_ready;
  lmt_prep_t ctor_rr_prep;
  logic ctor_seq_prep_valid;
  logic seq_ctor_prep_ready;
  lmt_prep_t ctor_seq_prep;
  logic seq_ctor_frz_rd_en;
  logic seq_ctor_frz_half;
  logic [N_LOG_W-1:0] seq_ctor_frz_addr;
  logic [63:0] ctor_seq_frz_data;
  logic [1:0][N_MAX/64-1:0] ctor_seq_frz_full;
  logic rw_ctor_frz_rd_en;
  logic rw_ctor_frz_half;
  logic [N_LOG_W-1:0] rw_ctor_frz_addr;
  logic [63:0] ctor_rw_frz_data;
  logic rw_ctor_tbl_release;
  logic rw_ctor_tbl_release_half;

  // downlink CRC tables
  logic ctor_cols_req_valid;
  logic cols_ctor_req_ready;
  logic [K_W-1:0] ctor_cols_k;
  logic [CRC_MAX-1:0] cols_ctor_init;
  logic crc_cols_rd_en;
  logic [K_W-1:0] crc_cols_rd_addr;
  lmt_crc_col_t [LANES-1:0] cols_crc_col;
  logic rw_cols_pay_rd_en;
  logic [K_W-1:0] rw_cols_pay_addr;
  logic [LANES-1:0][PAY_IDX_W-1:0] cols_rw_pay;
  logic rw_cols_release;

  // channel memory
  logic [CH_WR_LANES-1:0] rr_ch_wr_en;
  logic rr_ch_wr_half;
  logic rr_ch_wr_acc;
  logic [CH_WR_LANES-1:0][POS_W-1:0] rr_ch_wr_addr;
  logic signed [CH_WR_LANES-1:0][LLR_W-1:0] rr_ch_wr_llr;
  logic rr_seq_prep_valid;
  logic seq_rr_prep_ready;
  lmt_prep_t rr_seq_prep;
  logic seq_rr_ch_release;
  logic seq_rr_ch_release_half;

  // sequencer to datapath
  logic seq_dp_start;
  lmt_prep_t seq_dp_prep;
  logic [FLIPS_W-1:0] seq_dp_attempt;
  logic seq_dp_abort;
  logic seq_dp_step_valid_s0;
  logic [N_LOG_W-1:0] seq_dp_step_stage_s0;
  logic [PE_GROUPS-1:0] seq_dp_grp_valid_s0;
  logic [PE_GROUPS-1:0][SLOT_W-1:0] seq_dp_grp_slot_s0;
  logic [PE_GROUPS-1:0][CHUNK_W-1:0] seq_dp_grp_chunk_s0;
  logic seq_dp_step_valid_s1;
  logic seq_dp_step_g_s1;
  logic seq_dp_step_pass_s1;
  logic [N_LOG_W-1:0] seq_dp_step_stage_s1;
  logic seq_dp_step_last_s1;
  logic seq_dp_step_leaf_s1;
  lmt_leaf_t seq_dp_leaf_s1;
  logic [PE_GROUPS-1:0] seq_dp_grp_valid_s1;
  logic [PE_GROUPS-1:0][SLOT_W-1:0] seq_dp_grp_slot_s1;
  logic [PE_GROUPS-1:0][CHUNK_W-1:0] seq_dp_grp_chunk_s1;

  // PE operands and results
  logic signed [PE_NUM-1:0][LLR_W-1:0] mem_pe_llr_a;
  logic signed [PE_NUM-1:0][LLR_W-1:0] mem_pe_llr_b;
  logic [PE_NUM-1:0] psum_pe_beta;
  logic signed [PE_NUM-1:0][LLR_W-1:0] pe_dp_llr;

  // PM unit
  logic pm_seq_hold;
  logic pm_seq_dec_idle;
  logic [L_MAX-1:0] pm_seq_pos_valid;
  logic [L_MAX-1:0][SLOT_W-1:0] pm_seq_pos_slot;
  logic [LIST_LOG_W-1:0] pm_seq_path_log2;
  logic pm_dp_commit_valid;
  logic pm_dp_commit_fork;
  logic [LEAF_LOG_W-1:0] pm_dp_commit_size_log2;
  lmt_dec_t pm_dp_commit;
  logic [1:0] psum_seq_msg_free;

  // leaf reductions
  logic red_pm_valid;
  lmt_leaf_t red_pm_leaf;
  lmt_leaf_red_t [L_MAX-1:0] red_pm_red;

  // CRC unit
  logic seq_crc_start;
  lmt_prep_t seq_crc_prep;
  logic seq_crc_end;
  logic [CYC_W-1:0] seq_crc_cycles;
  logic pm_crc_dec_valid;
  logic crc_pm_dec_ready;
  lmt_dec_t pm_crc_dec;
  logic crc_seq_abort;
  logic crc_seq_verdict;
  logic crc_seq_retry;
  logic [FLIPS_W-1:0] pm_crc_flip_count;
  logic [L_MAX-1:0] pm_crc_slot_valid;
  logic [L_MAX-1:0][PM_W-1:0] pm_crc_pm;
  logic [L_MAX-1:0][SLOT_W-1:0] pm_crc_list_pos;
  logic crc_rw_final_valid;
  logic rw_crc_final_ready;
  lmt_final_t crc_rw_final;
  lmt_prep_t crc_rw_prep;

  // result writer
  logic rw_psum_log_rd_en;
  logic rw_psum_log_half;
  logic [CNT_W-2:0] rw_psum_log_addr;
  lmt_slot_log_t [1:0] psum_rw_log;
  logic [CNT_W-1:0] psum_rw_log_count;
  logic rw_psum_blk_rd_en;
  logic rw_psum_blk_half;
  logic [1:0][SLOT_W-1:0] rw_psum_blk_slot;
  logic [1:0][POS_W-6:0] rw_psum_blk_index;
  logic [1:0][LEAF_MAX-1:0] psum_rw_blk_bits;
  logic rw_psum_msg_release;
  logic rw_psum_msg_release_half;

  // preparation
  lmt_code_ctor #(
    .N_MAX  (N_MAX),
    .CRC_ILV(CRC_ILV)
  ) u_code_ctor (
    .clk(clk),
    .rst_n(rst_n),
    .fe_ctor_job_valid(fe_core_job_valid),
    .ctor_fe_job_ready(core_fe_job_ready),
    .fe_ctor_job(fe_core_job),
    .ctor_rr_prep_valid(ctor_rr_prep_valid),
    .rr_ctor_prep_ready(rr_ctor_prep_ready),
    .ctor_rr_prep(ctor_rr_prep),
    .ctor_seq_prep_valid(ctor_seq_prep_valid),
    .seq_ctor_prep_ready(seq_ctor_prep_ready),
    .ctor_seq_prep(ctor_seq_prep),
    .seq_ctor_frz_rd_en(seq_ctor_frz_rd_en),
    .seq_ctor_frz_half(seq_ctor_frz_half),
    .seq_ctor_frz_addr(seq_ctor_frz_addr),
    .ctor_seq_frz_data(ctor_seq_frz_data),
    .ctor_seq_frz_full(ctor_seq_frz_full),
    .rw_ctor_frz_rd_en(rw_ctor_frz_rd_en),
    .rw_ctor_frz_half(rw_ctor_frz_half),
    .rw_ctor_frz_addr(rw_ctor_frz_addr),
    .ctor_rw_frz_data(ctor_rw_frz_data),
    .ctor_cols_req_valid(ctor_cols_req_valid),
    .cols_ctor_req_ready(cols_ctor_req_ready),
    .ctor_cols_k(ctor_cols_k),
    .cols_ctor_init(cols_ctor_init),
    .rw_ctor_tbl_release(rw_ctor_tbl_release),
    .rw_ctor_tbl_release_half(rw_ctor_tbl_release_half)
  );

  // One copy of the downlink column and payload-index tables, shared by
  // every job of the same K. The uplink has no tables: its CRC unit steps a
  // running column and its payload is the information bits in order.
  if (CRC_ILV) begin : g_cols
    lmt_crc_cols u_crc_cols (
      .clk(clk),
      .rst_n(rst_n),
      .ctor_cols_req_valid(ctor_cols_req_valid),
      .cols_ctor_req_ready(cols_ctor_req_ready),
      .ctor_cols_k(ctor_cols_k),
      .cols_ctor_init(cols_ctor_init),
      .crc_cols_rd_en(crc_cols_rd_en),
      .crc_cols_rd_addr(crc_cols_rd_addr),
      .cols_crc_col(cols_crc_col),
      .rw_cols_pay_rd_en(rw_cols_pay_rd_en),
      .rw_cols_pay_addr(rw_cols_pay_addr),
      .cols_rw_pay(cols_rw_pay),
      .rw_cols_release(rw_cols_release)
    );
  end else begin : g_no_cols
    assign cols_ctor_req_ready = 1'b1;
    assign cols_ctor_init = '0;
    assign cols_crc_col = '0;
    assign cols_rw_pay = '0;

    logic unused_cols;
    assign unused_cols = ^{ctor_cols_req_valid, ctor_cols_k, crc_cols_rd_en, crc_cols_rd_addr,
                           rw_cols_pay_rd_en, rw_cols_pay_addr, rw_cols_release};
  end

  lmt_rate_recovery #(
    .N_MAX(N_MAX),
    .GATHER_WIDE(GATHER_WIDE)
  ) u_rate_recovery (
    .clk(clk),
    .rst_n(rst_n),
    .ctor_rr_prep_valid(ctor_rr_prep_valid),
    .rr_ctor_prep_ready(rr_ctor_prep_ready),
    .ctor_rr_prep(ctor_rr_prep),
    .fe_rr_llr_loaded(fe_core_llr_loaded),
    .rr_buf_rd_en(core_buf_rd_en),
    .rr_buf_rd_addr(core_buf_rd_addr),
    .buf_rr_rd_llr(buf_core_rd_llr),
    .rr_buf_rd_a_en(core_buf_rd_a_en),
    .rr_buf_rd_a_addr(core_buf_rd_a_addr),
    .buf_rr_rd_a_llr(buf_core_rd_a_llr),
    .rr_ch_wr_en(rr_ch_wr_en),
    .rr_ch_wr_half(rr_ch_wr_half),
    .rr_ch_wr_acc(rr_ch_wr_acc),
    .rr_ch_wr_addr(rr_ch_wr_addr),
    .rr_ch_wr_llr(rr_ch_wr_llr),
    .rr_seq_prep_valid(rr_seq_prep_valid),
    .seq_rr_prep_ready(seq_rr_prep_ready),
    .rr_seq_prep(rr_seq_prep),
    .seq_rr_ch_release(seq_rr_ch_release),
    .seq_rr_ch_release_half(seq_rr_ch_release_half),
    .rr_fe_llr_req(core_fe_llr_req),
    .rr_fe_llr_req_id(core_fe_llr_req_id),
    .rr_fe_llr_done(core_fe_llr_done),
    .rr_fe_llr_done_id(core_fe_llr_done_id)
  );

  // decode
  lmt_tree_seq #(
    .N_MAX(N_MAX),
    .IHP_MACRO(IHP_MACRO),
    .SPECIAL_LEAVES(SPECIAL_LEAVES)
  ) u_tree_seq (
    .clk(clk),
    .rst_n(rst_n),
    .ctor_seq_prep_valid(ctor_seq_prep_valid),
    .seq_ctor_prep_ready(seq_ctor_prep_ready),
    .ctor_seq_prep(ctor_seq_prep),
    .seq_ctor_frz_rd_en(seq_ctor_frz_rd_en),
    .seq_ctor_frz_half(seq_ctor_frz_half),
    .seq_ctor_frz_addr(seq_ctor_frz_addr),
    .ctor_seq_frz_data(ctor_seq_frz_data),
    .ctor_seq_frz_full(ctor_seq_frz_full),
    .rr_seq_prep_valid(rr_seq_prep_valid),
    .seq_rr_prep_ready(seq_rr_prep_ready),
    .rr_seq_prep(rr_seq_prep),
    .seq_rr_ch_release(seq_rr_ch_release),
    .seq_rr_ch_release_half(seq_rr_ch_release_half),
    .psum_seq_msg_free(psum_seq_msg_free),
    .pm_seq_hold(pm_seq_hold),
    .pm_seq_dec_idle(pm_seq_dec_idle),
    .pm_seq_pos_valid(pm_seq_pos_valid),
    .pm_seq_pos_slot(pm_seq_pos_slot),
    .pm_seq_path_log2(pm_seq_path_log2),
    .seq_crc_start(seq_crc_start),
    .seq_crc_prep(seq_crc_prep),
    .seq_crc_end(seq_crc_end),
    .seq_crc_cycles(seq_crc_cycles),
    .crc_seq_abort(crc_seq_abort),
    .crc_seq_verdict(crc_seq_verdict),
    .crc_seq_retry(crc_seq_retry),
    .seq_dp_start(seq_dp_start),
    .seq_dp_prep(seq_dp_prep),
    .seq_dp_attempt(seq_dp_attempt),
    .seq_dp_abort(seq_dp_abort),
    .seq_dp_step_valid_s0(seq_dp_step_valid_s0),
    .seq_dp_step_stage_s0(seq_dp_step_stage_s0),
    .seq_dp_grp_valid_s0(seq_dp_grp_valid_s0),
    .seq_dp_grp_slot_s0(seq_dp_grp_slot_s0),
    .seq_dp_grp_chunk_s0(seq_dp_grp_chunk_s0),
    .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
    .seq_dp_step_g_s1(seq_dp_step_g_s1),
    .seq_dp_step_pass_s1(seq_dp_step_pass_s1),
    .seq_dp_step_stage_s1(seq_dp_step_stage_s1),
    .seq_dp_step_last_s1(seq_dp_step_last_s1),
    .seq_dp_step_leaf_s1(seq_dp_step_leaf_s1),
    .seq_dp_leaf_s1(seq_dp_leaf_s1),
    .seq_dp_grp_valid_s1(seq_dp_grp_valid_s1),
    .seq_dp_grp_slot_s1(seq_dp_grp_slot_s1),
    .seq_dp_grp_chunk_s1(seq_dp_grp_chunk_s1)
  );

  lmt_llr_mem #(
    .N_MAX(N_MAX),
    .IHP_MACRO(IHP_MACRO),
    .CH_WR_LANES(CH_WR_LANES)
  ) u_llr_mem (
    .clk(clk),
    .rst_n(rst_n),
    .rr_ch_wr_en(rr_ch_wr_en),
    .rr_ch_wr_half(rr_ch_wr_half),
    .rr_ch_wr_acc(rr_ch_wr_acc),
    .rr_ch_wr_addr(rr_ch_wr_addr),
    .rr_ch_wr_llr(rr_ch_wr_llr),
    .seq_dp_start(seq_dp_start),
    .seq_dp_prep(seq_dp_prep),
    .seq_dp_step_valid_s0(seq_dp_step_valid_s0),
    .seq_dp_step_stage_s0(seq_dp_step_stage_s0),
    .seq_dp_grp_valid_s0(seq_dp_grp_valid_s0),
    .seq_dp_grp_slot_s0(seq_dp_grp_slot_s0),
    .seq_dp_grp_chunk_s0(seq_dp_grp_chunk_s0),
    .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
    .seq_dp_step_leaf_s1(seq_dp_step_leaf_s1),
    .seq_dp_step_stage_s1(seq_dp_step_stage_s1),
    .seq_dp_grp_valid_s1(seq_dp_grp_valid_s1),
    .seq_dp_grp_slot_s1(seq_dp_grp_slot_s1),
    .seq_dp_grp_chunk_s1(seq_dp_grp_chunk_s1),
    .mem_pe_llr_a(mem_pe_llr_a),
    .mem_pe_llr_b(mem_pe_llr_b),
    .pe_dp_llr(pe_dp_llr),
    .pm_dp_commit_valid(pm_dp_commit_valid),
    .pm_dp_commit_fork(pm_dp_commit_fork),
    .pm_dp_commit(pm_dp_commit)
  );

  lmt_pe_array u_pe_array (
    .seq_dp_step_g_s1(seq_dp_step_g_s1),
    .seq_dp_step_pass_s1(seq_dp_step_pass_s1),
    .mem_pe_llr_a(mem_pe_llr_a),
    .mem_pe_llr_b(mem_pe_llr_b),
    .psum_pe_beta(psum_pe_beta),
    .pe_dp_llr(pe_dp_llr)
  );

  lmt_leaf_reduce u_leaf_reduce (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dp_start(seq_dp_start),
    .seq_dp_abort(seq_dp_abort),
    .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
    .seq_dp_step_last_s1(seq_dp_step_last_s1),
    .seq_dp_step_leaf_s1(seq_dp_step_leaf_s1),
    .seq_dp_leaf_s1(seq_dp_leaf_s1),
    .seq_dp_grp_valid_s1(seq_dp_grp_valid_s1),
    .seq_dp_grp_chunk_s1(seq_dp_grp_chunk_s1),
    .pm_seq_path_log2(pm_seq_path_log2),
    .pe_dp_llr(pe_dp_llr),
    .red_pm_valid(red_pm_valid),
    .red_pm_leaf(red_pm_leaf),
    .red_pm_red(red_pm_red)
  );

  lmt_psum #(
    .N_MAX(N_MAX),
    .IHP_MACRO(IHP_MACRO)
  ) u_psum (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dp_start(seq_dp_start),
    .seq_dp_prep(seq_dp_prep),
    .seq_dp_attempt(seq_dp_attempt),
    .psum_seq_msg_free(psum_seq_msg_free),
    .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
    .seq_dp_step_g_s1(seq_dp_step_g_s1),
    .seq_dp_step_stage_s1(seq_dp_step_stage_s1),
    .seq_dp_grp_valid_s1(seq_dp_grp_valid_s1),
    .seq_dp_grp_slot_s1(seq_dp_grp_slot_s1),
    .seq_dp_grp_chunk_s1(seq_dp_grp_chunk_s1),
    .psum_pe_beta(psum_pe_beta),
    .pm_dp_commit_valid(pm_dp_commit_valid),
    .pm_dp_commit_fork(pm_dp_commit_fork),
    .pm_dp_commit_size_log2(pm_dp_commit_size_log2),
    .pm_dp_commit(pm_dp_commit),
    .rw_psum_log_rd_en(rw_psum_log_rd_en),
    .rw_psum_log_half(rw_psum_log_half),
    .rw_psum_log_addr(rw_psum_log_addr),
    .psum_rw_log(psum_rw_log),
    .psum_rw_log_count(psum_rw_log_count),
    .rw_psum_blk_rd_en(rw_psum_blk_rd_en),
    .rw_psum_blk_half(rw_psum_blk_half),
    .rw_psum_blk_slot(rw_psum_blk_slot),
    .rw_psum_blk_index(rw_psum_blk_index),
    .psum_rw_blk_bits(psum_rw_blk_bits),
    .rw_psum_msg_release(rw_psum_msg_release),
    .rw_psum_msg_release_half(rw_psum_msg_release_half)
  );

  lmt_pm_unit u_pm_unit (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dp_start(seq_dp_start),
    .seq_dp_prep(seq_dp_prep),
    .seq_dp_attempt(seq_dp_attempt),
    .seq_dp_abort(seq_dp_abort),
    .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
    .seq_dp_step_last_s1(seq_dp_step_last_s1),
    .seq_dp_step_leaf_s1(seq_dp_step_leaf_s1),
    .seq_dp_leaf_s1(seq_dp_leaf_s1),
    .red_pm_valid(red_pm_valid),
    .red_pm_leaf(red_pm_leaf),
    .red_pm_red(red_pm_red),
    .pm_seq_hold(pm_seq_hold),
    .pm_seq_dec_idle(pm_seq_dec_idle),
    .pm_seq_pos_valid(pm_seq_pos_valid),
    .pm_seq_pos_slot(pm_seq_pos_slot),
    .pm_seq_path_log2(pm_seq_path_log2),
    .pm_dp_commit_valid(pm_dp_commit_valid),
    .pm_dp_commit_fork(pm_dp_commit_fork),
    .pm_dp_commit_size_log2(pm_dp_commit_size_log2),
    .pm_dp_commit(pm_dp_commit),
    .pm_crc_dec_valid(pm_crc_dec_valid),
    .crc_pm_dec_ready(crc_pm_dec_ready),
    .pm_crc_dec(pm_crc_dec),
    .pm_crc_slot_valid(pm_crc_slot_valid),
    .pm_crc_pm(pm_crc_pm),
    .pm_crc_list_pos(pm_crc_list_pos),
    .pm_crc_flip_count(pm_crc_flip_count)
  );

  // result
  lmt_crc_unit #(
    .CRC_ILV(CRC_ILV)
  ) u_crc_unit (
    .clk(clk),
    .rst_n(rst_n),
    .seq_crc_start(seq_crc_start),
    .seq_crc_prep(seq_crc_prep),
    .seq_crc_end(seq_crc_end),
    .seq_crc_cycles(seq_crc_cycles),
    .seq_dp_attempt(seq_dp_attempt),
    .pm_crc_flip_count(pm_crc_flip_count),
    .pm_crc_dec_valid(pm_crc_dec_valid),
    .crc_pm_dec_ready(crc_pm_dec_ready),
    .pm_crc_dec(pm_crc_dec),
    .crc_cols_rd_en(crc_cols_rd_en),
    .crc_cols_rd_addr(crc_cols_rd_addr),
    .cols_crc_col(cols_crc_col),
    .crc_seq_abort(crc_seq_abort),
    .crc_seq_verdict(crc_seq_verdict),
    .crc_seq_retry(crc_seq_retry),
    .pm_crc_slot_valid(pm_crc_slot_valid),
    .pm_crc_pm(pm_crc_pm),
    .pm_crc_list_pos(pm_crc_list_pos),
    .crc_rw_final_valid(crc_rw_final_valid),
    .rw_crc_final_ready(rw_crc_final_ready),
    .crc_rw_final(crc_rw_final),
    .crc_rw_prep(crc_rw_prep)
  );

  lmt_result_writer #(
    .N_MAX  (N_MAX),
    .CRC_ILV(CRC_ILV)
  ) u_result_writer (
    .clk(clk),
    .rst_n(rst_n),
    .crc_rw_final_valid(crc_rw_final_valid),
    .rw_crc_final_ready(rw_crc_final_ready),
    .crc_rw_final(crc_rw_final),
    .crc_rw_prep(crc_rw_prep),
    .rw_psum_log_rd_en(rw_psum_log_rd_en),
    .rw_psum_log_half(rw_psum_log_half),
    .rw_psum_log_addr(rw_psum_log_addr),
    .psum_rw_log(psum_rw_log),
    .psum_rw_log_count(psum_rw_log_count),
    .rw_psum_blk_rd_en(rw_psum_blk_rd_en),
    .rw_psum_blk_half(rw_psum_blk_half),
    .rw_psum_blk_slot(rw_psum_blk_slot),
    .rw_psum_blk_index(rw_psum_blk_index),
    .psum_rw_blk_bits(psum_rw_blk_bits),
    .rw_ctor_frz_rd_en(rw_ctor_frz_rd_en),
    .rw_ctor_frz_half(rw_ctor_frz_half),
    .rw_ctor_frz_addr(rw_ctor_frz_addr),
    .ctor_rw_frz_data(ctor_rw_frz_data),
    .rw_cols_pay_rd_en(rw_cols_pay_rd_en),
    .rw_cols_pay_addr(rw_cols_pay_addr),
    .cols_rw_pay(cols_rw_pay),
    .rw_cols_release(rw_cols_release),
    .rw_ctor_tbl_release(rw_ctor_tbl_release),
    .rw_ctor_tbl_release_half(rw_ctor_tbl_release_half),
    .rw_psum_msg_release(rw_psum_msg_release),
    .rw_psum_msg_release_half(rw_psum_msg_release_half),
    .core_fe_res_valid(core_fe_res_valid),
    .fe_core_res_ready(fe_core_res_ready),
    .core_fe_res_hdr(core_fe_res_hdr),
    .core_fe_res_data(core_fe_res_data),
    .core_fe_res_last(core_fe_res_last)
  );

  // idle when every accepted job has left its last result beat
  lmt_core_idle u_idle (
    .clk(clk),
    .rst_n(rst_n),
    .fe_core_job_valid(fe_core_job_valid),
    .core_fe_job_ready(core_fe_job_ready),
    .core_fe_res_valid(core_fe_res_valid),
    .fe_core_res_ready(fe_core_res_ready),
    .core_fe_res_last(core_fe_res_last),
    .core_fe_idle(core_fe_idle)
  );

endmodule
