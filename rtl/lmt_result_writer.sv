// Result writer
//
// We take the CRC unit's final choice, hold the job's header and halves, and step the
// job through assembly and emission. lmt_rw_trace traces the winning path back through
// the slot log into a winner row, lmt_rw_compact compacts that row by the frozen map
// into rank order, and lmt_rw_payload turns the ranks into the payload and its beats.
module lmt_result_writer
  import lmt_pkg::*;
#(
  parameter  int N_MAX   = 1024,
  parameter  bit CRC_ILV = 1'b0,
  localparam int BLOCK_W = POS_W - $clog2(LEAF_MAX)
) (
  input logic clk,
  input logic rst_n,

  input  logic       crc_rw_final_valid,
  output logic       rw_crc_final_ready,
  input  lmt_final_t crc_rw_final,
  input  lmt_prep_t  crc_rw_prep,

  // slot log, an even and an odd entry a read
  output logic                      rw_psum_log_rd_en,
  output logic                      rw_psum_log_half,
  output logic          [CNT_W-2:0] rw_psum_log_addr,
  input  lmt_slot_log_t [      1:0] psum_rw_log,
  input  logic          [CNT_W-1:0] psum_rw_log_count,

  // message rows, two blocks of 32 bits a read
  output logic                     rw_psum_blk_rd_en,
  output logic                     rw_psum_blk_half,
  output logic [1:0][  SLOT_W-1:0] rw_psum_blk_slot,
  output logic [1:0][ BLOCK_W-1:0] rw_psum_blk_index,
  input  logic [1:0][LEAF_MAX-1:0] psum_rw_blk_bits,

  // frozen map of the job
  output logic               rw_ctor_frz_rd_en,
  output logic               rw_ctor_frz_half,
  output logic [N_LOG_W-1:0] rw_ctor_frz_addr,
  input  logic [       63:0] ctor_rw_frz_data,

  // payload index by rank
  output logic                            rw_cols_pay_rd_en,
  output logic [  K_W-1:0]                rw_cols_pay_addr,
  input  logic [LANES-1:0][PAY_IDX_W-1:0] cols_rw_pay,
  output logic                            rw_cols_release,

  // releases
  output logic rw_ctor_tbl_release,
  output logic rw_ctor_tbl_release_half,
  output logic rw_psum_msg_release,
  output logic rw_psum_msg_release_half,

  // result records
  output logic                          core_fe_res_valid,
  input  logic                          fe_core_res_ready,
  output lmt_res_hdr_t                  core_fe_res_hdr,
  output logic         [RES_DATA_W-1:0] core_fe_res_data,
  output logic                          core_fe_res_last
);

  typedef enum logic [1:0] {
    RW_IDLE,
    RW_ASSEMBLE,
    RW_EMIT,
    RW_FLUSH
  } rw_state_e;

  // job registers
  rw_state_e state_q;
  lmt_res_hdr_t hdr_q;
  logic tbl_half_q;
  logic msg_half_q;
  logic final_take;
  logic final_zero;
  logic final_trace;
  logic [K_W-1:0] final_a_len;
  logic [K_W-1:0] rank_limit;
  logic unused_inputs;

  // between the parts
  logic [N_MAX-1:0] trace_row;
  logic copy_valid;
  logic copy_last;
  logic [POS_W-1:0] copy_first_bit;
  logic trace_done;
  logic ranks_valid;
  lmt_rw_ranks_t ranks;
  logic [K_W-1:0] rank_top;
  logic frz_idle;
  logic state_assemble;
  logic state_emit;
  logic assembled;
  logic beat_push;
  logic beat_last;
  logic out_empty;

  // acceptance of the next final choice
  assign rw_crc_final_ready = (state_q == RW_IDLE);
  assign final_take = crc_rw_final_valid && rw_crc_final_ready;
  assign final_zero = (crc_rw_final.status == RES_EARLY_TERM);
  assign final_trace = !final_zero && (psum_rw_log_count != '0);
  assign final_a_len = crc_rw_prep.code.a_len;

  always_ff @(posedge clk) begin
    if (final_take) begin
      hdr_q.id <= crc_rw_prep.job.id;
      hdr_q.tag <= crc_rw_prep.job.tag;
      hdr_q.cand <= crc_rw_prep.job.cand;
      hdr_q.k <= crc_rw_prep.job.k;
      hdr_q.a_len <= final_a_len;
      hdr_q.status <= crc_rw_final.status;
      hdr_q.pm_gap <= crc_rw_final.pm_gap;
      hdr_q.cycles <= crc_rw_final.cycles;
      hdr_q.attempt <= crc_rw_final.attempt;
    end
  end

  // halves of the job being written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_half_q <= 1'b0;
      msg_half_q <= 1'b0;
    end else if (final_take) begin
      tbl_half_q <= crc_rw_prep.tbl_half;
      msg_half_q <= crc_rw_prep.msg_half;
    end
  end

  // state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RW_IDLE;
    end else begin
      case (state_q)
        RW_IDLE: begin
          if (final_take) begin
            state_q <= RW_ASSEMBLE;
          end
        end
        RW_ASSEMBLE: begin
          if (assembled && trace_done) begin
            state_q <= (beat_push && beat_last) ? RW_FLUSH : RW_EMIT;
          end
        end
        RW_EMIT: begin
          if (beat_push && beat_last) begin
            state_q <= RW_FLUSH;
          end
        end
        RW_FLUSH: begin
          if (out_empty && frz_idle) begin
            state_q <= RW_IDLE;
          end
        end
        default: begin
          state_q <= RW_IDLE;
        end
      endcase
    end
  end

  assign state_assemble = (state_q == RW_ASSEMBLE);
  assign state_emit = (state_q == RW_EMIT);

  // table and row halves
  assign rw_psum_log_half = (state_q == RW_IDLE) ? crc_rw_prep.msg_half : msg_half_q;
  assign rw_psum_blk_half = msg_half_q;
  assign rw_ctor_frz_half = tbl_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_ctor_tbl_release_half <= 1'b0;
      rw_psum_msg_release_half <= 1'b0;
    end else if (final_take) begin
      rw_ctor_tbl_release_half <= crc_rw_prep.tbl_half;
      rw_psum_msg_release_half <= crc_rw_prep.msg_half;
    end
  end

  // traceback
  lmt_rw_trace #(
    .N_MAX(N_MAX)
  ) u_trace (
    .clk                (clk),
    .rst_n              (rst_n),
    .final_take         (final_take),
    .final_trace        (final_trace),
    .final_winner       (crc_rw_final.winner),
    .rw_psum_log_rd_en  (rw_psum_log_rd_en),
    .rw_psum_log_addr   (rw_psum_log_addr),
    .psum_rw_log        (psum_rw_log),
    .psum_rw_log_count  (psum_rw_log_count),
    .rw_psum_blk_rd_en  (rw_psum_blk_rd_en),
    .rw_psum_blk_slot   (rw_psum_blk_slot),
    .rw_psum_blk_index  (rw_psum_blk_index),
    .psum_rw_blk_bits   (psum_rw_blk_bits),
    .rw_psum_msg_release(rw_psum_msg_release),
    .trace_row          (trace_row),
    .copy_valid         (copy_valid),
    .copy_last          (copy_last),
    .copy_first_bit     (copy_first_bit),
    .trace_done         (trace_done)
  );

  // compaction
  assign rank_limit = CRC_ILV ? hdr_q.k : hdr_q.a_len;

  lmt_rw_compact #(
    .N_MAX(N_MAX)
  ) u_compact (
    .clk                (clk),
    .rst_n              (rst_n),
    .final_take         (final_take),
    .final_zero         (final_zero),
    .final_trace        (final_trace),
    .final_n_log2       (crc_rw_prep.code.n_log2),
    .final_k            (crc_rw_prep.job.k),
    .rank_limit         (rank_limit),
    .trace_row          (trace_row),
    .copy_valid         (copy_valid),
    .copy_last          (copy_last),
    .copy_first_bit     (copy_first_bit),
    .rw_ctor_frz_rd_en  (rw_ctor_frz_rd_en),
    .rw_ctor_frz_addr   (rw_ctor_frz_addr),
    .ctor_rw_frz_data   (ctor_rw_frz_data),
    .rw_ctor_tbl_release(rw_ctor_tbl_release),
    .ranks_valid        (ranks_valid),
    .ranks              (ranks),
    .rank_top           (rank_top),
    .frz_idle           (frz_idle)
  );

  // payload and beats
  lmt_rw_payload #(
    .N_MAX  (N_MAX),
    .CRC_ILV(CRC_ILV)
  ) u_payload (
    .clk              (clk),
    .rst_n            (rst_n),
    .final_take       (final_take),
    .final_zero       (final_zero),
    .final_k          (crc_rw_prep.job.k),
    .final_a_len      (final_a_len),
    .job_a_len        (hdr_q.a_len),
    .ranks_valid      (ranks_valid),
    .ranks            (ranks),
    .rank_top         (rank_top),
    .rw_cols_pay_rd_en(rw_cols_pay_rd_en),
    .rw_cols_pay_addr (rw_cols_pay_addr),
    .cols_rw_pay      (cols_rw_pay),
    .rw_cols_release  (rw_cols_release),
    .trace_done       (trace_done),
    .state_assemble   (state_assemble),
    .state_emit       (state_emit),
    .assembled        (assembled),
    .beat_push        (beat_push),
    .beat_last        (beat_last),
    .out_empty        (out_empty),
    .core_fe_res_valid(core_fe_res_valid),
    .fe_core_res_ready(fe_core_res_ready),
    .core_fe_res_data (core_fe_res_data),
    .core_fe_res_last (core_fe_res_last)
  );

  // the header holds for the whole record
  assign core_fe_res_hdr = hdr_q;
  assign unused_inputs   = crc_rw_prep.ch_half;

endmodule
