// Checker for lmt_search_ctrl: handshakes, result order, counts, reuse and duplicates
module lmt_search_ctrl_chk
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic fe_core_job_valid,
  input logic core_fe_job_ready,
  input lmt_job_t fe_core_job,
  input logic [FLIPS_W-1:0] head_flips,
  input logic [CORES_MAX-1:0] core_fe_llr_done,
  input logic core_fe_res_valid,
  input logic fe_core_res_ready,
  input logic [JOB_ID_W-1:0] core_fe_res_id,
  input logic [FLIPS_W-1:0] core_fe_res_attempt,
  input logic core_fe_res_last,
  input logic ctrl_csr_rec_valid,
  input logic csr_ctrl_rec_ready,
  input lmt_record_t ctrl_csr_rec,
  input logic run_q,
  input logic [1:0] beat_q,
  input logic [COUNT_W-1:0] disp_cnt_q,
  input logic [COUNT_W-1:0] llr_cnt_q,
  input logic [COUNT_W-1:0] res_cnt_q,
  input logic [COUNT_W-1:0] hit_cnt_q,
  input logic [COUNT_W-1:0] dup_cnt_q,
  input logic [DUP_ENTRIES-1:0] dup_used_q,
  input logic sum_ready,
  input logic search_done,
  input logic done_seen_q,
  input logic [SEARCH_CYC_W-1:0] done_cycles_q
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic [JOB_ID_W-1:0] res_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_id_q <= '0;
    end else begin
      if (core_fe_res_valid && fe_core_res_ready && core_fe_res_last) begin
        res_id_q <= res_id_q + 1'b1;
      end
    end
  end

  // previous token of the running search
  logic last_valid_q;
  logic [TAG_W-1:0] last_tag_q;
  logic [BUF_ADDR_W-1:0] last_base_q;
  logic [E_W-1:0] last_e_q;
  logic job_fire;
  logic rec_fire;

  assign job_fire = fe_core_job_valid && core_fe_job_ready;
  assign rec_fire = ctrl_csr_rec_valid && csr_ctrl_rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else if (rec_fire && ctrl_csr_rec[0][REC_SUMMARY_BIT]) begin
      last_valid_q <= 1'b0;
    end else if (job_fire) begin
      last_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_fire) begin
      last_tag_q  <= fe_core_job.tag;
      last_base_q <= fe_core_job.llr_base;
      last_e_q    <= fe_core_job.e;
    end
  end

  // handshakes held until taken
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fe_core_job_valid && !core_fe_job_ready |=> fe_core_job_valid && $stable(
      fe_core_job
  ));
  a_rec_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctrl_csr_rec_valid && !csr_ctrl_rec_ready |=> ctrl_csr_rec_valid && $stable(
      ctrl_csr_rec
  ));

  // Results come in dispatch order and only for the running search. Spans
  // are read in dispatch order by one core, but not across two.
  a_llr_done_run :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    core_fe_llr_done != '0 |-> run_q);
  a_res_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    core_fe_res_valid |-> core_fe_res_id == res_id_q && run_q);
  a_res_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    core_fe_res_valid && beat_q == 2'd2 |-> core_fe_res_last);

  // counts of the running search
  a_llr_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) llr_cnt_q <= disp_cnt_q);
  a_res_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) res_cnt_q <= disp_cnt_q);
  a_dup_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dup_cnt_q < hit_cnt_q ||
    dup_cnt_q == '0);

  // a token reuses LLRs only behind the same span of the same search
  a_share_same_span :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_fire && fe_core_job.share_llr |-> last_valid_q && fe_core_job.tag == last_tag_q &&
      fe_core_job.llr_base == last_base_q && fe_core_job.e == last_e_q);
  a_share_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_fire && last_valid_q && fe_core_job.llr_base == last_base_q &&
      fe_core_job.e == last_e_q |-> fe_core_job.share_llr);

  // duplicate flags of hit records
  a_dup_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctrl_csr_rec_valid && !ctrl_csr_rec[0][REC_SUMMARY_BIT] |->
      !(ctrl_csr_rec[0][REC_DUP_BIT] && ctrl_csr_rec[0][REC_UNCHECKED_BIT]) &&
      (ctrl_csr_rec[0][REC_UNCHECKED_BIT] == (hit_cnt_q > COUNT_W'(DUP_ENTRIES))) &&
      (ctrl_csr_rec[0][REC_DUP_BIT] || ctrl_csr_rec[0][REC_DUP_CAND_LSB+:CAND_W] == '0));
  a_dup_table_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (dup_used_q & (dup_used_q + 1'b1)) == '0);

  // A token carries the retry limit stored with its search, which the header
  // check keeps within range. The head cannot change under a waiting token.
  a_job_flips :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fe_core_job_valid |-> fe_core_job.flips == head_flips &&
      fe_core_job.flips <= FLIPS_W'(FLIPS_MAX));

  // a hit record reports the attempt of its result
  logic [FLIPS_W-1:0] res_attempt_q;

  always_ff @(posedge clk) begin
    if (core_fe_res_valid && fe_core_res_ready && core_fe_res_last) begin
      res_attempt_q <= core_fe_res_attempt;
    end
  end

  a_hit_attempt :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctrl_csr_rec_valid && !ctrl_csr_rec[0][REC_SUMMARY_BIT] |->
      ctrl_csr_rec[1][31:28] == res_attempt_q && ctrl_csr_rec[1][27:26] == '0);

  // A summary goes out only once its search is done, and it carries the search
  // cycles taken in the first done cycle.
  a_summary_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sum_ready |-> search_done);
  a_summary_cycles :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctrl_csr_rec_valid && ctrl_csr_rec[0][REC_SUMMARY_BIT] |->
      done_seen_q && ctrl_csr_rec[2] == done_cycles_q);

  a_disp_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) disp_cnt_q <= COUNT_W'(CAND_MAX));

endmodule

bind lmt_search_ctrl lmt_search_ctrl_chk u_chk (
  .core_fe_res_id(core_fe_res_hdr.id),
  .core_fe_res_attempt(core_fe_res_hdr.attempt),
  .head_flips(csr_fe_jobq_search[0].flips),
  .run_q(u_rec.run_q),
  .beat_q(u_rec.beat_q),
  .disp_cnt_q(u_issue.disp_cnt_q),
  .llr_cnt_q(u_issue.llr_cnt_q),
  .res_cnt_q(u_rec.res_cnt_q),
  .hit_cnt_q(u_rec.hit_cnt_q),
  .dup_cnt_q(u_rec.dup_cnt_q),
  .dup_used_q(u_dup.dup_used_q),
  .sum_ready(u_rec.sum_ready),
  .search_done(u_rec.search_done),
  .done_seen_q(u_rec.done_seen_q),
  .done_cycles_q(u_rec.done_cycles_q),
  .*
);
