// Blind-search controller: candidate dispatch, hit records and the summary
//
// The head search of the job queue is taken over when it appears. Its valid
// candidates are eligible, and a two-stage minimum tree over (span end, index)
// picks the next one, which is sent to the core as a job token once its span is
// in the LLR buffer; a candidate with the span of the one before it in the same
// search reuses that job's channel LLRs. After the packet has ended the rest are
// span errors. Core results turn into hit records in dispatch order, each checked
// in one cycle against the search's first eight hits, and the summary closes the
// search once every dispatched candidate has returned.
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
  input logic [LOADED_W-1:0] ing_ctrl_loaded,
  input logic [SEARCH_CYC_W-1:0] ing_ctrl_cycles,
  output logic ctrl_ing_buf_release,

  // job tokens
  output logic fe_core_job_valid,
  input logic core_fe_job_ready,
  output lmt_job_t fe_core_job,

  // LLR span of a job read completely
  input logic core_fe_llr_done,
  input logic [JOB_ID_W-1:0] core_fe_llr_done_id,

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

  localparam int GROUPS = 8;
  localparam int GROUP_SIZE = CAND_MAX / GROUPS;
  localparam int GROUP_LEVELS = $clog2(GROUP_SIZE);
  localparam int ROOT_LEVELS = $clog2(GROUPS);
  localparam int PAYLOAD_WORDS = REC_WORDS - 3;
  localparam int BEAT_W = 2;
  localparam int STALE_W = 2;
  localparam logic [STALE_W-1:0] PICK_LATENCY = 2'd2;
  localparam logic [E_W:0] SPAN_LIMIT = (E_W + 1)'(E_LIMIT);
  localparam int DUP_IDX_W = $clog2(DUP_ENTRIES);

  typedef struct packed {
    logic valid;
    logic [LOADED_W-1:0] span_end;
    logic [CAND_W-1:0] index;
  } lmt_pick_t;

  // head search state
  logic run_q;
  logic released_q;
  logic [CAND_MAX-1:0] elig_q;
  logic [COUNT_W-1:0] invalid_cnt_q;
  logic [COUNT_W-1:0] span_cnt_q;
  logic [COUNT_W-1:0] disp_cnt_q;
  logic [COUNT_W-1:0] llr_cnt_q;
  logic [COUNT_W-1:0] res_cnt_q;
  logic [COUNT_W-1:0] hit_cnt_q;
  logic [COUNT_W-1:0] early_cnt_q;
  logic [COUNT_W-1:0] dup_cnt_q;
  logic done_seen_q;
  logic [SEARCH_CYC_W-1:0] done_cycles_q;

  // previous dispatch of the head search, for LLR reuse
  logic prev_valid_q;
  lmt_cand_t prev_cand_q;

  // pick pipeline
  logic [STALE_W-1:0] stale_q;
  lmt_pick_t [GROUPS-1:0] group_q;
  lmt_pick_t pick_q;

  // job token
  logic job_valid_q;
  lmt_job_t job_q;
  logic [JOB_ID_W-1:0] job_id_q;

  // record assembly
  logic [BEAT_W-1:0] beat_q;
  logic rec_valid_q;
  logic [2:0][31:0] rec_head_q;
  logic [PAYLOAD_WORDS-1:0][31:0] rec_payload_q;
  logic check_q;

  // duplicate table, filled in dispatch order
  logic [DUP_ENTRIES-1:0] dup_used_q;
  logic [DUP_ENTRIES-1:0][A_MAX_DL-1:0] dup_payload_q;
  logic [DUP_ENTRIES-1:0][CAND_W-1:0] dup_cand_q;

  lmt_search_t head;
  logic head_ok;
  logic head_active;
  logic [CAND_MAX-1:0] cand_in_count;
  logic [CAND_MAX-1:0] cand_ok;
  logic [CAND_MAX-1:0][LOADED_W-1:0] span_end;
  logic [CAND_MAX-1:0] span_mask;
  lmt_pick_t [CAND_MAX-1:0] leaf;
  lmt_pick_t [GROUPS-1:0] group_min;
  lmt_pick_t root_min;
  lmt_cand_t pick_cand;
  logic pick_share;
  logic [A_MAX_DL-1:0] hit_payload;
  logic [DUP_ENTRIES-1:0] dup_match;
  logic dup_found;
  logic [DUP_IDX_W-1:0] dup_first;
  logic [DUP_IDX_W-1:0] dup_free;
  logic dup_full;

  logic init_go;
  logic dispatch_go;
  logic span_go;
  logic release_go;
  logic res_fire;
  logic res_end;
  logic res_hit;
  logic sum_ready;
  logic sum_go;
  logic rec_fire;
  logic job_fire;

  // header and candidate rules
  function automatic logic header_ok(input logic [CRC_LEN_W-1:0] crc_len, input logic [K_W-1:0] k,
                                     input logic [COUNT_W-1:0] count);
    return (crc_len == CRC_LEN_W'(CRC_LEN_DL)) && (k >= K_W'(K_MIN_DL)) && (k <= K_W'(K_MAX_DL)) &&
        (count >= COUNT_W'(1)) && (count <= COUNT_W'(CAND_MAX));
  endfunction

  function automatic logic [COUNT_W-1:0] popcount(input logic [CAND_MAX-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < CAND_MAX; i++) begin
      total += COUNT_W'(bits[i]);
    end
    return total;
  endfunction

  // the lower index is passed as low, so it wins a tie on the span end
  function automatic lmt_pick_t pick_min(input lmt_pick_t low, input lmt_pick_t high);
    if (low.valid && (!high.valid || low.span_end <= high.span_end)) begin
      return low;
    end
    return high;
  endfunction

  for (genvar entry = 0; entry < JOBQ_DEPTH; entry++) begin : g_hdr
    assign ctrl_ing_hdr_ok[entry] = header_ok(
        csr_fe_jobq_search[entry].crc_len,
        csr_fe_jobq_search[entry].k,
        csr_fe_jobq_search[entry].count
    );
  end

  assign head = csr_fe_jobq_search[0];
  assign head_ok = ctrl_ing_hdr_ok[0];
  assign head_active = run_q && head_ok && ing_ctrl_bound && !ing_ctrl_missing;

  // candidates of the head search
  for (genvar cand = 0; cand < CAND_MAX; cand++) begin : g_cand
    logic [E_W:0] cand_end;
    assign cand_end = (E_W + 1)'(csr_ctrl_head_cand[cand].offset) +
        (E_W + 1)'(csr_ctrl_head_cand[cand].e);
    assign cand_in_count[cand] = (COUNT_W'(cand) < head.count);
    assign cand_ok[cand] = cand_in_count[cand] &&
        (csr_ctrl_head_cand[cand].e >= E_W'(head.k)) &&
        ((E_W + 1)'(csr_ctrl_head_cand[cand].e) <= SPAN_LIMIT) && (cand_end <= SPAN_LIMIT);
    assign span_end[cand] = cand_end[LOADED_W-1:0];
    assign span_mask[cand] = elig_q[cand] && (span_end[cand] > ing_ctrl_loaded);
    assign leaf[cand] = '{valid: elig_q[cand], span_end: span_end[cand], index: CAND_W'(cand)};
  end

  // minimum tree, stage one: eight groups of eight
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      lmt_pick_t [GROUP_SIZE-1:0] level;
      for (int i = 0; i < GROUP_SIZE; i++) begin
        level[i] = leaf[group*GROUP_SIZE+i];
      end
      for (int step = 0; step < GROUP_LEVELS; step++) begin
        for (int i = 0; i < (GROUP_SIZE >> (step + 1)); i++) begin
          level[i] = pick_min(level[2*i], level[2*i+1]);
        end
      end
      group_min[group] = level[0];
    end
  end

  // minimum tree, stage two: the eight group winners
  always_comb begin
    lmt_pick_t [GROUPS-1:0] level;
    level = group_q;
    for (int step = 0; step < ROOT_LEVELS; step++) begin
      for (int i = 0; i < (GROUPS >> (step + 1)); i++) begin
        level[i] = pick_min(level[2*i], level[2*i+1]);
      end
    end
    root_min = level[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
      pick_q  <= '0;
    end else begin
      group_q <= group_min;
      pick_q  <= root_min;
    end
  end

  // dispatch and span errors
  assign init_go = csr_ctrl_head_valid && !run_q;
  assign dispatch_go = head_active && (stale_q == '0) && pick_q.valid &&
      (pick_q.span_end <= ing_ctrl_loaded) && !job_valid_q;
  assign span_go = head_active && ing_ctrl_ended && (span_mask != '0);
  assign release_go = head_active && ing_ctrl_ended && (elig_q == '0) && !job_valid_q &&
      (llr_cnt_q == disp_cnt_q) && !released_q;
  assign job_fire = job_valid_q && core_fe_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_q <= '0;
      stale_q <= '0;
      invalid_cnt_q <= '0;
      span_cnt_q <= '0;
      released_q <= 1'b0;
    end else if (init_go) begin
      elig_q <= head_ok ? cand_ok : '0;
      stale_q <= PICK_LATENCY;
      invalid_cnt_q <= head_ok ? popcount(cand_in_count & ~cand_ok) : '0;
      span_cnt_q <= '0;
      released_q <= 1'b0;
    end else begin
      logic [CAND_MAX-1:0] taken;
      taken = '0;
      if (dispatch_go) begin
        taken[pick_q.index] = 1'b1;
      end
      if (span_go) begin
        taken |= span_mask;
        span_cnt_q <= span_cnt_q + popcount(span_mask);
      end
      elig_q <= elig_q & ~taken;
      if (taken != '0) begin
        stale_q <= PICK_LATENCY;
      end else if (stale_q != '0) begin
        stale_q <= stale_q - 1'b1;
      end
      if (release_go) begin
        released_q <= 1'b1;
      end
    end
  end

  assign ctrl_ing_buf_release = release_go;

  // job token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_id_q <= '0;
    end else begin
      if (dispatch_go) begin
        job_valid_q <= 1'b1;
        job_id_q <= job_id_q + 1'b1;
      end else if (job_fire) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  // LLR reuse, only behind the previous dispatch of the same search
  assign pick_cand  = csr_ctrl_head_cand[pick_q.index];
  assign pick_share = prev_valid_q && (pick_cand == prev_cand_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else if (init_go) begin
      prev_valid_q <= 1'b0;
    end else if (dispatch_go) begin
      prev_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_go) begin
      prev_cand_q <= pick_cand;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_go) begin
      job_q.id <= job_id_q;
      job_q.tag <= head.tag;
      job_q.cand <= pick_q.index;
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
    end
  end

  assign fe_core_job_valid = job_valid_q;
  assign fe_core_job = job_q;

  // results of the head search
  assign fe_core_res_ready = run_q && !rec_valid_q && !check_q;
  assign res_fire = core_fe_res_valid && fe_core_res_ready;
  assign res_end = res_fire && core_fe_res_last;
  assign res_hit = (core_fe_res_hdr.status == RES_CRC_OK) &&
      (core_fe_res_hdr.pm_gap >= head.pm_gap_min);

  // The search is done before its summary may have to wait behind the last hit
  // record, so the search cycles are taken at the first done cycle.
  assign sum_ready = run_q && !check_q && (beat_q == '0) && !core_fe_res_valid &&
      (ing_ctrl_missing || (ing_ctrl_bound && ing_ctrl_ended &&
      (!head_ok || (released_q && res_cnt_q == disp_cnt_q))));
  assign sum_go = sum_ready && !rec_valid_q;
  assign rec_fire = rec_valid_q && csr_ctrl_rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      disp_cnt_q <= '0;
      llr_cnt_q <= '0;
      res_cnt_q <= '0;
      hit_cnt_q <= '0;
      early_cnt_q <= '0;
      dup_cnt_q <= '0;
      done_seen_q <= 1'b0;
      beat_q <= '0;
      rec_valid_q <= 1'b0;
      check_q <= 1'b0;
      dup_used_q <= '0;
    end else begin
      if (init_go) begin
        run_q <= 1'b1;
        disp_cnt_q <= '0;
        llr_cnt_q <= '0;
        res_cnt_q <= '0;
        hit_cnt_q <= '0;
        early_cnt_q <= '0;
        dup_cnt_q <= '0;
        done_seen_q <= 1'b0;
        dup_used_q <= '0;
      end
      if (job_fire) begin
        disp_cnt_q <= disp_cnt_q + 1'b1;
      end
      if (run_q && core_fe_llr_done) begin
        llr_cnt_q <= llr_cnt_q + 1'b1;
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
        if (!dup_full) begin
          dup_used_q[dup_free] <= 1'b1;
          if (dup_found) begin
            dup_cnt_q <= dup_cnt_q + 1'b1;
          end
        end
      end

      if (sum_ready && !done_seen_q) begin
        done_seen_q <= 1'b1;
      end

      if (sum_go) begin
        rec_valid_q <= 1'b1;
      end else if (rec_fire) begin
        rec_valid_q <= 1'b0;
        if (rec_head_q[0][REC_SUMMARY_BIT]) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // duplicate check, one comparator per table entry
  assign hit_payload = {
    rec_payload_q[4][A_MAX_DL-128-1:0],
    rec_payload_q[3],
    rec_payload_q[2],
    rec_payload_q[1],
    rec_payload_q[0]
  };
  assign dup_full = &dup_used_q;

  always_comb begin
    for (int entry = 0; entry < DUP_ENTRIES; entry++) begin
      dup_match[entry] = dup_used_q[entry] && (dup_payload_q[entry] == hit_payload);
    end
  end

  // The table fills from entry 0, so the lowest matching entry is the earliest hit.
  always_comb begin
    dup_found = 1'b0;
    dup_first = '0;
    dup_free  = '0;
    for (int entry = DUP_ENTRIES - 1; entry >= 0; entry--) begin
      if (dup_match[entry]) begin
        dup_found = 1'b1;
        dup_first = DUP_IDX_W'(entry);
      end
      if (!dup_used_q[entry]) begin
        dup_free = DUP_IDX_W'(entry);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_q && !dup_full) begin
      dup_payload_q[dup_free] <= hit_payload;
      dup_cand_q[dup_free] <= rec_head_q[0][CAND_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (sum_ready && !done_seen_q) begin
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
      rec_head_q[1] <= {6'b0, core_fe_res_hdr.pm_gap, 6'b0, core_fe_res_hdr.k};
      rec_head_q[2] <= {16'b0, core_fe_res_hdr.cycles};
    end
    if (check_q) begin
      rec_head_q[0][REC_DUP_BIT] <= !dup_full && dup_found;
      rec_head_q[0][REC_UNCHECKED_BIT] <= dup_full;
      rec_head_q[0][REC_DUP_CAND_LSB+:CAND_W] <= (!dup_full && dup_found) ?
          dup_cand_q[dup_first] : '0;
    end
    if (sum_go) begin
      rec_head_q[0] <= {
        1'b1, 1'b1, 6'b0, head.tag, 12'b0, ing_ctrl_missing, ing_ctrl_overflow, !head_ok, 1'b0
      };
      rec_head_q[1] <= {1'b0, span_cnt_q, 1'b0, invalid_cnt_q, 1'b0, hit_cnt_q, 1'b0, head.count};
      rec_head_q[2] <= done_seen_q ? done_cycles_q : ing_ctrl_cycles;
      rec_payload_q[0] <= {9'b0, dup_cnt_q, 1'b0, early_cnt_q, 1'b0, res_cnt_q};
      for (int word = 1; word < PAYLOAD_WORDS; word++) begin
        rec_payload_q[word] <= '0;
      end
    end
  end

  assign ctrl_csr_rec_valid = rec_valid_q;
  assign ctrl_csr_rec = {rec_payload_q, rec_head_q};

  logic unused_res;
  assign unused_res = ^{core_fe_llr_done_id, core_fe_res_hdr.id, core_fe_res_hdr.a_len, head.crc_len};

endmodule
