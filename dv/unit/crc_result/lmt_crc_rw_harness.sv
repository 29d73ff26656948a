// CRC unit and result writer joined as in the core, for the unit testbench
module lmt_crc_rw_harness
  import lmt_pkg::*;
#(
    parameter int N_MAX   = 1024,
    parameter bit CRC_ILV = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                  seq_crc_start,
    input lmt_prep_t             seq_crc_prep,
    input logic                  seq_crc_end,
    input logic      [CYC_W-1:0] seq_crc_cycles,
    input logic    [FLIPS_W-1:0] seq_dp_attempt,
    input logic    [FLIPS_W-1:0] pm_crc_flip_count,

    input  logic     pm_crc_dec_valid,
    output logic     crc_pm_dec_ready,
    input  lmt_dec_t pm_crc_dec,

    output logic                     crc_cols_rd_en,
    output logic         [  K_W-1:0] crc_cols_rd_addr,
    input  lmt_crc_col_t [LANES-1:0] cols_crc_col,

    output logic crc_seq_abort,
    output logic crc_seq_verdict,
    output logic crc_seq_retry,

    input logic [L_MAX-1:0]             pm_crc_slot_valid,
    input logic [L_MAX-1:0][  PM_W-1:0] pm_crc_pm,
    input logic [L_MAX-1:0][SLOT_W-1:0] pm_crc_list_pos,

    output logic                            rw_psum_log_rd_en,
    output logic                            rw_psum_log_half,
    output logic          [CNT_W-2:0]       rw_psum_log_addr,
    input  lmt_slot_log_t [      1:0]       psum_rw_log,
    input  logic          [CNT_W-1:0]       psum_rw_log_count,

    output logic                            rw_psum_blk_rd_en,
    output logic                            rw_psum_blk_half,
    output logic          [      1:0][SLOT_W-1:0] rw_psum_blk_slot,
    output logic          [      1:0][POS_W-6:0] rw_psum_blk_index,
    input  logic          [      1:0][LEAF_MAX-1:0] psum_rw_blk_bits,

    output logic               rw_ctor_frz_rd_en,
    output logic               rw_ctor_frz_half,
    output logic [N_LOG_W-1:0] rw_ctor_frz_addr,
    input  logic [       63:0] ctor_rw_frz_data,

    output logic                            rw_cols_pay_rd_en,
    output logic [              K_W-1:0]    rw_cols_pay_addr,
    input  logic [LANES-1:0][PAY_IDX_W-1:0] cols_rw_pay,
    output logic                            rw_cols_release,

    output logic rw_ctor_tbl_release,
    output logic rw_ctor_tbl_release_half,
    output logic rw_psum_msg_release,
    output logic rw_psum_msg_release_half,

    output logic                          core_fe_res_valid,
    input  logic                          fe_core_res_ready,
    output lmt_res_hdr_t                  core_fe_res_hdr,
    output logic         [RES_DATA_W-1:0] core_fe_res_data,
    output logic                          core_fe_res_last
);

  logic       crc_rw_final_valid;
  logic       rw_crc_final_ready;
  lmt_final_t crc_rw_final;
  lmt_prep_t  crc_rw_prep;

  lmt_crc_unit #(
      .CRC_ILV(CRC_ILV)
  ) u_crc_unit (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_crc_start     (seq_crc_start),
      .seq_crc_prep      (seq_crc_prep),
      .seq_crc_end       (seq_crc_end),
      .seq_crc_cycles    (seq_crc_cycles),
      .seq_dp_attempt    (seq_dp_attempt),
      .pm_crc_flip_count (pm_crc_flip_count),
      .pm_crc_dec_valid  (pm_crc_dec_valid),
      .crc_pm_dec_ready  (crc_pm_dec_ready),
      .pm_crc_dec        (pm_crc_dec),
      .crc_cols_rd_en    (crc_cols_rd_en),
      .crc_cols_rd_addr  (crc_cols_rd_addr),
      .cols_crc_col      (cols_crc_col),
      .crc_seq_abort     (crc_seq_abort),
      .crc_seq_verdict   (crc_seq_verdict),
      .crc_seq_retry     (crc_seq_retry),
      .pm_crc_slot_valid (pm_crc_slot_valid),
      .pm_crc_pm         (pm_crc_pm),
      .pm_crc_list_pos   (pm_crc_list_pos),
      .crc_rw_final_valid(crc_rw_final_valid),
      .rw_crc_final_ready(rw_crc_final_ready),
      .crc_rw_final      (crc_rw_final),
      .crc_rw_prep       (crc_rw_prep)
  );

  lmt_result_writer #(
      .N_MAX  (N_MAX),
      .CRC_ILV(CRC_ILV)
  ) u_result_writer (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .crc_rw_final_valid      (crc_rw_final_valid),
      .rw_crc_final_ready      (rw_crc_final_ready),
      .crc_rw_final            (crc_rw_final),
      .crc_rw_prep             (crc_rw_prep),
      .rw_psum_log_rd_en       (rw_psum_log_rd_en),
      .rw_psum_log_half        (rw_psum_log_half),
      .rw_psum_log_addr        (rw_psum_log_addr),
      .psum_rw_log             (psum_rw_log),
      .psum_rw_log_count       (psum_rw_log_count),
      .rw_psum_blk_rd_en       (rw_psum_blk_rd_en),
      .rw_psum_blk_half        (rw_psum_blk_half),
      .rw_psum_blk_slot        (rw_psum_blk_slot),
      .rw_psum_blk_index       (rw_psum_blk_index),
      .psum_rw_blk_bits        (psum_rw_blk_bits),
      .rw_ctor_frz_rd_en       (rw_ctor_frz_rd_en),
      .rw_ctor_frz_half        (rw_ctor_frz_half),
      .rw_ctor_frz_addr        (rw_ctor_frz_addr),
      .ctor_rw_frz_data        (ctor_rw_frz_data),
      .rw_cols_pay_rd_en       (rw_cols_pay_rd_en),
      .rw_cols_pay_addr        (rw_cols_pay_addr),
      .cols_rw_pay             (cols_rw_pay),
      .rw_cols_release         (rw_cols_release),
      .rw_ctor_tbl_release     (rw_ctor_tbl_release),
      .rw_ctor_tbl_release_half(rw_ctor_tbl_release_half),
      .rw_psum_msg_release     (rw_psum_msg_release),
      .rw_psum_msg_release_half(rw_psum_msg_release_half),
      .core_fe_res_valid       (core_fe_res_valid),
      .fe_core_res_ready       (fe_core_res_ready),
      .core_fe_res_hdr         (core_fe_res_hdr),
      .core_fe_res_data        (core_fe_res_data),
      .core_fe_res_last        (core_fe_res_last)
  );

endmodule
