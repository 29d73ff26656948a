// Cover points of the decoder core: codes, leaves, outcomes, retries and stalls
module lmt_core_cov
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic seq_dp_start,
  input logic [N_LOG_W-1:0] n_log2,
  input lmt_rm_e mode,
  input logic [K_W-1:0] k_size,
  input logic [E_W-1:0] e_size,
  input logic [LIST_LOG_W-1:0] list_log2,
  input logic [JOB_ID_W-1:0] dp_id,
  input logic [TAG_W-1:0] dp_tag,
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_leaf_s1,
  input lmt_leaf_cls_e leaf_cls,
  input logic seq_dp_abort,
  input logic drop_ready,
  input logic drop_at_bound,
  input logic [2:0] pm_dec_count,
  input logic fe_core_job_valid,
  input logic core_fe_job_ready,
  input logic fe_core_job_share_llr,
  input logic ctor_seq_prep_valid,
  input logic [N_LOG_W-1:0] ctor_n_log2,
  input logic [JOB_ID_W-1:0] ctor_id,
  input logic [TAG_W-1:0] ctor_tag,
  input logic seq_crc_start,
  input logic seq_crc_end,
  input logic crc_rw_final_valid,
  input logic rw_crc_final_ready,
  input lmt_res_status_e final_status,
  input logic core_fe_res_valid,
  input logic fe_core_res_ready,
  input logic [LANES-1:0] rr_ch_wr_en,
  input logic [BUF_BANKS-1:0] core_buf_rd_en,
  input logic [2:0] seq_run_state,
  input logic pm_running,
  input logic [1:0] rw_state,
  input logic rw_cmp_fire,
  input logic rw_frz_pop,
  input logic [FLIPS_W-1:0] seq_dp_attempt,
  input logic crc_seq_retry,
  input logic [FLIPS_W-1:0] final_attempt,
  input logic [FLIPS_W-1:0] final_flips,
  input logic next_build_busy,
  input logic retry_first_step
);

  // Covers start at the first reset, because state before it is random, and
  // a reset in a busy state counts only after the first reset has ended.
  bit reset_seen = 1'b0;
  bit released = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      released <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // job at the start of its decode
  logic [E_W-1:0] n_size;
  logic e_below;
  logic e_equal;
  logic e_above;

  assign n_size = E_W'(1) << n_log2;
  assign e_below = (e_size == n_size - 1'b1);
  assign e_equal = (e_size == n_size);
  assign e_above = (e_size == n_size + 1'b1);

  // decode in progress, from its start to the sequencer's end
  logic decoding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoding_q <= 1'b0;
    end else if (seq_dp_start) begin
      decoding_q <= 1'b1;
    end else if (seq_crc_end) begin
      decoding_q <= 1'b0;
    end
  end

  // list sizes

  c_list_l1 :
  cover property (seq_dp_start && list_log2 == 0);
  c_list_l2 :
  cover property (seq_dp_start && list_log2 == 1);
  c_list_l4 :
  cover property (seq_dp_start && list_log2 == 2);
  c_list_l8 :
  cover property (seq_dp_start && list_log2 == 3);

  // mother code lengths and rate-matching modes
  c_n32 :
  cover property (seq_dp_start && n_log2 == 5);
  c_n64 :
  cover property (seq_dp_start && n_log2 == 6);
  c_n128 :
  cover property (seq_dp_start && n_log2 == 7);
  c_n256 :
  cover property (seq_dp_start && n_log2 == 8);
  c_n512 :
  cover property (seq_dp_start && n_log2 == 9);
  c_n1024 :
  cover property (seq_dp_start && n_log2 == 10);
  c_mode_repeat :
  cover property (seq_dp_start && mode == RM_REPEAT);
  c_mode_puncture :
  cover property (seq_dp_start && mode == RM_PUNCTURE);
  c_mode_shorten :
  cover property (seq_dp_start && mode == RM_SHORTEN);

  // E at N - 1 in both modes below N, at N and at N + 1, for every N
  c_n32_e_below_puncture :
  cover property (seq_dp_start && n_log2 == 5 && e_below && mode == RM_PUNCTURE);
  c_n32_e_below_shorten :
  cover property (seq_dp_start && n_log2 == 5 && e_below && mode == RM_SHORTEN);
  c_n32_e_equal :
  cover property (seq_dp_start && n_log2 == 5 && e_equal);
  c_n32_e_above :
  cover property (seq_dp_start && n_log2 == 5 && e_above);
  c_n64_e_below_puncture :
  cover property (seq_dp_start && n_log2 == 6 && e_below && mode == RM_PUNCTURE);
  c_n64_e_below_shorten :
  cover property (seq_dp_start && n_log2 == 6 && e_below && mode == RM_SHORTEN);
  c_n64_e_equal :
  cover property (seq_dp_start && n_log2 == 6 && e_equal);
  c_n64_e_above :
  cover property (seq_dp_start && n_log2 == 6 && e_above);
  c_n128_e_below_puncture :
  cover property (seq_dp_start && n_log2 == 7 && e_below && mode == RM_PUNCTURE);
  c_n128_e_below_shorten :
  cover property (seq_dp_start && n_log2 == 7 && e_below && mode == RM_SHORTEN);
  c_n128_e_equal :
  cover property (seq_dp_start && n_log2 == 7 && e_equal);
  c_n128_e_above :
  cover property (seq_dp_start && n_log2 == 7 && e_above);
  c_n256_e_below_puncture :
  cover property (seq_dp_start && n_log2 == 8 && e_below && mode == RM_PUNCTURE);
  c_n256_e_below_shorten :
  cover property (seq_dp_start && n_log2 == 8 && e_below && mode == RM_SHORTEN);
  c_n256_e_equal :
  cover property (seq_dp_start && n_log2 == 8 && e_equal);
  c_n256_e_above :
  cover property (seq_dp_start && n_log2 == 8 && e_above);
  c_n512_e_below_puncture :
  cover property (seq_dp_start && n_log2 == 9 && e_below && mode == RM_PUNCTURE);
  c_n512_e_below_shorten :
  cover property (seq_dp_start && n_log2 == 9 && e_below && mode == RM_SHORTEN);
  c_n512_e_equal :
  cover property (seq_dp_start && n_log2 == 9 && e_equal);
  c_n512_e_above :
  cover property (seq_dp_start && n_log2 == 9 && e_above);
  c_n1024_e_below_puncture :
  cover property (seq_dp_start && n_log2 == 10 && e_below && mode == RM_PUNCTURE);
  c_n1024_e_below_shorten :
  cover property (seq_dp_start && n_log2 == 10 && e_below && mode == RM_SHORTEN);
  c_n1024_e_equal :
  cover property (seq_dp_start && n_log2 == 10 && e_equal);
  c_n1024_e_above :
  cover property (seq_dp_start && n_log2 == 10 && e_above);

  // K = N leaves no frozen bit, so the root is rate-1
  c_rate1_root :
  cover property (seq_dp_start && (E_W'(k_size) == n_size));

  // every leaf class at every list size
  logic leaf_step;

  assign leaf_step = seq_dp_step_valid_s1 && seq_dp_step_leaf_s1;

  c_leaf_r0_l1 :
  cover property (leaf_step && leaf_cls == LEAF_R0 && list_log2 == 0);
  c_leaf_r0_l2 :
  cover property (leaf_step && leaf_cls == LEAF_R0 && list_log2 == 1);
  c_leaf_r0_l4 :
  cover property (leaf_step && leaf_cls == LEAF_R0 && list_log2 == 2);
  c_leaf_r0_l8 :
  cover property (leaf_step && leaf_cls == LEAF_R0 && list_log2 == 3);
  c_leaf_bit_l1 :
  cover property (leaf_step && leaf_cls == LEAF_BIT && list_log2 == 0);
  c_leaf_bit_l2 :
  cover property (leaf_step && leaf_cls == LEAF_BIT && list_log2 == 1);
  c_leaf_bit_l4 :
  cover property (leaf_step && leaf_cls == LEAF_BIT && list_log2 == 2);
  c_leaf_bit_l8 :
  cover property (leaf_step && leaf_cls == LEAF_BIT && list_log2 == 3);
  c_leaf_rep_l1 :
  cover property (leaf_step && leaf_cls == LEAF_REP && list_log2 == 0);
  c_leaf_rep_l2 :
  cover property (leaf_step && leaf_cls == LEAF_REP && list_log2 == 1);
  c_leaf_rep_l4 :
  cover property (leaf_step && leaf_cls == LEAF_REP && list_log2 == 2);
  c_leaf_rep_l8 :
  cover property (leaf_step && leaf_cls == LEAF_REP && list_log2 == 3);
  c_leaf_spc_l1 :
  cover property (leaf_step && leaf_cls == LEAF_SPC && list_log2 == 0);
  c_leaf_spc_l2 :
  cover property (leaf_step && leaf_cls == LEAF_SPC && list_log2 == 1);
  c_leaf_spc_l4 :
  cover property (leaf_step && leaf_cls == LEAF_SPC && list_log2 == 2);
  c_leaf_spc_l8 :
  cover property (leaf_step && leaf_cls == LEAF_SPC && list_log2 == 3);
  c_leaf_r1_l1 :
  cover property (leaf_step && leaf_cls == LEAF_R1 && list_log2 == 0);
  c_leaf_r1_l2 :
  cover property (leaf_step && leaf_cls == LEAF_R1 && list_log2 == 1);
  c_leaf_r1_l4 :
  cover property (leaf_step && leaf_cls == LEAF_R1 && list_log2 == 2);
  c_leaf_r1_l8 :
  cover property (leaf_step && leaf_cls == LEAF_R1 && list_log2 == 3);

  // outcomes
  logic final_fire;

  assign final_fire = crc_rw_final_valid && rw_crc_final_ready;

  c_status_crc_ok :
  cover property (final_fire && final_status == RES_CRC_OK);
  c_status_crc_fail :
  cover property (final_fire && final_status == RES_CRC_FAIL);
  c_status_early_term :
  cover property (final_fire && final_status == RES_EARLY_TERM);

  // early drop frees the decoder before the last leaf
  c_early_drop :
  cover property (seq_dp_abort);

  // Early drops whose next job is prepared, and a next job whose first step
  // comes exactly at the bound. The sequencer checker measures both.
  c_early_drop_next_ready :
  cover property (seq_dp_abort && drop_ready);
  c_early_drop_at_bound :
  cover property (drop_at_bound);

  // the same with a decision in the PM unit's queue to the CRC unit
  logic drop_dec_queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_dec_queued_q <= 1'b0;
    end else if (seq_dp_abort) begin
      drop_dec_queued_q <= (pm_dec_count != '0);
    end
  end

  c_early_drop_dec_queued :
  cover property (seq_dp_abort && drop_ready && (pm_dec_count != '0));
  c_early_drop_dec_queued_at_bound :
  cover property (drop_at_bound && drop_dec_queued_q);

  // a job that reuses the channel LLRs of the one before
  c_shared_llr :
  cover property (fe_core_job_valid && core_fe_job_ready && fe_core_job_share_llr);

  // the next job, of another search or descriptor and with another N, is
  // ready while a decode runs
  c_next_job_other_n :
  cover property (ctor_seq_prep_valid && decoding_q && (ctor_tag != dp_tag || ctor_id != dp_id)
    && (ctor_n_log2 != n_log2));

  // result port stalled by the front end
  c_result_stall :
  cover property (core_fe_res_valid && !fe_core_res_ready);

  // a frozen-map word compacted in pieces, split by the traceback frontier
  c_compact_split_word :
  cover property (rw_cmp_fire && !rw_frz_pop);

  // Retries. A failed final of a job with flips at attempt 0 means that no
  // retry was possible, because the job had no candidates.
  logic final_failed;
  logic retry_decoding;

  assign final_failed   = final_fire && (final_status != RES_CRC_OK);
  assign retry_decoding = decoding_q && (seq_dp_attempt != '0);

  c_retry_pass_attempt_1 :
  cover property (final_fire && final_status == RES_CRC_OK && final_attempt == 1);
  c_retry_pass_attempt_late :
  cover property (final_fire && final_status == RES_CRC_OK && final_attempt >= 2);
  c_retry_all_failed :
  cover property (final_failed && final_attempt != 0);
  c_retry_all_failed_flips_left :
  cover property (final_failed && final_attempt != 0 && final_attempt < final_flips);
  c_retry_no_candidates :
  cover property (final_failed && final_flips != 0 && final_attempt == 0);

  // only an early-terminated attempt is decided in its end cycle
  c_retry_after_early_term :
  cover property (crc_seq_retry && seq_crc_end);

  // a retry beside the next job's preparation and the previous job's traceback
  c_retry_during_prep :
  cover property (retry_decoding && ((rr_ch_wr_en != '0) || next_build_busy));
  c_retry_during_traceback :
  cover property (retry_decoding && (rw_state != '0));

  c_retry_l1 :
  cover property (seq_dp_start && seq_dp_attempt != 0 && list_log2 == 0);
  c_retry_l2 :
  cover property (seq_dp_start && seq_dp_attempt != 0 && list_log2 == 1);
  c_retry_l4 :
  cover property (seq_dp_start && seq_dp_attempt != 0 && list_log2 == 2);
  c_retry_l8 :
  cover property (seq_dp_start && seq_dp_attempt != 0 && list_log2 == 3);

  // the retry's first step, which the sequencer checker bounds
  c_retry_first_step :
  cover property (retry_first_step);

  // resets while a unit of the core is busy
  logic crc_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_busy_q <= 1'b0;
    end else if (seq_crc_start) begin
      crc_busy_q <= 1'b1;
    end else if (final_fire) begin
      crc_busy_q <= 1'b0;
    end
  end

  c_reset_code_ctor_busy :
  cover property (disable iff (1'b0) released && rst_n && !core_fe_job_ready ##1 !rst_n);
  c_reset_rate_recovery_busy :
  cover property (disable iff (1'b0) released && rst_n && ((rr_ch_wr_en != '0) || (core_buf_rd_en != '0))
    ##1 !rst_n);
  c_reset_tree_seq_busy :
  cover property (disable iff (1'b0) released && rst_n && (seq_run_state != '0) ##1 !rst_n);
  c_reset_datapath_busy :
  cover property (disable iff (1'b0) released && rst_n && seq_dp_step_valid_s1 ##1 !rst_n);
  c_reset_pm_unit_busy :
  cover property (disable iff (1'b0) released && rst_n && pm_running ##1 !rst_n);
  c_reset_crc_unit_busy :
  cover property (disable iff (1'b0) released && rst_n && crc_busy_q ##1 !rst_n);
  c_reset_result_writer_busy :
  cover property (disable iff (1'b0) released && rst_n && (rw_state != '0) ##1 !rst_n);

endmodule

bind lmt_core lmt_core_cov u_core_cov (
  .clk(clk),
  .rst_n(rst_n),
  .seq_dp_start(seq_dp_start),
  .n_log2(seq_dp_prep.code.n_log2),
  .mode(seq_dp_prep.code.mode),
  .k_size(seq_dp_prep.job.k),
  .e_size(seq_dp_prep.job.e),
  .list_log2(seq_dp_prep.job.list_log2),
  .dp_id(seq_dp_prep.job.id),
  .dp_tag(seq_dp_prep.job.tag),
  .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
  .seq_dp_step_leaf_s1(seq_dp_step_leaf_s1),
  .leaf_cls(seq_dp_leaf_s1.cls),
  .seq_dp_abort(seq_dp_abort),
  .drop_ready(u_tree_seq.u_lmt_tree_seq_chk.drop_ready),
  .drop_at_bound(u_tree_seq.u_lmt_tree_seq_chk.drop_at_bound),
  .pm_dec_count(u_pm_unit.u_commit.queue_count),
  .fe_core_job_valid(fe_core_job_valid),
  .core_fe_job_ready(core_fe_job_ready),
  .fe_core_job_share_llr(fe_core_job.share_llr),
  .ctor_seq_prep_valid(ctor_seq_prep_valid),
  .ctor_n_log2(ctor_seq_prep.code.n_log2),
  .ctor_id(ctor_seq_prep.job.id),
  .ctor_tag(ctor_seq_prep.job.tag),
  .seq_crc_start(seq_crc_start),
  .seq_crc_end(seq_crc_end),
  .crc_rw_final_valid(crc_rw_final_valid),
  .rw_crc_final_ready(rw_crc_final_ready),
  .final_status(crc_rw_final.status),
  .core_fe_res_valid(core_fe_res_valid),
  .fe_core_res_ready(fe_core_res_ready),
  // a wide gather writes lanes 8 to 15 only together with lanes 0 to 7
  .rr_ch_wr_en(rr_ch_wr_en[LANES-1:0]),
  .core_buf_rd_en(core_buf_rd_en),
  .seq_run_state(u_tree_seq.run_state_q),
  .pm_running(u_pm_unit.running_q),
  .rw_state(u_result_writer.state_q),
  .rw_cmp_fire(u_result_writer.u_compact.cmp_fire),
  .rw_frz_pop(u_result_writer.u_compact.frz_pop),
  .seq_dp_attempt(seq_dp_attempt),
  .crc_seq_retry(crc_seq_retry),
  .final_attempt(crc_rw_final.attempt),
  .final_flips(crc_rw_prep.job.flips),
  .next_build_busy(u_tree_seq.build_busy && (u_tree_seq.build_half_q != u_tree_seq.run_half_q)),
  .retry_first_step(u_tree_seq.u_lmt_tree_seq_chk.retry_first_step)
);

