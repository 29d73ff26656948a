// Rate recovery
module lmt_rate_recovery
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024
) (
  input  logic clk,
  input  logic rst_n,

  input  logic ctor_rr_prep_valid,
  output logic rr_ctor_prep_ready,
  input  lmt_prep_t ctor_rr_prep,

  // LLR buffer read, one address per bank, one-cycle latency
  output logic [BUF_BANKS-1:0] rr_buf_rd_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] rr_buf_rd_addr,
  input  logic [BUF_BANKS-1:0][LLR_CH_W-1:0] buf_rr_rd_llr,

  // channel memory write, eight lanes with distinct addresses
  output logic [LANES-1:0] rr_ch_wr_en,
  output logic rr_ch_wr_half,
  output logic rr_ch_wr_acc,
  output logic [LANES-1:0][POS_W-1:0] rr_ch_wr_addr,
  output logic signed [LANES-1:0][LLR_W-1:0] rr_ch_wr_llr,

  // channel LLRs ready for decode
  output logic rr_seq_prep_valid,
  input  logic seq_rr_prep_ready,
  output lmt_prep_t rr_seq_prep,

  // channel half released by the decoder
  input  logic seq_rr_ch_release,
  input  logic seq_rr_ch_release_half,

  // LLR span of a job read completely
  output logic rr_fe_llr_done,
  output logic [JOB_ID_W-1:0] rr_fe_llr_done_id
);

endmodule
