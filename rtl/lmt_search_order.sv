// Dispatch order of the head search
//
// When a search starts, its valid candidates become eligible. A two-stage
// minimum tree over (span end, index) picks the next one, which is dispatched
// once its span is in the LLR buffer and the job token is free. After the
// packet has ended, the candidates whose span was never loaded are span
// errors, and the LLR buffer is released once every dispatched job has read it.
module lmt_search_order
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // candidates of the head search
  input logic head_ok,
  input logic [CAND_MAX-1:0] cand_ord_in_count,
  input logic [CAND_MAX-1:0] cand_ord_ok,
  input logic [CAND_MAX-1:0][LOADED_W-1:0] cand_ord_span_end,
  input logic [CAND_MAX-1:0] cand_ord_span_late,

  // packet state of the head search
  input logic ing_ctrl_bound,
  input logic ing_ctrl_ended,
  input logic ing_ctrl_missing,
  input logic [LOADED_W-1:0] ing_ctrl_loaded,
  output logic ctrl_ing_buf_release,

  // search start and state
  input logic rec_init_go,
  input logic rec_run,

  // dispatch
  input logic iss_job_valid,
  input logic [COUNT_W-1:0] iss_disp_cnt,
  input logic [COUNT_W-1:0] iss_llr_cnt,
  output logic ord_iss_dispatch,
  output logic [CAND_W-1:0] ord_iss_index,

  // summary counts and state
  output logic ord_rec_released,
  output logic ord_rec_drained,
  output logic [COUNT_W-1:0] ord_rec_invalid_cnt,
  output logic [COUNT_W-1:0] ord_rec_span_cnt
);

  localparam int GROUPS = 8;
  localparam int GROUP_SIZE = CAND_MAX / GROUPS;
  localparam int GROUP_LEVELS = $clog2(GROUP_SIZE);
  localparam int ROOT_LEVELS = $clog2(GROUPS);
  localparam int STALE_W = 2;
  localparam logic [STALE_W-1:0] PICK_LATENCY = 2'd2;

  typedef struct packed {
    logic valid;
    logic [LOADED_W-1:0] span_end;
    logic [CAND_W-1:0] index;
  } lmt_pick_t;

  logic released_q;
  logic [CAND_MAX-1:0] elig_q;
  logic [COUNT_W-1:0] invalid_cnt_q;
  logic [COUNT_W-1:0] span_cnt_q;

  // pick pipeline
  logic [STALE_W-1:0] stale_q;
  lmt_pick_t [GROUPS-1:0] group_q;
  lmt_pick_t pick_q;

  logic head_active;
  logic [CAND_MAX-1:0] cand_ok;
  logic [CAND_MAX-1:0] span_mask;
  logic [CAND_MAX-1:0] pending;
  lmt_pick_t [CAND_MAX-1:0] leaf;
  lmt_pick_t [GROUPS-1:0] group_min;
  lmt_pick_t root_min;

  logic dispatch_go;
  logic span_go;
  logic release_go;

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

  assign cand_ok = cand_ord_ok;

  assign head_active = rec_run && head_ok && ing_ctrl_bound && !ing_ctrl_missing;

  // eligible candidates
  for (genvar cand = 0; cand < CAND_MAX; cand++) begin : g_cand
    assign span_mask[cand] = elig_q[cand] && cand_ord_span_late[cand];
    assign leaf[cand] = '{
            valid: elig_q[cand],
            span_end: cand_ord_span_end[cand],
            index: CAND_W'(cand)
        };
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
  assign dispatch_go = head_active && (stale_q == '0) && pick_q.valid &&
      (pick_q.span_end <= ing_ctrl_loaded) && !iss_job_valid;
  assign span_go = head_active && ing_ctrl_ended && (span_mask != '0);
  assign release_go = head_active && ing_ctrl_ended && (elig_q == '0) && !iss_job_valid &&
      (iss_llr_cnt == iss_disp_cnt) && !released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_q <= '0;
      stale_q <= '0;
      invalid_cnt_q <= '0;
      span_cnt_q <= '0;
      released_q <= 1'b0;
    end else if (rec_init_go) begin
      elig_q <= head_ok ? cand_ok : '0;
      stale_q <= PICK_LATENCY;
      invalid_cnt_q <= head_ok ? popcount(cand_ord_in_count & ~cand_ok) : '0;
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

  // Nothing within the loaded LLRs is left to dispatch, which once the packet
  // has ended means that every candidate to be decoded is with a core. At the
  // search start elig_q still holds the search before, so we read the new one.
  assign pending = rec_init_go ? (head_ok ? cand_ok : '0) : elig_q;
  assign ord_rec_drained = !iss_job_valid && ((pending & ~cand_ord_span_late) == '0);

  assign ctrl_ing_buf_release = release_go;
  assign ord_iss_dispatch = dispatch_go;
  assign ord_iss_index = pick_q.index;
  assign ord_rec_released = released_q;
  assign ord_rec_invalid_cnt = invalid_cnt_q;
  assign ord_rec_span_cnt = span_cnt_q;

endmodule
