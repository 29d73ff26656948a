// CRC unit
//
// Every slot keeps the syndrome of the path it holds. A decision first copies each slot's
// syndrome from the slot its path came from, then XORs the syndrome columns of the decided
// information bits, eight columns a cycle. With CRC_ILV the columns are read from the column
// table while the decision is held at our input. Without it we make them from a running column,
// x^-j mod g for information bit rank j, so a syndrome is x^-(K-1) times the CRC register and is
// zero exactly when the register is. A path has failed once a finished syndrome bit disagrees
// with the mask. It stays in the list, and on the downlink with early_stop we abort the job when
// every valid path has failed. At the end of a job we pick the CRC-aided winner and the PM gap in
// two cycles and queue them, with the job's prep token, for the result writer. Each attempt ends
// with a verdict to the sequencer, and a failed attempt of a job with retries left sends no final:
// the job decodes again and only its last attempt is reported.
module lmt_crc_unit
  import lmt_pkg::*;
  import lmt_tables_pkg::*;
#(
  parameter bit CRC_ILV = 1'b0
) (
  input logic clk,
  input logic rst_n,

  // job start and end from the sequencer
  input logic                    seq_crc_start,
  input lmt_prep_t               seq_crc_prep,
  input logic                    seq_crc_end,
  input logic      [  CYC_W-1:0] seq_crc_cycles,
  input logic      [FLIPS_W-1:0] seq_dp_attempt,

  // retry candidates recorded by the PM unit
  input logic [FLIPS_W-1:0] pm_crc_flip_count,

  // decisions of each forking leaf, and of a last rate-0 leaf
  input  logic     pm_crc_dec_valid,
  output logic     crc_pm_dec_ready,
  input  lmt_dec_t pm_crc_dec,

  // syndrome columns by rank (CRC_ILV)
  output logic                     crc_cols_rd_en,
  output logic         [  K_W-1:0] crc_cols_rd_addr,
  input  lmt_crc_col_t [LANES-1:0] cols_crc_col,

  // early termination
  output logic crc_seq_abort,

  // verdict of each attempt
  output logic crc_seq_verdict,
  output logic crc_seq_retry,

  // path metrics and list order at the end of the job
  input logic [L_MAX-1:0]             pm_crc_slot_valid,
  input logic [L_MAX-1:0][  PM_W-1:0] pm_crc_pm,
  input logic [L_MAX-1:0][SLOT_W-1:0] pm_crc_list_pos,

  // final choice to the result writer
  output logic       crc_rw_final_valid,
  input  logic       rw_crc_final_ready,
  output lmt_final_t crc_rw_final,
  output lmt_prep_t  crc_rw_prep
);

  localparam int LANE_W = $clog2(LANES);
  localparam int LEAF_CNT_W = $clog2(LEAF_MAX + 1);
  localparam int CHUNK_W = LEAF_CNT_W - LANE_W;
  localparam int KEY_W = PM_W + SLOT_W;
  localparam int OUT_DEPTH = 2;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [1:0] {
    CRC_RUN,
    CRC_DRAIN,
    CRC_CHOOSE,
    CRC_GAP
  } crc_state_e;

  typedef struct packed {
    lmt_final_t final_choice;
    lmt_prep_t  prep;
  } crc_out_t;

  typedef logic [LANES:0][CRC_MAX-1:0][CRC_MAX-1:0] inv_powers_t;

  // x^-p mod g for p = 0 to LANES, row i holding the terms of x^i
  function automatic inv_powers_t inv_powers(input logic [CRC_MAX-1:0] poly, input int length);
    inv_powers_t rows;
    rows = '0;
    for (int j = 0; j < length; j++) begin
      logic [CRC_MAX-1:0] image;
      image = CRC_MAX'(1) << j;
      for (int p = 0; p <= LANES; p++) begin
        for (int i = 0; i < CRC_MAX; i++) begin
          rows[p][i][j] = image[i];
        end
        // g has a constant term, so an odd value plus g divides by x
        image = image[0] ? ((image ^ poly) >> 1) | (CRC_MAX'(1) << (length - 1)) : image >> 1;
      end
    end
    return rows;
  endfunction

  // job state
  crc_state_e state_q;
  lmt_prep_t job_q;
  lmt_prep_t next_job_q;
  logic [FLIPS_W-1:0] attempt_q;
  logic [FLIPS_W-1:0] next_attempt_q;
  logic [FLIPS_W-1:0] job_init_attempt;
  logic next_pending_q;
  logic aborted_q;
  logic early_stop_on;
  logic job_init;
  lmt_prep_t job_init_prep;
  logic [L_MAX-1:0][CRC_MAX-1:0] syndrome_q;
  logic [CRC_MAX-1:0] checked_q;

  // issue stage, reading the decision held at the input
  logic [CHUNK_W-1:0] chunk_q;
  logic [LEAF_CNT_W-1:0] info_count;
  logic [LEAF_MAX-1:0][LEAF_CNT_W-1:0] info_rank;
  logic [CHUNK_W-1:0] chunk_last;
  logic dec_take;
  logic dec_done;
  logic [LANES-1:0] lane_valid;
  logic [L_MAX-1:0][LANES-1:0] lane_bit;

  // apply stage
  logic ap_valid_q;
  logic ap_first_q;
  logic ap_last_q;
  logic [LANES-1:0] ap_lane_valid_q;
  logic [L_MAX-1:0][LANES-1:0] ap_lane_bit_q;
  lmt_crc_col_t [LANES-1:0] ap_col;
  logic [L_MAX-1:0][SLOT_W-1:0] ap_src_q;
  logic [L_MAX-1:0] ap_slot_valid_q;
  logic ap_checked_q;
  logic [POS_W-1:0] ap_first_bit_q;
  logic [L_MAX-1:0][CRC_MAX-1:0] syndrome_next;
  logic [CRC_MAX-1:0] checked_next;
  logic ap_check;
  logic dec_check;
  logic [L_MAX-1:0] failed;
  logic all_failed;

  // end of job
  logic [L_MAX-1:0] end_valid_q;
  logic [L_MAX-1:0][PM_W-1:0] end_pm_q;
  logic [L_MAX-1:0][SLOT_W-1:0] end_pos_q;
  logic [CYC_W-1:0] end_cycles_q;
  logic [L_MAX-1:0] match;
  logic [L_MAX-1:0] first_pos;
  logic winner_found;
  logic [SLOT_W-1:0] winner_slot;
  logic [SLOT_W-1:0] head_slot;
  logic match_q;
  logic [SLOT_W-1:0] winner_q;
  logic [PM_W-1:0] winner_pm_q;
  logic other_found;
  logic [PM_W-1:0] other_pm;
  logic [SLOT_W-1:0] other_slot;
  logic [L_MAX-1:0] others;
  logic [L_MAX-1:0][KEY_W-1:0] end_key;
  logic unused_head_found;
  logic [PM_W:0] gap_wide;
  lmt_final_t final_choice;

  // verdict
  logic verdict_abort;
  logic verdict_check;
  logic attempt_failed;
  logic attempts_left;
  logic retry_q;

  // output queue
  crc_out_t out_data;
  crc_out_t out_head;
  logic out_push;
  logic out_in_ready;
  logic [OUT_CNT_W-1:0] out_count;
  logic unused_out_status;

  assign early_stop_on = CRC_ILV && job_q.job.early_stop;

  // rank of each leaf bit among the information bits of its decision
  always_comb begin
    for (int j = 0; j < LEAF_MAX; j++) begin
      logic [LEAF_MAX-1:0] below;
      for (int k = 0; k < LEAF_MAX; k++) begin
        below[k] = (k < j) && pm_crc_dec.info_mask[k];
      end
      info_rank[j] = LEAF_CNT_W'($countones(below));
    end
    info_count = LEAF_CNT_W'($countones(pm_crc_dec.info_mask));
  end

  // chunk of eight information bits at the input
  always_comb begin
    chunk_last = (info_count == '0) ? '0 : CHUNK_W'((info_count - 1'b1) >> LANE_W);
    for (int lane = 0; lane < LANES; lane++) begin
      logic [LEAF_CNT_W-1:0] rank;
      rank = {chunk_q, LANE_W'(lane)};
      lane_valid[lane] = rank < info_count;
      for (int slot = 0; slot < L_MAX; slot++) begin
        logic [LEAF_MAX-1:0] pick;
        for (int j = 0; j < LEAF_MAX; j++) begin
          pick[j] = pm_crc_dec.info_mask[j] && (info_rank[j] == rank);
        end
        lane_bit[slot][lane] = |(pm_crc_dec.bits[slot] & pick);
      end
    end
  end

  // A decision is held at the input until its last chunk has been read, so it
  // needs no copy here.
  assign dec_take = pm_crc_dec_valid && (state_q inside {CRC_RUN, CRC_DRAIN}) && !next_pending_q;
  assign dec_done = dec_take && (chunk_q == chunk_last);
  assign crc_pm_dec_ready = dec_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_q <= '0;
    end else if (job_init || crc_seq_abort) begin
      // the PM unit drops its queued decisions after an abort, even one half read
      chunk_q <= '0;
    end else if (dec_take) begin
      chunk_q <= dec_done ? '0 : chunk_q + 1'b1;
    end
  end

  // columns of the chunk, ready in the apply stage
  if (CRC_ILV) begin : g_table
    assign crc_cols_rd_en = dec_take && (info_count != '0);
    assign crc_cols_rd_addr = pm_crc_dec.first_info + K_W'({chunk_q, LANE_W'(0)});
    assign ap_col = cols_crc_col;
  end else begin : g_running
    localparam inv_powers_t INV_POWERS_6 = inv_powers(CRC_POLY_6, 6);
    localparam inv_powers_t INV_POWERS_11 = inv_powers(CRC_POLY_11, 11);
    localparam inv_powers_t INV_POWERS_24 = inv_powers(CRC_POLY_24, 24);

    logic [CRC_MAX-1:0] column_q;
    logic [LANES:0][CRC_MAX-1:0] power_6;
    logic [LANES:0][CRC_MAX-1:0] power_11;
    logic [LANES:0][CRC_MAX-1:0] power_24;
    logic [LANES:0][CRC_MAX-1:0] power;
    logic [LANES+1:0] lane_edge;
    logic [CRC_MAX-1:0] column_next;
    logic [LANES-1:0][CRC_MAX-1:0] ap_column_q;
    logic unused_table;

    // column of lane 0 times x^-p
    always_comb begin
      for (int p = 0; p <= LANES; p++) begin
        for (int i = 0; i < CRC_MAX; i++) begin
          power_6[p][i]  = ^(column_q & INV_POWERS_6[p][i]);
          power_11[p][i] = ^(column_q & INV_POWERS_11[p][i]);
          power_24[p][i] = ^(column_q & INV_POWERS_24[p][i]);
        end
      end
      case (job_q.job.crc)
        CRC_6:   power = power_6;
        CRC_11:  power = power_11;
        default: power = power_24;
      endcase
    end

    // the next chunk starts as many ranks on as this one has valid lanes
    always_comb begin
      lane_edge   = {1'b0, lane_valid, 1'b1};
      column_next = '0;
      for (int p = 0; p <= LANES; p++) begin
        if (lane_edge[p] && !lane_edge[p+1]) begin
          column_next = column_next | power[p];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (job_init) begin
        column_q <= CRC_MAX'(1);
      end else if (dec_take) begin
        column_q <= column_next;
      end
    end

    // The lane columns are registered as a table read would be, so the apply
    // stage XORs them straight from flops.
    always_ff @(posedge clk) begin
      if (dec_take) begin
        ap_column_q <= power[LANES-1:0];
      end
    end

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        ap_col[lane] = '{column: ap_column_q[lane], check: 1'b0, check_bit: '0};
      end
    end

    assign crc_cols_rd_en = 1'b0;
    assign crc_cols_rd_addr = '0;
    assign unused_table = ^{cols_crc_col, pm_crc_dec.first_info};
  end

  // apply stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_valid_q <= 1'b0;
    end else begin
      ap_valid_q <= dec_take;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_take) begin
      ap_first_q <= (chunk_q == '0);
      ap_last_q <= dec_done;
      ap_lane_valid_q <= lane_valid;
      ap_lane_bit_q <= lane_bit;
      ap_src_q <= pm_crc_dec.src_slot;
      ap_slot_valid_q <= pm_crc_dec.slot_valid;
      ap_first_bit_q <= pm_crc_dec.first_bit;
    end
  end

  // copy from the parent slot, then add the columns of this chunk
  always_comb begin
    ap_check = 1'b0;
    checked_next = checked_q;
    for (int lane = 0; lane < LANES; lane++) begin
      if (ap_lane_valid_q[lane] && ap_col[lane].check) begin
        ap_check = 1'b1;
        checked_next[ap_col[lane].check_bit] = 1'b1;
      end
    end
    for (int slot = 0; slot < L_MAX; slot++) begin
      syndrome_next[slot] = ap_first_q ? syndrome_q[ap_src_q[slot]] : syndrome_q[slot];
      for (int lane = 0; lane < LANES; lane++) begin
        if (ap_lane_valid_q[lane] && ap_lane_bit_q[slot][lane]) begin
          syndrome_next[slot] = syndrome_next[slot] ^ ap_col[lane].column;
        end
      end
      failed[slot] = |((syndrome_next[slot] ^ job_q.code.crc_mask) & checked_next);
    end
    dec_check  = ap_check || (!ap_first_q && ap_checked_q);
    all_failed = (ap_slot_valid_q & ~failed) == '0;
  end

  // syndromes and checked bits
  always_ff @(posedge clk) begin
    if (job_init) begin
      for (int slot = 0; slot < L_MAX; slot++) begin
        syndrome_q[slot] <= CRC_ILV ? job_init_prep.code.crc_init : '0;
      end
    end else if (ap_valid_q && !aborted_q) begin
      syndrome_q <= syndrome_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_q <= '0;
      ap_checked_q <= 1'b0;
    end else if (job_init) begin
      checked_q <= '0;
      ap_checked_q <= 1'b0;
    end else if (ap_valid_q && !aborted_q) begin
      checked_q <= checked_next;
      ap_checked_q <= dec_check;
    end
  end

  // Failed paths stay in the list. We judge the abort once per decision that
  // finished a syndrome bit, after its last chunk, so a leaf with several
  // information bits is checked after all of them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_seq_abort <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      crc_seq_abort <= 1'b0;
      if (job_init) begin
        aborted_q <= 1'b0;
      end else if (ap_valid_q && ap_last_q && !aborted_q && early_stop_on && dec_check
                   && all_failed) begin
        crc_seq_abort <= 1'b1;
        aborted_q <= 1'b1;
      end
    end
  end

  // job sequencing; a start that arrives before the previous job's choice is
  // made waits in next_job_q, because the syndromes are still needed
  always_comb begin
    job_init = 1'b0;
    job_init_prep = seq_crc_prep;
    job_init_attempt = seq_dp_attempt;
    if (seq_crc_start && (state_q == CRC_RUN || state_q == CRC_GAP)) begin
      job_init = 1'b1;
    end else if (next_pending_q && state_q == CRC_GAP) begin
      job_init = 1'b1;
      job_init_prep = next_job_q;
      job_init_attempt = next_attempt_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CRC_RUN;
      next_pending_q <= 1'b0;
    end else begin
      case (state_q)
        CRC_RUN: begin
          if (seq_crc_end) begin
            state_q <= CRC_DRAIN;
          end
        end
        CRC_DRAIN: begin
          if (!ap_valid_q && !dec_take) begin
            state_q <= CRC_CHOOSE;
          end
        end
        CRC_CHOOSE: begin
          state_q <= CRC_GAP;
        end
        CRC_GAP: begin
          state_q <= CRC_RUN;
        end
        default: begin
          state_q <= CRC_RUN;
        end
      endcase
      if (seq_crc_start && (state_q == CRC_DRAIN || state_q == CRC_CHOOSE)) begin
        next_pending_q <= 1'b1;
      end else if (state_q == CRC_GAP) begin
        next_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_init) begin
      job_q <= job_init_prep;
      attempt_q <= job_init_attempt;
    end
    if (seq_crc_start) begin
      next_job_q <= seq_crc_prep;
      next_attempt_q <= seq_dp_attempt;
    end
    if (seq_crc_end) begin
      end_valid_q <= pm_crc_slot_valid;
      end_pm_q <= pm_crc_pm;
      end_pos_q <= pm_crc_list_pos;
      end_cycles_q <= seq_crc_cycles;
    end
  end

  // winner: smallest (PM, list position) among the matching paths
  always_comb begin
    for (int slot = 0; slot < L_MAX; slot++) begin
      end_key[slot] = {end_pm_q[slot], end_pos_q[slot]};
      match[slot] = end_valid_q[slot] && (syndrome_q[slot] == job_q.code.crc_mask);
      first_pos[slot] = end_valid_q[slot] && (end_pos_q[slot] == '0);
    end
  end

  lmt_crc_min_tree #(
    .ENTRIES(L_MAX),
    .KEY_W  (KEY_W)
  ) u_winner_tree (
    .entry_valid(match),
    .entry_key  (end_key),
    .min_valid  (winner_found),
    .min_index  (winner_slot)
  );

  lmt_crc_min_tree #(
    .ENTRIES(L_MAX),
    .KEY_W  (KEY_W)
  ) u_head_tree (
    .entry_valid(first_pos),
    .entry_key  (end_key),
    .min_valid  (unused_head_found),
    .min_index  (head_slot)
  );

  always_ff @(posedge clk) begin
    if (state_q == CRC_CHOOSE) begin
      match_q <= winner_found;
      winner_q <= winner_found ? winner_slot : head_slot;
      winner_pm_q <= end_pm_q[winner_found?winner_slot : head_slot];
    end
  end

  // gap: best PM among the other valid paths
  always_comb begin
    for (int slot = 0; slot < L_MAX; slot++) begin
      others[slot] = end_valid_q[slot] && (SLOT_W'(slot) != winner_q);
    end
  end

  lmt_crc_min_tree #(
    .ENTRIES(L_MAX),
    .KEY_W  (PM_W)
  ) u_gap_tree (
    .entry_valid(others),
    .entry_key  (end_pm_q),
    .min_valid  (other_found),
    .min_index  (other_slot)
  );

  always_comb begin
    other_pm = end_pm_q[other_slot];
    gap_wide = {1'b0, other_pm} - {1'b0, winner_pm_q};
    final_choice.cycles = end_cycles_q;
    final_choice.winner = winner_q;
    final_choice.attempt = attempt_q;
    if (aborted_q) begin
      final_choice.status = RES_EARLY_TERM;
      final_choice.winner = '0;
      final_choice.pm_gap = '0;
    end else if (!match_q) begin
      final_choice.status = RES_CRC_FAIL;
      final_choice.pm_gap = '0;
    end else begin
      final_choice.status = RES_CRC_OK;
      if (!other_found) begin
        final_choice.pm_gap = PM_MAX;
      end else if (gap_wide[PM_W]) begin
        final_choice.pm_gap = '0;
      end else begin
        final_choice.pm_gap = gap_wide[PM_W-1:0];
      end
    end
  end

  // Verdict. An early-terminated attempt is decided at its end, where the
  // sequencer's RUN_END shows that the PM unit has nothing more in flight, and
  // any other attempt once the winner search has run. Only a CRC mismatch or an
  // early termination fails, whatever the PM gap.
  assign verdict_abort   = seq_crc_end && aborted_q;
  assign verdict_check   = (state_q == CRC_CHOOSE) && !aborted_q;
  assign attempt_failed  = aborted_q || !winner_found;
  assign attempts_left   = (attempt_q < job_q.job.flips) && (attempt_q < pm_crc_flip_count);
  assign crc_seq_verdict = verdict_abort || verdict_check;
  assign crc_seq_retry   = crc_seq_verdict && attempt_failed && attempts_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_q <= 1'b0;
    end else if (crc_seq_retry) begin
      retry_q <= 1'b1;
    end else if (state_q == CRC_GAP) begin
      retry_q <= 1'b0;
    end
  end

  // Result queue. It never fills, because each queued job still holds a
  // message half that the result writer has not released. An attempt that is
  // followed by a retry queues nothing.
  assign out_push = (state_q == CRC_GAP) && !retry_q;
  assign out_data = '{final_choice: final_choice, prep: job_q};

  lmt_fifo #(
    .WIDTH($bits(crc_out_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (out_push),
    .in_ready (out_in_ready),
    .in_data  (out_data),
    .out_valid(crc_rw_final_valid),
    .out_ready(rw_crc_final_ready),
    .out_data (out_head),
    .count    (out_count)
  );

  assign crc_rw_final = out_head.final_choice;
  assign crc_rw_prep = out_head.prep;
  assign unused_out_status = ^{out_in_ready, out_count, unused_head_found, pm_crc_dec.last};

  // Trace for the testbench monitors, valid in the cycle after a decision's last
  // chunk, when the syndromes hold it. Failed marks exist only under early
  // termination, as in the model.
  logic trace_valid;
  logic [POS_W-1:0] trace_first_bit;
  logic [L_MAX-1:0] trace_failed;
  logic [L_MAX-1:0][CRC_MAX-1:0] trace_syndrome;
  logic [L_MAX-1:0][SLOT_W-1:0] trace_list_pos;
  logic [L_MAX-1:0] trace_slot_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_valid <= 1'b0;
    end else begin
      trace_valid <= ap_valid_q && ap_last_q && !aborted_q && !job_init;
    end
  end

  always_ff @(posedge clk) begin
    if (ap_valid_q && ap_last_q) begin
      trace_first_bit  <= ap_first_bit_q;
      trace_slot_valid <= ap_slot_valid_q;
      trace_list_pos   <= pm_crc_list_pos;
    end
  end

  always_comb begin
    for (int slot = 0; slot < L_MAX; slot++) begin
      trace_syndrome[slot] = syndrome_q[slot];
      trace_failed[slot] = early_stop_on && trace_slot_valid[slot]
                           && |((syndrome_q[slot] ^ job_q.code.crc_mask) & checked_q);
    end
  end

  // read only by the monitors
  logic unused_trace;
  assign unused_trace = ^{trace_valid, trace_first_bit, trace_failed, trace_syndrome,
                          trace_list_pos};

endmodule
