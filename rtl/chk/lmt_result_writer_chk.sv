// Result writer checks
module lmt_result_writer_chk
  import lmt_pkg::*;
#(
  parameter  bit CRC_ILV = 1'b0,
  localparam int COUNT_W = 7
) (
  input logic clk,
  input logic rst_n,

  input logic       crc_rw_final_valid,
  input logic       rw_crc_final_ready,
  input lmt_final_t crc_rw_final,
  input lmt_prep_t  crc_rw_prep,

  input logic              rw_psum_log_rd_en,
  input logic [ CNT_W-2:0] rw_psum_log_addr,
  input logic [ CNT_W-1:0] psum_rw_log_count,
  input logic              log_arrive_q,
  input logic              log_arrive_last_q,
  input logic [SLOT_W-1:0] trace_end_slot,

  input logic               rw_ctor_frz_rd_en,
  input logic [N_LOG_W-1:0] rw_ctor_frz_addr,
  input logic               rw_cols_pay_rd_en,
  input logic [    K_W-1:0] rw_cols_pay_addr,
  input logic               cmp_fire,
  input logic [COUNT_W-1:0] cmp_count,
  input logic [    K_W-1:0] rank_top_q,
  input logic               ranks_last,
  input logic [    K_W-1:0] ranks_base,

  input logic rw_ctor_tbl_release,
  input logic rw_psum_msg_release,
  input logic rw_cols_release,

  input logic                          core_fe_res_valid,
  input logic                          fe_core_res_ready,
  input lmt_res_hdr_t                  core_fe_res_hdr,
  input logic         [RES_DATA_W-1:0] core_fe_res_data,
  input logic                          core_fe_res_last,

  input logic beat_push,
  input logic out_in_ready,
  input logic [1:0] state_q
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam int BEAT_BITS_W = $clog2(RES_DATA_W);

  logic tbl_released_q;
  logic msg_released_q;
  logic cols_released_q;
  logic [N_LOG_W-1:0] top_word_q;
  logic in_record_q;
  logic final_take;
  logic [RES_DATA_W-1:0] tail_mask;

  assign final_take = crc_rw_final_valid && rw_crc_final_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_record_q <= 1'b0;
    end else if (core_fe_res_valid && fe_core_res_ready) begin
      in_record_q <= !core_fe_res_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_released_q  <= 1'b1;
      msg_released_q  <= 1'b1;
      cols_released_q <= 1'b1;
    end else begin
      if (final_take) begin
        tbl_released_q  <= 1'b0;
        msg_released_q  <= 1'b0;
        cols_released_q <= !CRC_ILV;
      end
      if (rw_ctor_tbl_release) begin
        tbl_released_q <= 1'b1;
      end
      if (rw_psum_msg_release) begin
        msg_released_q <= 1'b1;
      end
      if (rw_cols_release) begin
        cols_released_q <= 1'b1;
      end
    end
  end

  // the job's last frozen-map word
  always_ff @(posedge clk) begin
    if (final_take) begin
      top_word_q <= N_LOG_W'((((POS_W + 1)'(1) << crc_rw_prep.code.n_log2) - 1'b1) >> 6);
    end
  end

  // handshakes
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    crc_rw_final_valid && !rw_crc_final_ready
    |=> crc_rw_final_valid && $stable(
      crc_rw_final
  ) && $stable(
      crc_rw_prep
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    core_fe_res_valid && !fe_core_res_ready
    |=> core_fe_res_valid && $stable(
      core_fe_res_hdr
  ) && $stable(
      core_fe_res_data
  ) && $stable(
      core_fe_res_last
  ));

  // header constant over a record
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_record_q |-> $stable(
      core_fe_res_hdr
  ));

  // beat queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_push |-> out_in_ready);

  // log reads stay inside the log
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rw_psum_log_rd_en |-> {rw_psum_log_addr, 1'b0} < psum_rw_log_count);

  // every path starts in slot 0, so the traceback ends there
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    log_arrive_q && log_arrive_last_q |-> trace_end_slot == '0);

  // every job of the variant has the interleaved CRC, or none has
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    final_take |-> crc_rw_prep.job.crc_ilv == CRC_ILV);

  // each half and the column table released once a job, all before the next job is taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rw_ctor_tbl_release |-> !tbl_released_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rw_psum_msg_release |-> !msg_released_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rw_cols_release |-> !cols_released_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    final_take |-> tbl_released_q && msg_released_q && cols_released_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    state_q == STATE_IDLE |-> tbl_released_q && msg_released_q && cols_released_q);

  // table reads stay inside the job's code and K, and end before the release
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rw_ctor_frz_rd_en |-> !tbl_released_q && rw_ctor_frz_addr <= top_word_q);
  if (CRC_ILV) begin : g_cols
    logic [K_W-1:0] k_q;

    always_ff @(posedge clk) begin
      if (final_take) begin
        k_q <= crc_rw_prep.job.k;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rw_cols_pay_rd_en |-> !cols_released_q && rw_cols_pay_addr < k_q);
  end else begin : g_no_cols
    logic unused_addr;

    assign unused_addr = ^rw_cols_pay_addr;

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !rw_cols_pay_rd_en && !rw_cols_release);
  end

  // The frozen map holds exactly K information bits: no word takes more ranks than
  // are left, and the compaction ends at rank 0.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cmp_fire |-> K_W'(cmp_count) <= rank_top_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ranks_last |-> ranks_base == '0);

  // payload of an early-terminated job and bits past a_len are zero
  assign tail_mask = (core_fe_res_hdr.a_len[BEAT_BITS_W-1:0] == '0) ? '0
                     : ('1 << core_fe_res_hdr.a_len[BEAT_BITS_W-1:0]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    core_fe_res_valid && core_fe_res_hdr.status == RES_EARLY_TERM |-> core_fe_res_data == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    core_fe_res_valid && core_fe_res_last |-> (core_fe_res_data & tail_mask) == '0);

endmodule

bind lmt_result_writer lmt_result_writer_chk #(
  .CRC_ILV(CRC_ILV)
) u_lmt_result_writer_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .crc_rw_final_valid (crc_rw_final_valid),
  .rw_crc_final_ready (rw_crc_final_ready),
  .crc_rw_final       (crc_rw_final),
  .crc_rw_prep        (crc_rw_prep),
  .rw_psum_log_rd_en  (rw_psum_log_rd_en),
  .rw_psum_log_addr   (rw_psum_log_addr),
  .psum_rw_log_count  (psum_rw_log_count),
  .log_arrive_q       (u_trace.log_arrive_q),
  .log_arrive_last_q  (u_trace.log_arrive_last_q),
  .trace_end_slot     (psum_rw_log[0].parent[u_trace.arrive_slot]),
  .rw_ctor_frz_rd_en  (rw_ctor_frz_rd_en),
  .rw_ctor_frz_addr   (rw_ctor_frz_addr),
  .rw_cols_pay_rd_en  (rw_cols_pay_rd_en),
  .rw_cols_pay_addr   (rw_cols_pay_addr),
  .cmp_fire           (u_compact.cmp_fire),
  .cmp_count          (u_compact.cmp_count),
  .rank_top_q         (rank_top),
  .ranks_last         (ranks_valid && ranks.last),
  .ranks_base         (ranks.base),
  .rw_ctor_tbl_release(rw_ctor_tbl_release),
  .rw_psum_msg_release(rw_psum_msg_release),
  .rw_cols_release    (rw_cols_release),
  .core_fe_res_valid  (core_fe_res_valid),
  .fe_core_res_ready  (fe_core_res_ready),
  .core_fe_res_hdr    (core_fe_res_hdr),
  .core_fe_res_data   (core_fe_res_data),
  .core_fe_res_last   (core_fe_res_last),
  .beat_push          (beat_push),
  .out_in_ready       (u_payload.out_in_ready),
  .state_q            (state_q)
);
