// Result writer rank buffer and payload
//
// We write each compacted piece into the rank buffer at its ranks. Without the CRC
// interleaver the first A ranks are the payload. With it, the payload indices of each
// group of eight ranks are read from the column table and the group is scattered to them
// once it is complete. The payload leaves as 64-bit beats through a queue, and a beat is
// pushed only when the queue has room, so backpressure never loses a bit.
module lmt_rw_payload
  import lmt_pkg::*;
#(
  parameter int N_MAX   = 1024,
  parameter bit CRC_ILV = 1'b0
) (
  input logic clk,
  input logic rst_n,

  // job start and the job's header fields
  input logic           final_take,
  input logic           final_zero,
  input logic [K_W-1:0] final_k,
  input logic [K_W-1:0] final_a_len,
  input logic [K_W-1:0] job_a_len,

  // compacted pieces
  input logic                    ranks_valid,
  input lmt_rw_ranks_t           ranks,
  input logic          [K_W-1:0] rank_top,

  // payload index by rank
  output logic                            rw_cols_pay_rd_en,
  output logic [  K_W-1:0]                rw_cols_pay_addr,
  input  logic [LANES-1:0][PAY_IDX_W-1:0] cols_rw_pay,
  output logic                            rw_cols_release,

  // beat control by the writer's state
  input  logic trace_done,
  input  logic state_assemble,
  input  logic state_emit,
  output logic assembled,
  output logic beat_push,
  output logic beat_last,
  output logic out_empty,

  // result beats
  output logic                  core_fe_res_valid,
  input  logic                  fe_core_res_ready,
  output logic [RES_DATA_W-1:0] core_fe_res_data,
  output logic                  core_fe_res_last
);

  localparam int LANE_W = $clog2(LANES);
  localparam int WORD_BITS = 64;
  localparam int WORD_LOG = $clog2(WORD_BITS);
  localparam int GROUP_W = K_W - LANE_W;
  localparam int RANK_WORD_W = K_W - WORD_LOG + 1;
  localparam int OUT_DEPTH = 2;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // The payload buffer holds the longest payload of the variant: lmt_ul runs with
  // N_MAX = 1024 and lmt_dl with 512 and the interleaved CRC. Ranks are kept up to
  // A on the uplink and up to K with the interleaver, whose CRC bits sit among the
  // payload bits.
  localparam int A_LIMIT = (CRC_ILV || (N_MAX <= 512)) ? A_MAX_DL : A_MAX_UL;
  localparam int BEATS = (A_LIMIT + RES_DATA_W - 1) / RES_DATA_W;
  localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int PAY_W = BEATS * RES_DATA_W;
  localparam int RANK_LIMIT = CRC_ILV ? K_MAX_DL : A_LIMIT;
  localparam int RANK_WORDS = (RANK_LIMIT + WORD_BITS - 1) / WORD_BITS;
  localparam int RANK_W = RANK_WORDS * WORD_BITS;

  typedef struct packed {
    logic [RES_DATA_W-1:0] data;
    logic last;
  } rw_beat_t;

  // rank buffer
  logic [RANK_W-1:0] rank_q;
  logic [RANK_WORDS-1:0][WORD_BITS-1:0] rank_write;
  logic cmp_done_q;
  logic cmp_last;

  // payload
  logic [PAY_W-1:0] payload_next;
  logic pay_done_q;
  logic pay_last;

  // emit
  logic [BEAT_W-1:0] beat_end_q;
  logic [BEAT_W-1:0] beat_q;

  // output queue
  rw_beat_t out_in;
  rw_beat_t out_head;
  logic out_in_ready;
  logic [OUT_CNT_W-1:0] out_count;

  // The ranks of a word span at most two words of the rank buffer. We rotate the
  // compacted bits to the base rank and mask each of the two words.
  always_comb begin
    logic [  WORD_BITS-1:0] rotated;
    logic [RANK_WORD_W-1:0] low_word;
    logic [RANK_WORD_W-1:0] top_word;
    logic [  WORD_BITS-1:0] low_mask;
    logic [  WORD_BITS-1:0] high_mask;
    rotated = (ranks.bits << ranks.base[WORD_LOG-1:0])
              | (ranks.bits >> ((WORD_LOG + 1)'(WORD_BITS) - (WORD_LOG + 1)'(ranks.base[WORD_LOG-1:0])));
    low_word = RANK_WORD_W'(ranks.base >> WORD_LOG);
    top_word = RANK_WORD_W'(ranks.top >> WORD_LOG);
    low_mask = {WORD_BITS{1'b1}} << ranks.base[WORD_LOG-1:0];
    high_mask = '0;
    if (top_word == low_word) begin
      low_mask = low_mask & ~({WORD_BITS{1'b1}} << ranks.top[WORD_LOG-1:0]);
    end else if (top_word < low_word) begin
      low_mask = '0;
    end else if (top_word == low_word + 1'b1) begin
      high_mask = ~({WORD_BITS{1'b1}} << ranks.top[WORD_LOG-1:0]);
    end
    for (int w = 0; w < RANK_WORDS; w++) begin
      rank_write[w] = '0;
      if (ranks_valid && (low_word == RANK_WORD_W'(w))) begin
        rank_write[w] = rotated & low_mask;
      end
      if (ranks_valid && (low_word + 1'b1 == RANK_WORD_W'(w))) begin
        rank_write[w] = rotated & high_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (final_take) begin
      rank_q <= '0;
    end else begin
      rank_q <= rank_q | rank_write;
    end
  end

  assign cmp_last = ranks_valid && ranks.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_done_q <= 1'b0;
      pay_done_q <= 1'b0;
    end else if (final_take) begin
      cmp_done_q <= final_zero;
      pay_done_q <= final_zero;
    end else begin
      if (cmp_last) begin
        cmp_done_q <= 1'b1;
      end
      if (pay_last) begin
        pay_done_q <= 1'b1;
      end
    end
  end

  // The first beat may leave in the cycle of the last payload write, with that write.
  assign assembled = (cmp_done_q || cmp_last) && (pay_done_q || pay_last);

  if (CRC_ILV) begin : g_scatter
    logic pay_active_q;
    logic [GROUP_W-1:0] pay_group_q;
    logic pay_issue;
    logic pay_valid_q;
    logic pay_held_q;
    logic [GROUP_W-1:0] scatter_group_q;
    logic [LANES-1:0][PAY_IDX_W-1:0] held_index_q;
    logic [LANES-1:0][PAY_IDX_W-1:0] scatter_index;
    logic scatter;
    logic [RANK_W-1:0] rank_now;
    logic [LANES-1:0] group_bits;
    logic [LANES-1:0] lane_keep;
    logic [PAY_W-1:0] pay_hit;
    logic [PAY_W-1:0] payload_q;

    // Payload indices of a group of eight ranks are read from the top group down, one
    // group ahead, and held until the group's ranks are written. The scatter takes
    // the ranks being written in the same cycle.
    assign scatter_index = pay_valid_q ? cols_rw_pay : held_index_q;
    assign scatter = (pay_valid_q || pay_held_q) && (rank_top <= {scatter_group_q, LANE_W'(0)});
    assign pay_issue = pay_active_q && (!(pay_valid_q || pay_held_q) || scatter);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pay_active_q <= 1'b0;
        pay_group_q  <= '0;
        pay_valid_q  <= 1'b0;
        pay_held_q   <= 1'b0;
      end else begin
        pay_valid_q <= pay_issue;
        pay_held_q  <= (pay_valid_q || pay_held_q) && !scatter;
        if (final_take) begin
          pay_active_q <= !final_zero;
          pay_group_q  <= GROUP_W'((final_k - 1'b1) >> LANE_W);
        end else if (pay_issue) begin
          pay_active_q <= (pay_group_q != '0);
          pay_group_q  <= pay_group_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (pay_issue) begin
        scatter_group_q <= pay_group_q;
      end
      if (pay_valid_q) begin
        held_index_q <= cols_rw_pay;
      end
    end

    assign rw_cols_pay_rd_en = pay_issue;
    assign rw_cols_pay_addr  = {pay_group_q, LANE_W'(0)};

    // Every payload index comes once in the first K ranks, and indices of A and up
    // are CRC bits. Lanes past K read don't-care indices, but their rank bits are zero,
    // so they set no payload bit.
    always_comb begin
      rank_now   = rank_q | rank_write;
      group_bits = rank_now[scatter_group_q*LANES+:LANES];
      for (int lane = 0; lane < LANES; lane++) begin
        lane_keep[lane] = scatter && group_bits[lane] && (K_W'(scatter_index[lane]) < job_a_len);
      end
      pay_hit = '0;
      for (int i = 0; i < A_LIMIT; i++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_keep[lane] && (K_W'(scatter_index[lane]) == K_W'(i))) begin
            pay_hit[i] = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (final_take) begin
        payload_q <= '0;
      end else begin
        payload_q <= payload_q | pay_hit;
      end
    end

    assign payload_next = payload_q | pay_hit;
    assign pay_last = scatter && (scatter_group_q == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rw_cols_release <= 1'b0;
      end else begin
        rw_cols_release <= (final_take && final_zero) || pay_last;
      end
    end
  end else begin : g_ranks
    logic unused_pay;

    // the first A ranks are the payload
    assign payload_next = rank_q | rank_write;
    assign pay_last = cmp_last;
    assign rw_cols_pay_rd_en = 1'b0;
    assign rw_cols_pay_addr = '0;
    assign rw_cols_release = 1'b0;
    assign unused_pay = ^{cols_rw_pay, final_k, job_a_len, rank_top};
  end

  // beats of 64 payload bits, at least one
  always_ff @(posedge clk) begin
    if (final_take) begin
      beat_end_q <= (final_a_len == '0) ? '0 : BEAT_W'((final_a_len - 1'b1) >> $clog2(RES_DATA_W));
    end
  end

  // beats in order once the payload is complete
  assign beat_push = out_in_ready && (state_emit || (state_assemble && assembled && trace_done));
  assign beat_last = (beat_q == beat_end_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (final_take) begin
      beat_q <= '0;
    end else if (beat_push) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // beats out
  assign out_in = '{data: payload_next[beat_q*RES_DATA_W+:RES_DATA_W], last: beat_last};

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

  assign out_empty = (out_count == '0);
  assign core_fe_res_data = out_head.data;
  // The beat entries have no reset, so last is forced low while no beat is valid.
  assign core_fe_res_last = core_fe_res_valid && out_head.last;

endmodule
