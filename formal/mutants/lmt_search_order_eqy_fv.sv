// Dispatch order with its search start from lmt_search_rec, as gold or gate of eqy
//
// eqy compares the RTL build (MUTANT = 0) with the mutant build (MUTANT = 1)
// at these ports only. lmt_search_rec drives the search start and state as it
// does in lmt_search_ctrl, and every other input is free. The index leaves
// only with a dispatch, because lmt_search_issue reads it only then.
//
// The checks that must find a difference use the other parameters. With
// FREE_START the search start and state are free inputs as well, RAW_INDEX
// passes the index in every cycle, and NO_DISPATCH ties the dispatch low.
module lmt_search_order_eqy_fv
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
#(
  parameter bit MUTANT = 1'b0,
  parameter bit FREE_START = 1'b0,
  parameter bit RAW_INDEX = 1'b0,
  parameter bit NO_DISPATCH = 1'b0
) (
  input logic clk,
  input logic rst_n,

  // inputs of the dispatch order
  input logic head_ok,
  input logic [CAND_MAX-1:0] cand_ord_in_count,
  input logic [CAND_MAX-1:0] cand_ord_ok,
  input logic [CAND_MAX-1:0][LOADED_W-1:0] cand_ord_span_end,
  input logic [CAND_MAX-1:0] cand_ord_span_late,
  input logic ing_ctrl_bound,
  input logic ing_ctrl_ended,
  input logic ing_ctrl_missing,
  input logic [LOADED_W-1:0] ing_ctrl_loaded,
  input logic iss_job_valid,
  input logic [COUNT_W-1:0] iss_disp_cnt,
  input logic [COUNT_W-1:0] iss_llr_cnt,

  // other inputs of lmt_search_rec
  input logic csr_ctrl_head_valid,
  input lmt_search_t head,
  input logic ing_ctrl_overflow,
  input logic ing_ctrl_close,
  input logic [SEARCH_CYC_W-1:0] ing_ctrl_cycles,
  input logic any_released,
  input logic any_drained,
  input logic [COUNT_W-1:0] any_invalid_cnt,
  input logic [COUNT_W-1:0] any_span_cnt,
  input logic dup_rec_found,
  input logic dup_rec_full,
  input logic [CAND_W-1:0] dup_rec_cand,
  input logic core_fe_res_valid,
  input lmt_res_hdr_t core_fe_res_hdr,
  input logic [RES_DATA_W-1:0] core_fe_res_data,
  input logic core_fe_res_last,
  input logic csr_ctrl_rec_ready,

  // search start and state with FREE_START
  input logic any_init_go,
  input logic any_run,

  // compared outputs
  output logic ctrl_ing_buf_release,
  output logic ord_iss_dispatch,
  output logic [CAND_W-1:0] ord_iss_index,
  output logic ord_rec_released,
  output logic ord_rec_drained,
  output logic [COUNT_W-1:0] ord_rec_invalid_cnt,
  output logic [COUNT_W-1:0] ord_rec_span_cnt
);

  logic order_rst_n;
  logic rec_init_go;
  logic rec_run;
  logic order_dispatch;
  logic [CAND_W-1:0] order_index;

  // Reset is forced low in the first cycle and follows rst_n afterwards, and
  // every other register starts at any value.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign order_rst_n = rst_n && started;

  // search start and state
  if (FREE_START) begin : g_free
    assign rec_init_go = any_init_go;
    assign rec_run = any_run;
  end else begin : g_rec
    lmt_search_rec u_rec (
      .clk(clk),
      .rst_n(order_rst_n),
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
      .ord_rec_released(any_released),
      .ord_rec_drained(any_drained),
      .ord_rec_invalid_cnt(any_invalid_cnt),
      .ord_rec_span_cnt(any_span_cnt),
      .iss_disp_cnt(iss_disp_cnt),
      .rec_dup_check(),
      .rec_dup_payload(),
      .rec_dup_cand(),
      .dup_rec_found(dup_rec_found),
      .dup_rec_full(dup_rec_full),
      .dup_rec_cand(dup_rec_cand),
      .core_fe_res_valid(core_fe_res_valid),
      .fe_core_res_ready(),
      .core_fe_res_hdr(core_fe_res_hdr),
      .core_fe_res_data(core_fe_res_data),
      .core_fe_res_last(core_fe_res_last),
      .ctrl_csr_rec_valid(),
      .csr_ctrl_rec_ready(csr_ctrl_rec_ready),
      .ctrl_csr_rec()
    );
  end

  // RTL or mutant copy, under one block name so that both builds name their
  // nets alike
  if (MUTANT) begin : g_order
    lmt_search_order_mutant u_order (
      .clk(clk),
      .rst_n(order_rst_n),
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
      .ord_iss_dispatch(order_dispatch),
      .ord_iss_index(order_index),
      .ord_rec_released(ord_rec_released),
      .ord_rec_drained(ord_rec_drained),
      .ord_rec_invalid_cnt(ord_rec_invalid_cnt),
      .ord_rec_span_cnt(ord_rec_span_cnt)
    );
  end else begin : g_order
    lmt_search_order u_order (
      .clk(clk),
      .rst_n(order_rst_n),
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
      .ord_iss_dispatch(order_dispatch),
      .ord_iss_index(order_index),
      .ord_rec_released(ord_rec_released),
      .ord_rec_drained(ord_rec_drained),
      .ord_rec_invalid_cnt(ord_rec_invalid_cnt),
      .ord_rec_span_cnt(ord_rec_span_cnt)
    );
  end

  // compared dispatch and index
  assign ord_iss_dispatch = order_dispatch && !NO_DISPATCH;
  assign ord_iss_index = (order_dispatch || RAW_INDEX) ? order_index : '0;

endmodule
