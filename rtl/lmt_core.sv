// Decoder core shared by both variants
module lmt_core
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit IHP_MACRO = 1'b0
) (
  input  logic clk,
  input  logic rst_n,

  // job tokens
  input  logic fe_core_job_valid,
  output logic core_fe_job_ready,
  input  lmt_job_t fe_core_job,

  // LLR buffer read, one address per bank
  output logic [BUF_BANKS-1:0] core_buf_rd_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] core_buf_rd_addr,
  input  logic [BUF_BANKS-1:0][LLR_CH_W-1:0] buf_core_rd_llr,

  // LLR span of a job read completely
  output logic core_fe_llr_done,
  output logic [JOB_ID_W-1:0] core_fe_llr_done_id,

  // result records
  output logic core_fe_res_valid,
  input  logic fe_core_res_ready,
  output lmt_res_hdr_t core_fe_res_hdr,
  output logic [RES_DATA_W-1:0] core_fe_res_data,
  output logic core_fe_res_last,

  output logic core_fe_idle
);

endmodule
