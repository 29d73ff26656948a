// Blind-search controller: candidate dispatch, hit records and the summary
//
// The head search of the job queue is taken over when it appears. Its
// candidates are checked in lmt_search_cand and ordered by span end in
// lmt_search_order, which dispatches them to lmt_search_issue as job tokens.
// Core results turn into hit records in dispatch order in lmt_search_rec, each
// checked against the search's first eight hits in lmt_search_dup, and the
// summary closes the search once every dispatched candidate has returned.
module lmt_search_ctrl
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // job queue
  input logic csr_ctrl_head_valid,
  input lmt_search_t [JOBQ_DEPTH-1:0] csr_fe_jobq_search,
  input lmt_cand_t [CAND_MAX-1:0] csr_ctrl_head_cand,
  output logic [JOBQ_DEPTH-1:0] ctrl_ing_hdr_ok,

  // packet state of the head search
  input logic ing_ctrl_bound,
  input logic ing_ctrl_ended,
  input logic ing_ctrl_overflow,
  input logic ing_ctrl_missing,
  input logic ing_ctrl_close,
  input logic [LOADED_W-1:0] ing_ctrl_loaded,
  input logic [SEARCH_CYC_W-1:0] ing_ctrl_cycles,
  output logic ctrl_ing_buf_release,

  // job tokens
  output logic fe_core_job_valid,
  input logic core_fe_job_ready,
  output lmt_job_t fe_core_job,

  // search start, for the core router
  output logic ctrl_disp_search_start,

  // LLR spans read completely, one pulse per core
  input logic [CORES_MAX-1:0] core_fe_llr_done,

  // core results
  input logic core_fe_res_valid,
  output logic fe_core_res_ready,
  input lmt_res_hdr_t core_fe_res_hdr,
  input logic [RES_DATA_W-1:0] core_fe_res_data,
  input logic core_fe_res_last,

  // records
  output logic ctrl_csr_rec_valid,
  input logic csr_ctrl_rec_ready,
  output lmt_record_t ctrl_csr_rec
);

  lmt_search_t head;
  logic head_ok;
  logic [CAND_MAX-1:0] cand_ord_in_count;
  logic [CAND_MAX-1:0] cand_ord_ok;
  logic [CAND_MAX-1:0][LOADED_W-1:0] cand_ord_span_end;
  logic [CAND_MAX-1:0] cand_ord_span_late;
  logic rec_init_go;
  logic rec_run;
  logic ord_iss_dispatch;
  logic [CAND_W-1:0] ord_iss_index;
  logic ord_rec_released;
  logic ord_rec_drained;
  logic [COUNT_W-1:0] ord_rec_invalid_cnt;
  logic [COUNT_W-1:0] ord_rec_span_cnt;
  logic iss_job_valid;
  logic [COUNT_W-1:0] iss_disp_cnt;
  logic [COUNT_W-1:0] iss_llr_cnt;
  logic rec_dup_check;
  logic [A_MAX_DL-1:0] rec_dup_payload;
  logic [CAND_W-1:0] rec_dup_cand;
  logic dup_rec_found;
  logic dup_rec_full;
  logic [CAND_W-1:0] dup_rec_cand;

  assign head = csr_fe_jobq_search[0];
  assign head_ok = ctrl_ing_hdr_ok[0];

  // header and candidate checks
  lmt_search_cand u_cand (
    .csr_fe_jobq_search(csr_fe_jobq_search),
    .csr_ctrl_head_cand(csr_ctrl_head_cand),
    .ctrl_ing_hdr_ok(ctrl_ing_hdr_ok),
    .ing_ctrl_loaded(ing_ctrl_loaded),
    .cand_ord_in_count(cand_ord_in_count),
    .cand_ord_ok(cand_ord_ok),
    .cand_ord_span_end(cand_ord_span_end),
    .cand_ord_span_late(cand_ord_span_late)
  );

  // dispatch order
  lmt_search_order u_order (
    .clk(clk),
    .rst_n(rst_n),
    .head_ok(head_ok),
    .cand_ord_in_count(cand_ord_in_count),
    .cand_ord_ok(cand_ord_ok),
    .cand_ord_span_end(cand_ord_span_end),
    .cand_ord_span_late(cand_ord_span_late),
    .ing_ctrl_bound(ing_ctrl_bound),
    .ing_ctrl_ended(ing_ctrl_ended),
    .ing_ctrl_missing(ing_ctrl_missing),
    .ing_ctrl_loaded(ing_ctrl_loaded),
    .ctrl_ing_buf_release(ctrl_ing_buf_release),
    .rec_init_go(rec_init_go),
    .rec_run(rec_run),
    .iss_job_valid(iss_job_valid),
    .iss_disp_cnt(iss_disp_cnt),
    .iss_llr_cnt(iss_llr_cnt),
    .ord_iss_dispatch(ord_iss_dispatch),
    .ord_iss_index(ord_iss_index),
    .ord_rec_released(ord_rec_released),
    .ord_rec_drained(ord_rec_drained),
    .ord_rec_invalid_cnt(ord_rec_invalid_cnt),
    .ord_rec_span_cnt(ord_rec_span_cnt)
  );

  // job tokens
  lmt_search_issue u_issue (
    .clk(clk),
    .rst_n(rst_n),
    .head(head),
    .csr_ctrl_head_cand(csr_ctrl_head_cand),
    .rec_init_go(rec_init_go),
    .rec_run(rec_run),
    .ord_iss_dispatch(ord_iss_dispatch),
    .ord_iss_index(ord_iss_index),
    .iss_job_valid(iss_job_valid),
    .iss_disp_cnt(iss_disp_cnt),
    .iss_llr_cnt(iss_llr_cnt),
    .fe_core_job_valid(fe_core_job_valid),
    .core_fe_job_ready(core_fe_job_ready),
    .fe_core_job(fe_core_job),
    .core_fe_llr_done(core_fe_llr_done)
  );

  // hit records and summary
  lmt_search_rec u_rec (
    .clk(clk),
    .rst_n(rst_n),
    .csr_ctrl_head_valid(csr_ctrl_head_valid),
    .head(head),
    .head_ok(head_ok),
    .ing_ctrl_bound(ing_ctrl_bound),
    .ing_ctrl_ended(ing_ctrl_ended),
    .ing_ctrl_overflow(ing_ctrl_overflow),
    .ing_ctrl_missing(ing_ctrl_missing),
    .ing_ctrl_close(ing_ctrl_close),
    .ing_ctrl_cycles(ing_ctrl_cycles),
    .rec_init_go(rec_init_go),
    .rec_run(rec_run),
    .ord_rec_released(ord_rec_released),
    .ord_rec_drained(ord_rec_drained),
    .ord_rec_invalid_cnt(ord_rec_invalid_cnt),
    .ord_rec_span_cnt(ord_rec_span_cnt),
    .iss_disp_cnt(iss_disp_cnt),
    .rec_dup_check(rec_dup_check),
    .rec_dup_payload(rec_dup_payload),
    .rec_dup_cand(rec_dup_cand),
    .dup_rec_found(dup_rec_found),
    .dup_rec_full(dup_rec_full),
    .dup_rec_cand(dup_rec_cand),
    .core_fe_res_valid(core_fe_res_valid),
    .fe_core_res_ready(fe_core_res_ready),
    .core_fe_res_hdr(core_fe_res_hdr),
    .core_fe_res_data(core_fe_res_data),
    .core_fe_res_last(core_fe_res_last),
    .ctrl_csr_rec_valid(ctrl_csr_rec_valid),
    .csr_ctrl_rec_ready(csr_ctrl_rec_ready),
    .ctrl_csr_rec(ctrl_csr_rec)
  );

  // duplicate check
  lmt_search_dup u_dup (
    .clk(clk),
    .rst_n(rst_n),
    .rec_init_go(rec_init_go),
    .rec_dup_check(rec_dup_check),
    .rec_dup_payload(rec_dup_payload),
    .rec_dup_cand(rec_dup_cand),
    .dup_rec_found(dup_rec_found),
    .dup_rec_full(dup_rec_full),
    .dup_rec_cand(dup_rec_cand)
  );

  assign ctrl_disp_search_start = rec_init_go;

endmodule
