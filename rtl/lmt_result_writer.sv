// Result writer
//
// We trace the winning path back through the slot log, one entry a cycle, and note for every
// bit position which slot's message row holds that path's bit. The payload is then gathered
// eight bits a cycle: the payload-bit map gives the positions, the position table gives the
// slots, and the message rows give the bits, which we pack into 64-bit beats. A beat is only
// started when the output queue has room for it, so backpressure never loses a bit.
module lmt_result_writer
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024
) (
  input logic clk,
  input logic rst_n,

  input  logic       crc_rw_final_valid,
  output logic       rw_crc_final_ready,
  input  lmt_final_t crc_rw_final,
  input  lmt_prep_t  crc_rw_prep,

  // slot log, one entry per fork step
  output logic                      rw_psum_log_rd_en,
  output logic                      rw_psum_log_half,
  output logic          [CNT_W-1:0] rw_psum_log_addr,
  input  lmt_slot_log_t             psum_rw_log,
  input  logic          [CNT_W-1:0] psum_rw_log_count,

  // message rows, eight bits a read
  output logic                         rw_psum_row_rd_en,
  output logic                         rw_psum_row_half,
  output logic [LANES-1:0][SLOT_W-1:0] rw_psum_row_slot,
  output logic [LANES-1:0][ POS_W-1:0] rw_psum_row_pos,
  input  logic [LANES-1:0]             psum_rw_row_bits,

  // payload-bit map
  output logic                        rw_ctor_map_rd_en,
  output logic                        rw_ctor_map_half,
  output logic [  K_W-1:0]            rw_ctor_map_addr,
  input  logic [LANES-1:0][POS_W-1:0] ctor_rw_map_pos,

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

  localparam int N_MAX_LOG = $clog2(N_MAX);
  localparam int LANE_W = $clog2(LANES);
  localparam int BEAT_LANES_W = $clog2(RES_DATA_W / LANES);
  localparam int CHUNK_W = K_W - LANE_W;
  localparam int OUT_DEPTH = 2;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [1:0] {
    RW_IDLE,
    RW_TRACE,
    RW_GATHER,
    RW_FLUSH
  } rw_state_e;

  typedef struct packed {
    logic [RES_DATA_W-1:0] data;
    logic last;
  } rw_beat_t;

  // job registers
  rw_state_e state_q;
  lmt_res_hdr_t hdr_q;
  logic tbl_half_q;
  logic msg_half_q;
  logic zero_payload_q;
  logic [CHUNK_W-1:0] chunk_end_q;
  logic final_take;
  logic final_zero;
  logic [K_W-1:0] final_a_len;

  // traceback
  logic [CNT_W-1:0] log_addr_q;
  logic [CNT_W-1:0] log_issue_left_q;
  logic [CNT_W-1:0] log_arrive_left_q;
  logic log_issue;
  logic log_arrive_q;
  logic [SLOT_W-1:0] path_slot_q;
  logic [POS_W:0] seg_end_q;
  logic [N_MAX-1:0] seg_fill;
  logic [N_MAX-1:0][SLOT_W-1:0] pos_slot_q;
  logic trace_done;

  // gather pipeline: map read, slot lookup, row read, packing
  logic [CHUNK_W-1:0] issue_chunk_q;
  logic issue_active_q;
  logic gather_issue;
  logic beat_credit;
  logic map_valid_q;
  logic [CHUNK_W-1:0] map_chunk_q;
  logic [LANES-1:0] map_lane_valid;
  logic row_valid_q;
  logic [CHUNK_W-1:0] row_chunk_q;
  logic [LANES-1:0] row_lane_valid_q;
  logic bits_valid_q;
  logic [CHUNK_W-1:0] bits_chunk_q;
  logic [LANES-1:0] bits_lane_valid_q;
  logic [RES_DATA_W-1:0] beat_q;
  logic [RES_DATA_W-1:0] beat_next;
  logic beat_push;
  logic beat_last;
  logic [1:0] beats_open_q;

  // output queue
  rw_beat_t out_in;
  rw_beat_t out_head;
  logic out_in_ready;
  logic [OUT_CNT_W-1:0] out_count;
  logic unused_inputs;

  // acceptance of the next final choice
  assign rw_crc_final_ready = (state_q == RW_IDLE);
  assign final_take = crc_rw_final_valid && rw_crc_final_ready;
  assign final_zero = (crc_rw_final.status == RES_EARLY_TERM);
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
      tbl_half_q <= crc_rw_prep.tbl_half;
      msg_half_q <= crc_rw_prep.msg_half;
      zero_payload_q <= final_zero;
      // chunks of eight payload bits, at least one
      chunk_end_q <= (final_a_len == '0) ? '0 : CHUNK_W'((final_a_len - 1'b1) >> LANE_W);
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
            state_q <= (final_zero || psum_rw_log_count == '0) ? RW_GATHER : RW_TRACE;
          end
        end
        RW_TRACE: begin
          if (trace_done) begin
            state_q <= RW_GATHER;
          end
        end
        RW_GATHER: begin
          if (beat_push && beat_last) begin
            state_q <= RW_FLUSH;
          end
        end
        RW_FLUSH: begin
          if (out_count == '0) begin
            state_q <= RW_IDLE;
          end
        end
        default: begin
          state_q <= RW_IDLE;
        end
      endcase
    end
  end

  // slot log reads, last entry first
  assign rw_psum_log_half = (state_q == RW_IDLE) ? crc_rw_prep.msg_half : msg_half_q;
  assign log_issue = (state_q == RW_TRACE) && (log_issue_left_q != '0);
  assign rw_psum_log_rd_en = log_issue;
  assign rw_psum_log_addr = log_addr_q;
  assign trace_done = log_arrive_q && (log_arrive_left_q == CNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_issue_left_q <= '0;
      log_arrive_left_q <= '0;
      log_arrive_q <= 1'b0;
    end else begin
      log_arrive_q <= log_issue;
      if (final_take) begin
        log_issue_left_q  <= final_zero ? '0 : psum_rw_log_count;
        log_arrive_left_q <= final_zero ? '0 : psum_rw_log_count;
      end else begin
        if (log_issue) begin
          log_issue_left_q <= log_issue_left_q - 1'b1;
        end
        if (log_arrive_q) begin
          log_arrive_left_q <= log_arrive_left_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (final_take) begin
      log_addr_q <= psum_rw_log_count - 1'b1;
    end else if (log_issue) begin
      log_addr_q <= log_addr_q - 1'b1;
    end
  end

  // Entry j covers the positions from its first bit up to the previous
  // entry's first bit, in the slot the path held after step j. We fill the
  // whole range in one cycle, so the traceback costs one cycle an entry.
  always_comb begin
    for (int pos = 0; pos < N_MAX; pos++) begin
      seg_fill[pos] = log_arrive_q && ((POS_W + 1)'(pos) >= (POS_W + 1)'(psum_rw_log.first_bit))
                      && ((POS_W + 1)'(pos) < seg_end_q);
    end
  end

  always_ff @(posedge clk) begin
    if (final_take) begin
      path_slot_q <= crc_rw_final.winner;
      seg_end_q   <= (POS_W + 1)'(N_MAX);
    end else if (log_arrive_q) begin
      path_slot_q <= psum_rw_log.parent[path_slot_q];
      seg_end_q   <= (POS_W + 1)'(psum_rw_log.first_bit);
    end
    for (int pos = 0; pos < N_MAX; pos++) begin
      if (seg_fill[pos]) begin
        pos_slot_q[pos] <= path_slot_q;
      end
    end
  end

  // gather: issue one chunk of eight payload bits a cycle
  assign beat_credit = (OUT_CNT_W + 1)'(out_count) + (OUT_CNT_W + 1)'(beats_open_q)
                       < (OUT_CNT_W + 1)'(OUT_DEPTH);
  assign gather_issue = (state_q == RW_GATHER) && issue_active_q
                        && ((issue_chunk_q[BEAT_LANES_W-1:0] != '0) || beat_credit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_chunk_q  <= '0;
    end else if (final_take) begin
      issue_active_q <= 1'b1;
      issue_chunk_q  <= '0;
    end else if (gather_issue) begin
      issue_active_q <= (issue_chunk_q != chunk_end_q);
      issue_chunk_q  <= issue_chunk_q + 1'b1;
    end
  end

  assign rw_ctor_map_rd_en = gather_issue && !zero_payload_q;
  assign rw_ctor_map_half  = tbl_half_q;
  assign rw_ctor_map_addr  = {issue_chunk_q, LANE_W'(0)};

  // map data: look up the slot of every position
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      map_lane_valid[lane] = !zero_payload_q && ({map_chunk_q, LANE_W'(lane)} < hdr_q.a_len);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q  <= 1'b0;
      row_valid_q  <= 1'b0;
      bits_valid_q <= 1'b0;
    end else begin
      map_valid_q  <= gather_issue;
      row_valid_q  <= map_valid_q;
      bits_valid_q <= row_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (gather_issue) begin
      map_chunk_q <= issue_chunk_q;
    end
    if (map_valid_q) begin
      row_chunk_q <= map_chunk_q;
      row_lane_valid_q <= map_lane_valid;
      for (int lane = 0; lane < LANES; lane++) begin
        rw_psum_row_pos[lane]  <= ctor_rw_map_pos[lane];
        rw_psum_row_slot[lane] <= pos_slot_q[ctor_rw_map_pos[lane][N_MAX_LOG-1:0]];
      end
    end
    if (row_valid_q) begin
      bits_chunk_q <= row_chunk_q;
      bits_lane_valid_q <= row_lane_valid_q;
    end
  end

  assign rw_psum_row_rd_en = row_valid_q && (row_lane_valid_q != '0);
  assign rw_psum_row_half = msg_half_q;

  // pack eight bits a cycle into the beat
  assign beat_push = bits_valid_q && ((bits_chunk_q[BEAT_LANES_W-1:0] == '1)
                                      || (bits_chunk_q == chunk_end_q));
  assign beat_last = bits_valid_q && (bits_chunk_q == chunk_end_q);

  always_comb begin
    beat_next = (bits_chunk_q[BEAT_LANES_W-1:0] == '0) ? '0 : beat_q;
    beat_next[LANES*bits_chunk_q[BEAT_LANES_W-1:0]+:LANES] = psum_rw_row_bits & bits_lane_valid_q;
  end

  always_ff @(posedge clk) begin
    if (bits_valid_q) begin
      beat_q <= beat_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_open_q <= '0;
    end else begin
      beats_open_q <= beats_open_q
                      + ((gather_issue && issue_chunk_q[BEAT_LANES_W-1:0] == '0) ? 2'd1 : 2'd0)
                      - (beat_push ? 2'd1 : 2'd0);
    end
  end

  // releases: the map after its last read returns, the rows and log after theirs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_ctor_tbl_release <= 1'b0;
      rw_psum_msg_release <= 1'b0;
    end else begin
      rw_ctor_tbl_release <= (final_take && final_zero)
                             || (map_valid_q && !zero_payload_q && map_chunk_q == chunk_end_q);
      rw_psum_msg_release <= (final_take && final_zero)
                             || (bits_valid_q && !zero_payload_q && bits_chunk_q == chunk_end_q);
    end
  end

  always_ff @(posedge clk) begin
    if (final_take) begin
      rw_ctor_tbl_release_half <= crc_rw_prep.tbl_half;
      rw_psum_msg_release_half <= crc_rw_prep.msg_half;
    end
  end

  // beats out; the header holds for the whole record
  assign out_in = '{data: beat_next, last: beat_last};

  lmt_fifo #(
    .WIDTH($bits(rw_beat_t)),
    .DEPTH(OUT_DEPTH)
  ) u_beat_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (beat_push),
    .in_ready (out_in_ready),
    .in_data  (out_in),
    .out_valid(core_fe_res_valid),
    .out_ready(fe_core_res_ready),
    .out_data (out_head),
    .count    (out_count)
  );

  assign core_fe_res_hdr = hdr_q;
  assign core_fe_res_data = out_head.data;
  assign core_fe_res_last = out_head.last;
  assign unused_inputs = ^{out_in_ready, crc_rw_prep.ch_half};

endmodule
