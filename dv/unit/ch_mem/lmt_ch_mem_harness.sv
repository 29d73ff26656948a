// Rate recovery writing the channel memory, as in lmt_llr_mem, for the unit testbench
module lmt_ch_mem_harness
  import lmt_pkg::*;
#(
  parameter  int N_MAX = 1024,
  localparam int ROWS  = (N_MAX / CH_ROW_LLRS < 1) ? 1 : N_MAX / CH_ROW_LLRS,
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
  input logic clk,
  input logic rst_n,

  // rate recovery side, as in lmt_core
  input  logic      ctor_rr_prep_valid,
  output logic      rr_ctor_prep_ready,
  input  lmt_prep_t ctor_rr_prep,

  input logic [E_W-1:0] fe_rr_llr_loaded,

  output logic [BUF_BANKS-1:0]                      rr_buf_rd_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] rr_buf_rd_addr,
  input  logic [BUF_BANKS-1:0][       LLR_CH_W-1:0] buf_rr_rd_llr,
  output logic [BUF_BANKS-1:0]                      rr_buf_rd_a_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] rr_buf_rd_a_addr,
  input  logic [BUF_BANKS-1:0][       LLR_CH_W-1:0] buf_rr_rd_a_llr,

  output logic      rr_seq_prep_valid,
  input  logic      seq_rr_prep_ready,
  output lmt_prep_t rr_seq_prep,

  input logic seq_rr_ch_release,
  input logic seq_rr_ch_release_half,

  output logic                rr_fe_llr_done,
  output logic [JOB_ID_W-1:0] rr_fe_llr_done_id,

  // memory write port, brought out for the testbench
  output logic        [LANES-1:0]            rr_ch_wr_en,
  output logic                               rr_ch_wr_half,
  output logic                               rr_ch_wr_acc,
  output logic        [LANES-1:0][POS_W-1:0] rr_ch_wr_addr,
  output logic signed [LANES-1:0][LLR_W-1:0] rr_ch_wr_llr,
  output logic                               ch_rr_wr_busy,

  // decoder read port
  input  logic                                     dp_ch_rd_valid,
  input  logic                                     dp_ch_rd_half,
  input  logic        [      ROW_W-1:0]            dp_ch_rd_row_a,
  input  logic        [      ROW_W-1:0]            dp_ch_rd_row_b,
  output logic signed [CH_ROW_LLRS-1:0][LLR_W-1:0] ch_dp_row_a,
  output logic signed [CH_ROW_LLRS-1:0][LLR_W-1:0] ch_dp_row_b
);

  // LMT_RR_WR_BUSY is defined when rate recovery has the busy input
  lmt_rate_recovery #(
    .N_MAX(N_MAX)
  ) u_rate_recovery (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctor_rr_prep_valid    (ctor_rr_prep_valid),
    .rr_ctor_prep_ready    (rr_ctor_prep_ready),
    .ctor_rr_prep          (ctor_rr_prep),
    .fe_rr_llr_loaded      (fe_rr_llr_loaded),
    .rr_buf_rd_en          (rr_buf_rd_en),
    .rr_buf_rd_addr        (rr_buf_rd_addr),
    .buf_rr_rd_llr         (buf_rr_rd_llr),
    .rr_buf_rd_a_en        (rr_buf_rd_a_en),
    .rr_buf_rd_a_addr      (rr_buf_rd_a_addr),
    .buf_rr_rd_a_llr       (buf_rr_rd_a_llr),
    .rr_ch_wr_en           (rr_ch_wr_en),
    .rr_ch_wr_half         (rr_ch_wr_half),
    .rr_ch_wr_acc          (rr_ch_wr_acc),
    .rr_ch_wr_addr         (rr_ch_wr_addr),
    .rr_ch_wr_llr          (rr_ch_wr_llr),
`ifdef LMT_RR_WR_BUSY
    .ch_rr_wr_busy         (ch_rr_wr_busy),
`endif
    .rr_seq_prep_valid     (rr_seq_prep_valid),
    .seq_rr_prep_ready     (seq_rr_prep_ready),
    .rr_seq_prep           (rr_seq_prep),
    .seq_rr_ch_release     (seq_rr_ch_release),
    .seq_rr_ch_release_half(seq_rr_ch_release_half),
    .rr_fe_llr_done        (rr_fe_llr_done),
    .rr_fe_llr_done_id     (rr_fe_llr_done_id)
  );

  lmt_ch_mem #(
    .N_MAX(N_MAX)
  ) u_ch_mem (
    .clk           (clk),
    .rst_n         (rst_n),
    .rr_ch_wr_en   (rr_ch_wr_en),
    .rr_ch_wr_half (rr_ch_wr_half),
    .rr_ch_wr_acc  (rr_ch_wr_acc),
    .rr_ch_wr_addr (rr_ch_wr_addr),
    .rr_ch_wr_llr  (rr_ch_wr_llr),
    .ch_rr_wr_busy (ch_rr_wr_busy),
    .dp_ch_rd_valid(dp_ch_rd_valid),
    .dp_ch_rd_half (dp_ch_rd_half),
    .dp_ch_rd_row_a(dp_ch_rd_row_a),
    .dp_ch_rd_row_b(dp_ch_rd_row_b),
    .ch_dp_row_a   (ch_dp_row_a),
    .ch_dp_row_b   (ch_dp_row_b)
  );

endmodule
