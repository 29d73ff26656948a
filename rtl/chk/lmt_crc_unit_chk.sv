// CRC unit checks
module lmt_crc_unit_chk
  import lmt_pkg::*;
#(
  parameter  bit CRC_ILV = 1'b0,
  localparam int CHUNK_W = $clog2(LEAF_MAX + 1) - $clog2(LANES)
) (
  input logic clk,
  input logic rst_n,

  input logic     seq_crc_start,
  input logic     seq_crc_end,
  input logic     pm_crc_dec_valid,
  input logic     crc_pm_dec_ready,
  input lmt_dec_t pm_crc_dec,

  input logic               crc_cols_rd_en,
  input logic [CRC_MAX-1:0] ap_lane0_column,

  input logic crc_seq_abort,

  input logic       crc_rw_final_valid,
  input logic       rw_crc_final_ready,
  input lmt_final_t crc_rw_final,
  input lmt_prep_t  crc_rw_prep,

  input logic                            job_init,
  input logic                            job_init_crc_ilv,
  input logic                            dec_take,
  input logic                            dec_done,
  input logic [        1:0]              state_q,
  input logic                            next_pending_q,
  input logic                            aborted_q,
  input logic                            early_stop_on,
  input logic [CRC_MAX-1:0]              crc_mask,
  input logic [  L_MAX-1:0][CRC_MAX-1:0] syndrome_q,
  input logic [CRC_MAX-1:0]              checked_q,
  input logic [CHUNK_W-1:0]              chunk_q,
  input logic [  L_MAX-1:0]              ap_slot_valid_q,
  input logic                            out_push,
  input logic                            out_in_ready,

  input logic               crc_seq_verdict,
  input logic               crc_seq_retry,
  input logic [FLIPS_W-1:0] attempt_q,
  input logic [FLIPS_W-1:0] job_flips,
  input logic [FLIPS_W-1:0] pm_crc_flip_count
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam logic [1:0] STATE_RUN = 2'd0;

  // handshakes
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_crc_dec_valid && !crc_pm_dec_ready && !aborted_q
    |=> pm_crc_dec_valid && $stable(
      pm_crc_dec
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    crc_rw_final_valid && !rw_crc_final_ready
    |=> crc_rw_final_valid && $stable(
      crc_rw_final
  ) && $stable(
      crc_rw_prep
  ));

  // job framing: one end per start, the last decision fully read before the end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_crc_end |-> state_q == STATE_RUN);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_crc_end |-> chunk_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_crc_start |-> !next_pending_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_crc_start |-> !seq_crc_end);

  // every job of the build has its CRC interleaving, and a job's first decision
  // comes after its start
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) job_init |-> job_init_crc_ilv == CRC_ILV);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) job_init |-> !dec_take);

  // running column
  if (!CRC_ILV) begin : g_running
    logic [K_W-1:0] rank_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rank_q <= '0;
      end else if (job_init) begin
        rank_q <= '0;
      end else if (dec_done) begin
        rank_q <= rank_q + K_W'($countones(pm_crc_dec.info_mask));
      end
    end

    // no column table, decisions in rank order, x^0 at the first information bit
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !crc_cols_rd_en);
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dec_take && chunk_q == '0 && pm_crc_dec.info_mask != '0 |-> pm_crc_dec.first_info == rank_q);
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dec_take && chunk_q == '0 && pm_crc_dec.info_mask != '0 && rank_q == '0
      |=> ap_lane0_column == CRC_MAX'(1));
  end else begin : g_table
    logic unused_running;
    assign unused_running = ^{crc_cols_rd_en, ap_lane0_column, dec_done};
  end

  // abort only under early termination, once a job, and only when every valid slot has failed
  logic [L_MAX-1:0] slot_failed;

  always_comb begin
    for (int slot = 0; slot < L_MAX; slot++) begin
      slot_failed[slot] = |((syndrome_q[slot] ^ crc_mask) & checked_q);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) crc_seq_abort |-> $past(
      early_stop_on
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) crc_seq_abort |-> !$past(
      aborted_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) crc_seq_abort |-> ($past(
      ap_slot_valid_q
  ) & ~slot_failed) == '0);

  // Verdicts. Every attempt is decided once, after its end: an early
  // termination in the end cycle itself, since no abort comes later, and
  // any other attempt before the unit runs again.
  logic ended_q;
  logic final_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= 1'b0;
      final_due_q <= 1'b0;
    end else begin
      if (seq_crc_end && !crc_seq_verdict) begin
        ended_q <= 1'b1;
      end else if (crc_seq_verdict) begin
        ended_q <= 1'b0;
      end
      if (crc_seq_verdict && !crc_seq_retry) begin
        final_due_q <= 1'b1;
      end else if (out_push) begin
        final_due_q <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_q != STATE_RUN |-> !crc_seq_abort);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    crc_seq_verdict |-> (seq_crc_end && aborted_q) || (ended_q && !aborted_q));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ended_q |-> state_q != STATE_RUN);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_crc_end |-> !ended_q);

  // a retry only for a failed attempt with attempts and candidates left
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    crc_seq_retry |-> crc_seq_verdict && (attempt_q < job_flips) && (attempt_q < pm_crc_flip_count));

  // one final for each attempt that ends its job, none for one that is retried
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_push |-> final_due_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) crc_seq_verdict |-> !final_due_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    crc_rw_final_valid |-> crc_rw_final.attempt <= crc_rw_prep.job.flips);

  // the final queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_push |-> out_in_ready);

  // result fields
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    crc_rw_final_valid && crc_rw_final.status != RES_CRC_OK |-> crc_rw_final.pm_gap == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    crc_rw_final_valid |-> crc_rw_final.status != 2'd3);

endmodule

bind lmt_crc_unit lmt_crc_unit_chk #(
  .CRC_ILV(CRC_ILV)
) u_lmt_crc_unit_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .seq_crc_start     (seq_crc_start),
  .seq_crc_end       (seq_crc_end),
  .pm_crc_dec_valid  (pm_crc_dec_valid),
  .crc_pm_dec_ready  (crc_pm_dec_ready),
  .pm_crc_dec        (pm_crc_dec),
  .crc_cols_rd_en    (crc_cols_rd_en),
  .ap_lane0_column   (ap_col[0].column),
  .crc_seq_abort     (crc_seq_abort),
  .crc_rw_final_valid(crc_rw_final_valid),
  .rw_crc_final_ready(rw_crc_final_ready),
  .crc_rw_final      (crc_rw_final),
  .crc_rw_prep       (crc_rw_prep),
  .job_init          (job_init),
  .job_init_crc_ilv  (job_init_prep.job.crc_ilv),
  .dec_take          (dec_take),
  .dec_done          (dec_done),
  .state_q           (state_q),
  .next_pending_q    (next_pending_q),
  .aborted_q         (aborted_q),
  .early_stop_on     (early_stop_on),
  .crc_mask          (job_q.code.crc_mask),
  .syndrome_q        (syndrome_q),
  .checked_q         (checked_q),
  .chunk_q           (chunk_q),
  .ap_slot_valid_q   (ap_slot_valid_q),
  .out_push          (out_push),
  .out_in_ready      (out_in_ready),
  .crc_seq_verdict   (crc_seq_verdict),
  .crc_seq_retry     (crc_seq_retry),
  .attempt_q         (attempt_q),
  .job_flips         (job_q.job.flips),
  .pm_crc_flip_count (pm_crc_flip_count)
);
