// Job tokens of the head search
//
// A dispatched candidate becomes a job token, held until the core takes it.
// When the candidate has the span of the previous dispatch of the same search,
// the token reuses that job's channel LLRs. We also count the tokens taken and
// the LLR spans that the cores have read completely, up to one per core in a
// cycle.
module lmt_search_issue
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // head search
  input lmt_search_t head,
  input lmt_cand_t [CAND_MAX-1:0] csr_ctrl_head_cand,

  // search start and state
  input logic rec_init_go,
  input logic rec_run,

  // dispatch
  input logic ord_iss_dispatch,
  input logic [CAND_W-1:0] ord_iss_index,
  output logic iss_job_valid,
  output logic [COUNT_W-1:0] iss_disp_cnt,
  output logic [COUNT_W-1:0] iss_llr_cnt,

  // job tokens
  output logic fe_core_job_valid,
  input logic core_fe_job_ready,
  output lmt_job_t fe_core_job,

  // LLR spans read completely, one pulse per core
  input logic [CORES_MAX-1:0] core_fe_llr_done
);

  logic job_valid_q;
  lmt_job_t job_q;
  logic [JOB_ID_W-1:0] job_id_q;
  logic [COUNT_W-1:0] disp_cnt_q;
  logic [COUNT_W-1:0] llr_cnt_q;

  // previous dispatch of the head search, for LLR reuse
  logic prev_valid_q;
  lmt_cand_t prev_cand_q;

  lmt_cand_t pick_cand;
  logic pick_share;
  logic job_fire;

  assign job_fire = job_valid_q && core_fe_job_ready;

  // job token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_id_q <= '0;
    end else begin
      if (ord_iss_dispatch) begin
        job_valid_q <= 1'b1;
        job_id_q <= job_id_q + 1'b1;
      end else if (job_fire) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  // LLR reuse, only behind the previous dispatch of the same search
  assign pick_cand  = csr_ctrl_head_cand[ord_iss_index];
  assign pick_share = prev_valid_q && (pick_cand == prev_cand_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else if (rec_init_go) begin
      prev_valid_q <= 1'b0;
    end else if (ord_iss_dispatch) begin
      prev_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ord_iss_dispatch) begin
      prev_cand_q <= pick_cand;
    end
  end

  always_ff @(posedge clk) begin
    if (ord_iss_dispatch) begin
      job_q.id <= job_id_q;
      job_q.tag <= head.tag;
      job_q.cand <= ord_iss_index;
      job_q.k <= head.k;
      job_q.e <= pick_cand.e;
      job_q.llr_base <= pick_cand.offset;
      job_q.crc <= CRC_24;
      job_q.crc_ilv <= 1'b1;
      job_q.rnti <= head.rnti;
      job_q.list_log2 <= head.list_log2;
      job_q.early_stop <= head.early_stop;
      job_q.pm_gap_min <= head.pm_gap_min;
      job_q.bit_ilv <= 1'b0;
      job_q.share_llr <= pick_share;
      job_q.flips <= head.flips;
    end
  end

  assign fe_core_job_valid = job_valid_q;
  assign fe_core_job = job_q;

  // dispatched jobs and LLR spans read, cleared at search start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_cnt_q <= '0;
      llr_cnt_q  <= '0;
    end else begin
      if (rec_init_go) begin
        disp_cnt_q <= '0;
        llr_cnt_q  <= '0;
      end
      if (job_fire) begin
        disp_cnt_q <= disp_cnt_q + 1'b1;
      end
      if (rec_run && core_fe_llr_done != '0) begin
        llr_cnt_q <= llr_cnt_q + COUNT_W'($countones(core_fe_llr_done));
      end
    end
  end

  assign iss_job_valid = job_valid_q;
  assign iss_disp_cnt  = disp_cnt_q;
  assign iss_llr_cnt   = llr_cnt_q;

  logic unused_head;
  assign unused_head = ^{head.crc_len, head.count};

endmodule
