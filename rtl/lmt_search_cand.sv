// Header and candidate checks of the blind search
//
// Every queued search header is checked against the downlink limits. For each
// candidate of the head search we form its span end and decide whether it is
// within the search's count and valid, and whether its span reaches past the
// LLRs loaded so far. The unit has no state.
module lmt_search_cand
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
(
  // job queue
  input lmt_search_t [JOBQ_DEPTH-1:0] csr_fe_jobq_search,
  input lmt_cand_t [CAND_MAX-1:0] csr_ctrl_head_cand,
  output logic [JOBQ_DEPTH-1:0] ctrl_ing_hdr_ok,

  // LLRs of the head search in the buffer
  input logic [LOADED_W-1:0] ing_ctrl_loaded,

  // candidates of the head search
  output logic [CAND_MAX-1:0] cand_ord_in_count,
  output logic [CAND_MAX-1:0] cand_ord_ok,
  output logic [CAND_MAX-1:0][LOADED_W-1:0] cand_ord_span_end,
  output logic [CAND_MAX-1:0] cand_ord_span_late
);

  localparam logic [E_W:0] SPAN_LIMIT = (E_W + 1)'(E_LIMIT);

  lmt_search_t head;
  logic [CAND_MAX-1:0] cand_in_count;
  logic [CAND_MAX-1:0][LOADED_W-1:0] span_end;

  // header and candidate rules
  function automatic logic header_ok(input logic [CRC_LEN_W-1:0] crc_len, input logic [K_W-1:0] k,
                                     input logic [COUNT_W-1:0] count,
                                     input logic [FLIPS_W-1:0] flips);
    return (crc_len == CRC_LEN_W'(CRC_LEN_DL)) && (k >= K_W'(K_MIN_DL)) && (k <= K_W'(K_MAX_DL)) &&
        (count >= COUNT_W'(1)) && (count <= COUNT_W'(CAND_MAX)) && (flips <= FLIPS_W'(FLIPS_MAX));
  endfunction

  for (genvar entry = 0; entry < JOBQ_DEPTH; entry++) begin : g_hdr
    assign ctrl_ing_hdr_ok[entry] = header_ok(
        csr_fe_jobq_search[entry].crc_len,
        csr_fe_jobq_search[entry].k,
        csr_fe_jobq_search[entry].count,
        csr_fe_jobq_search[entry].flips
    );
  end

  assign head = csr_fe_jobq_search[0];

  // candidates of the head search
  for (genvar cand = 0; cand < CAND_MAX; cand++) begin : g_cand
    logic [E_W:0] cand_end;
    assign cand_end = (E_W + 1)'(csr_ctrl_head_cand[cand].offset) +
        (E_W + 1)'(csr_ctrl_head_cand[cand].e);
    assign cand_in_count[cand] = (COUNT_W'(cand) < head.count);
    assign cand_ord_ok[cand] = cand_in_count[cand] &&
        (csr_ctrl_head_cand[cand].e >= E_W'(head.k)) &&
        ((E_W + 1)'(csr_ctrl_head_cand[cand].e) <= SPAN_LIMIT) && (cand_end <= SPAN_LIMIT);
    assign span_end[cand] = cand_end[LOADED_W-1:0];
    assign cand_ord_span_late[cand] = (span_end[cand] > ing_ctrl_loaded);
  end

  assign cand_ord_in_count = cand_in_count;
  assign cand_ord_span_end = span_end;

  logic unused_head;
  assign unused_head = ^{head.tag, head.rnti, head.crc_len, head.list_log2, head.early_stop,
                         head.pm_gap_min, head.flips};

endmodule
