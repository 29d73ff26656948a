// Hit records and the summary of the head search
//
// A search runs from the cycle its header reaches the head of the job queue
// until its summary record is taken. Core results arrive in dispatch order,
// and a result that passes its CRC with enough PM gap turns into a hit record,
// which waits one cycle for the duplicate check. The summary closes the search
// once every dispatched candidate has returned.
module lmt_search_rec
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // head search
  input logic csr_ctrl_head_valid,
  input lmt_search_t head,
  input logic head_ok,

  // packet state of the head search
  input logic ing_ctrl_bound,
  input logic ing_ctrl_ended,
  input logic ing_ctrl_overflow,
  input logic ing_ctrl_missing,
  input logic ing_ctrl_close,
  input logic [SEARCH_CYC_W-1:0] ing_ctrl_cycles,

  // search start and state
  output logic rec_init_go,
  output logic rec_run,

  // dispatch state and counts
  input logic ord_rec_released,
  input logic ord_rec_drained,
  input logic [COUNT_W-1:0] ord_rec_invalid_cnt,
  input logic [COUNT_W-1:0] ord_rec_span_cnt,
  input logic [COUNT_W-1:0] iss_disp_cnt,

  // duplicate check
  output logic rec_dup_check,
  output logic [A_MAX_DL-1:0] rec_dup_payload,
  output logic [CAND_W-1:0] rec_dup_cand,
  input logic dup_rec_found,
  input logic dup_rec_full,
  input logic [CAND_W-1:0] dup_rec_cand,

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

  localparam int PAYLOAD_WORDS = REC_WORDS - 3;
  localparam int BEAT_W = 2;

  logic run_q;
  logic [COUNT_W-1:0] res_cnt_q;
  logic [COUNT_W-1:0] hit_cnt_q;
  logic [COUNT_W-1:0] early_cnt_q;
  logic [COUNT_W-1:0] dup_cnt_q;
  logic done_seen_q;
  logic [SEARCH_CYC_W-1:0] done_cycles_q;

  // record assembly
  logic [BEAT_W-1:0] beat_q;
  logic rec_valid_q;
  logic [2:0][31:0] rec_head_q;
  logic [PAYLOAD_WORDS-1:0][31:0] rec_payload_q;
  logic check_q;

  logic init_go;
  logic res_fire;
  logic res_end;
  logic res_hit;
  logic [COUNT_W-1:0] res_returned;
  logic search_done;
  logic sum_ready;
  logic sum_go;
  logic rec_fire;

  assign init_go = csr_ctrl_head_valid && !run_q;

  // results of the head search
  assign fe_core_res_ready = run_q && !rec_valid_q && !check_q;
  assign res_fire = core_fe_res_valid && fe_core_res_ready;
  assign res_end = res_fire && core_fe_res_last;
  assign res_hit = (core_fe_res_hdr.status == RES_CRC_OK) &&
      (core_fe_res_hdr.pm_gap >= head.pm_gap_min);

  // The search cycles are taken in the first cycle in which the head search is
  // done. That cycle can come before the summary is ready, and it is the search
  // start for a search that was done before it reached the head. A hit counts as
  // returned from its duplicate check, a result without one from its last beat.
  assign res_returned = res_cnt_q + COUNT_W'(res_end && !res_hit);
  assign search_done = csr_ctrl_head_valid && (ing_ctrl_missing || ing_ctrl_close ||
      (ing_ctrl_ended && (!head_ok ||
      (ord_rec_drained && (!run_q || res_returned == iss_disp_cnt)))));

  assign sum_ready = run_q && !check_q && (beat_q == '0) && !core_fe_res_valid &&
      (ing_ctrl_missing || (ing_ctrl_bound && ing_ctrl_ended &&
      (!head_ok || (ord_rec_released && res_cnt_q == iss_disp_cnt))));
  assign sum_go = sum_ready && !rec_valid_q;
  assign rec_fire = rec_valid_q && csr_ctrl_rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      res_cnt_q <= '0;
      hit_cnt_q <= '0;
      early_cnt_q <= '0;
      dup_cnt_q <= '0;
      done_seen_q <= 1'b0;
      beat_q <= '0;
      rec_valid_q <= 1'b0;
      check_q <= 1'b0;
    end else begin
      if (init_go) begin
        run_q <= 1'b1;
        res_cnt_q <= '0;
        hit_cnt_q <= '0;
        early_cnt_q <= '0;
        dup_cnt_q <= '0;
      end

      if (res_fire) begin
        beat_q <= core_fe_res_last ? '0 : beat_q + 1'b1;
      end
      if (res_end) begin
        res_cnt_q <= res_cnt_q + 1'b1;
        if (core_fe_res_hdr.status == RES_EARLY_TERM) begin
          early_cnt_q <= early_cnt_q + 1'b1;
        end
        if (res_hit) begin
          hit_cnt_q <= hit_cnt_q + 1'b1;
          check_q   <= 1'b1;
        end
      end

      if (check_q) begin
        check_q <= 1'b0;
        rec_valid_q <= 1'b1;
        if (!dup_rec_full && dup_rec_found) begin
          dup_cnt_q <= dup_cnt_q + 1'b1;
        end
      end

      if (search_done && !done_seen_q) begin
        done_seen_q <= 1'b1;
      end

      if (sum_go) begin
        rec_valid_q <= 1'b1;
      end else if (rec_fire) begin
        rec_valid_q <= 1'b0;
        if (rec_head_q[0][REC_SUMMARY_BIT]) begin
          run_q <= 1'b0;
          done_seen_q <= 1'b0;
        end
      end
    end
  end

  // hit payload and candidate for the duplicate check
  assign rec_dup_check = check_q;
  assign rec_dup_payload = {
    rec_payload_q[4][A_MAX_DL-128-1:0],
    rec_payload_q[3],
    rec_payload_q[2],
    rec_payload_q[1],
    rec_payload_q[0]
  };
  assign rec_dup_cand = rec_head_q[0][CAND_W-1:0];

  always_ff @(posedge clk) begin
    if (search_done && !done_seen_q) begin
      done_cycles_q <= ing_ctrl_cycles;
    end
  end

  // record words
  always_ff @(posedge clk) begin
    if (res_fire) begin
      case (beat_q)
        2'd0: begin
          rec_payload_q[0] <= core_fe_res_data[31:0];
          rec_payload_q[1] <= core_fe_res_data[63:32];
          rec_payload_q[2] <= '0;
          rec_payload_q[3] <= '0;
          rec_payload_q[4] <= '0;
        end
        2'd1: begin
          rec_payload_q[2] <= core_fe_res_data[31:0];
          rec_payload_q[3] <= core_fe_res_data[63:32];
        end
        default: begin
          rec_payload_q[4] <= core_fe_res_data[31:0];
        end
      endcase
    end
    if (res_end) begin
      rec_head_q[0] <= {
        1'b1, 1'b0, 1'b0, 1'b0, 4'b0, core_fe_res_hdr.tag, 2'b0, 6'b0, 2'b0, core_fe_res_hdr.cand
      };
      rec_head_q[1] <= {
        core_fe_res_hdr.attempt, 2'b0, core_fe_res_hdr.pm_gap, 6'b0, core_fe_res_hdr.k
      };
      rec_head_q[2] <= {16'b0, core_fe_res_hdr.cycles};
    end
    if (check_q) begin
      rec_head_q[0][REC_DUP_BIT] <= !dup_rec_full && dup_rec_found;
      rec_head_q[0][REC_UNCHECKED_BIT] <= dup_rec_full;
      rec_head_q[0][REC_DUP_CAND_LSB+:CAND_W] <= (!dup_rec_full && dup_rec_found) ?
          dup_rec_cand : '0;
    end
    if (sum_go) begin
      rec_head_q[0] <= {
        1'b1, 1'b1, 6'b0, head.tag, 12'b0, ing_ctrl_missing, ing_ctrl_overflow, !head_ok, 1'b0
      };
      rec_head_q[1] <= {
        1'b0, ord_rec_span_cnt, 1'b0, ord_rec_invalid_cnt, 1'b0, hit_cnt_q, 1'b0, head.count
      };
      rec_head_q[2] <= done_seen_q ? done_cycles_q : ing_ctrl_cycles;
      rec_payload_q[0] <= {9'b0, dup_cnt_q, 1'b0, early_cnt_q, 1'b0, res_cnt_q};
      for (int word = 1; word < PAYLOAD_WORDS; word++) begin
        rec_payload_q[word] <= '0;
      end
    end
  end

  assign rec_init_go = init_go;
  assign rec_run = run_q;
  assign ctrl_csr_rec_valid = rec_valid_q;
  assign ctrl_csr_rec = {rec_payload_q, rec_head_q};

  logic unused_inputs;
  assign unused_inputs = ^{core_fe_res_hdr.id, core_fe_res_hdr.a_len, head.rnti, head.k,
                           head.crc_len, head.list_log2, head.early_stop, head.flips};

endmodule
