// Code construction with a special-leaf and a bit-leaf schedule builder on its frozen map,
// and with the interleaved CRC the column table on its request port
module lmt_code_sched_harness
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit CRC_ILV = 1'b0,
  localparam int FRZ_WORDS = N_MAX / 64
) (
  input logic clk,
  input logic rst_n,

  input logic fe_ctor_job_valid,
  output logic ctor_fe_job_ready,
  input lmt_job_t fe_ctor_job,

  output logic ctor_rr_prep_valid,
  input logic rr_ctor_prep_ready,
  output lmt_prep_t ctor_rr_prep,
  output logic ctor_seq_prep_valid,
  input logic seq_ctor_prep_ready,
  output lmt_prep_t ctor_seq_prep,

  input logic seq_ctor_frz_rd_en,
  input logic seq_ctor_frz_half,
  input logic [N_LOG_W-1:0] seq_ctor_frz_addr,
  output logic [63:0] ctor_seq_frz_data,
  output logic [1:0][FRZ_WORDS-1:0] ctor_seq_frz_full,

  input logic rw_ctor_frz_rd_en,
  input logic rw_ctor_frz_half,
  input logic [N_LOG_W-1:0] rw_ctor_frz_addr,
  output logic [63:0] ctor_rw_frz_data,

  // column table, tied off without the interleaved CRC
  output logic ctor_cols_req_valid,
  output logic cols_ctor_req_ready,
  input logic crc_cols_rd_en,
  input logic [K_W-1:0] crc_cols_rd_addr,
  output lmt_crc_col_t [LANES-1:0] cols_crc_col,
  input logic rw_cols_pay_rd_en,
  input logic [K_W-1:0] rw_cols_pay_addr,
  output logic [LANES-1:0][PAY_IDX_W-1:0] cols_rw_pay,
  input logic rw_cols_release,

  input logic rw_ctor_tbl_release,
  input logic rw_ctor_tbl_release_half,

  // builders, started one at a time while the testbench does not read the frozen map
  input logic build_start,
  input logic build_special,
  input logic [N_LOG_W-1:0] build_n_log2,
  input logic build_half,
  output logic build_busy,
  output logic build_leaf_valid,
  output lmt_leaf_t build_leaf
);

  logic frz_rd_en;
  logic frz_half;
  logic [N_LOG_W-1:0] frz_addr;
  logic [1:0] mode_start;
  logic [1:0] mode_busy;
  logic [1:0] mode_rd_en;
  logic [1:0] mode_rd_half;
  logic [1:0][N_LOG_W-1:0] mode_rd_addr;
  logic [1:0] mode_leaf_valid;
  lmt_leaf_t [1:0] mode_leaf;
  logic [K_W-1:0] ctor_cols_k;
  logic [CRC_MAX-1:0] cols_ctor_init;

  lmt_code_ctor #(
    .N_MAX  (N_MAX),
    .CRC_ILV(CRC_ILV)
  ) u_code_ctor (
    .clk(clk),
    .rst_n(rst_n),
    .fe_ctor_job_valid(fe_ctor_job_valid),
    .ctor_fe_job_ready(ctor_fe_job_ready),
    .fe_ctor_job(fe_ctor_job),
    .ctor_rr_prep_valid(ctor_rr_prep_valid),
    .rr_ctor_prep_ready(rr_ctor_prep_ready),
    .ctor_rr_prep(ctor_rr_prep),
    .ctor_seq_prep_valid(ctor_seq_prep_valid),
    .seq_ctor_prep_ready(seq_ctor_prep_ready),
    .ctor_seq_prep(ctor_seq_prep),
    .seq_ctor_frz_rd_en(frz_rd_en),
    .seq_ctor_frz_half(frz_half),
    .seq_ctor_frz_addr(frz_addr),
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
    assign cols_ctor_req_ready = 1'b0;
    assign cols_ctor_init = '0;
    assign cols_crc_col = '0;
    assign cols_rw_pay = '0;
  end

  // mode 0 builds bit leaves, mode 1 special leaves
  for (genvar m = 0; m < 2; m++) begin : g_mode
    assign mode_start[m] = build_start && (build_special == 1'(m));

    lmt_sched_build #(
      .N_MAX(N_MAX),
      .SPECIAL_LEAVES(1'(m))
    ) u_build (
      .clk(clk),
      .rst_n(rst_n),
      .seq_build_start(mode_start[m]),
      .seq_build_abort(1'b0),
      .seq_build_n_log2(build_n_log2),
      .seq_build_half(build_half),
      .ctor_build_frz_full(ctor_seq_frz_full[build_half]),
      .build_seq_busy(mode_busy[m]),
      .build_ctor_frz_rd_en(mode_rd_en[m]),
      .build_ctor_frz_half(mode_rd_half[m]),
      .build_ctor_frz_addr(mode_rd_addr[m]),
      .ctor_build_frz_data(ctor_seq_frz_data),
      .build_seq_leaf_valid(mode_leaf_valid[m]),
      .build_seq_leaf(mode_leaf[m])
    );
  end

  always_comb begin
    frz_rd_en = seq_ctor_frz_rd_en;
    frz_half  = seq_ctor_frz_half;
    frz_addr  = seq_ctor_frz_addr;
    for (int m = 0; m < 2; m++) begin
      if (mode_rd_en[m]) begin
        frz_rd_en = 1'b1;
        frz_half  = mode_rd_half[m];
        frz_addr  = mode_rd_addr[m];
      end
    end
  end

  assign build_busy = |mode_busy;
  assign build_leaf_valid = |mode_leaf_valid;
  assign build_leaf = mode_leaf_valid[1] ? mode_leaf[1] : mode_leaf[0];

endmodule
