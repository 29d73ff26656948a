// Result writer
//
// We trace the winning path back through the slot log, two entries a cycle, and copy each
// forking leaf's block of message bits from the slot the path held after that leaf into one
// row for the winner. Beside the traceback we read the job's frozen map from the top word
// down and compact the row's information bits into rank order, a piece of a word each time
// the traceback has passed more of them. Without the CRC interleaver the first A ranks are
// the payload. With it, each group of eight ranks is scattered to its payload indices once
// the group is complete. The payload leaves as 64-bit beats, and a beat is pushed only when
// the output queue has room, so backpressure never loses a bit.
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

  localparam int LANE_W = $clog2(LANES);
  localparam int BLOCK_LOG = $clog2(LEAF_MAX);
  localparam int BLOCKS = N_MAX / LEAF_MAX;
  localparam int PAIR_W = CNT_W - 1;
  localparam int END_W = POS_W + 1;
  localparam int WORD_BITS = 64;
  localparam int WORD_LOG = $clog2(WORD_BITS);
  localparam int WORDS = N_MAX / WORD_BITS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int GROUP_W = K_W - LANE_W;
  localparam int RANK_WORD_W = K_W - WORD_LOG + 1;
  localparam int FRZ_DEPTH = 2;
  localparam int FRZ_CNT_W = $clog2(FRZ_DEPTH + 1);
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

  typedef enum logic [1:0] {
    RW_IDLE,
    RW_ASSEMBLE,
    RW_EMIT,
    RW_FLUSH
  } rw_state_e;

  typedef struct packed {
    logic [RES_DATA_W-1:0] data;
    logic last;
  } rw_beat_t;

  // one traced entry: the slot whose row holds the leaf, its first bit and the
  // end of the positions it owns
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    logic [POS_W-1:0] first_bit;
    logic [END_W-1:0] end_bit;
  } rw_entry_t;

  // information bits of a frozen-map word
  typedef struct packed {
    logic [WORD_W-1:0] word;
    logic [WORD_BITS-1:0] info;
  } rw_frz_t;

  // compacted word on its way into the rank buffer, ranks base up to top - 1
  typedef struct packed {
    logic last;
    logic [WORD_BITS-1:0] bits;
    logic [K_W-1:0] base;
    logic [K_W-1:0] top;
  } rw_ranks_t;

  // job registers
  rw_state_e state_q;
  lmt_res_hdr_t hdr_q;
  logic tbl_half_q;
  logic msg_half_q;
  logic [BEAT_W-1:0] beat_end_q;
  logic [WORD_LOG-1:0] last_bit_q;
  logic final_take;
  logic final_zero;
  logic [K_W-1:0] final_a_len;
  logic [CNT_W-1:0] final_count;
  logic final_trace;
  logic [POS_W-1:0] final_last_pos;

  // traceback
  logic [PAIR_W-1:0] pair_addr_q;
  logic [PAIR_W:0] pair_left_q;
  logic pair_issue;
  logic pair_first_q;
  logic odd_top_q;
  logic log_arrive_q;
  logic log_arrive_first_q;
  logic log_arrive_last_q;
  logic [SLOT_W-1:0] path_slot_q;
  logic [END_W-1:0] path_end_q;
  rw_entry_t [1:0] arrive_entry;
  logic [SLOT_W-1:0] arrive_slot;
  rw_entry_t [1:0] read_entry_q;
  logic read_valid_q;
  logic read_last_q;
  rw_entry_t [1:0] copy_entry_q;
  logic copy_valid_q;
  logic copy_last_q;
  logic [N_MAX-1:0] path_row_q;
  logic [END_W-1:0] frontier_q;
  logic trace_done_q;

  // frozen-map reads
  logic frz_active_q;
  logic frz_held_q;
  logic frz_idle;
  logic [WORD_W-1:0] frz_word_q;
  logic frz_issue;
  logic frz_valid_q;
  logic [WORD_W-1:0] frz_read_word_q;
  logic [WORD_BITS-1:0] frz_word_mask;
  rw_frz_t frz_in;
  rw_frz_t frz_head;
  logic frz_head_valid;
  logic frz_pop;
  logic frz_in_ready;
  logic [FRZ_CNT_W-1:0] frz_count;

  // compaction
  logic [WORD_BITS-1:0] cmp_row;
  logic [WORD_BITS-1:0] cmp_bits;
  logic [WORD_LOG:0] cmp_count;
  logic [WORD_LOG:0] cmp_from;
  logic [WORD_LOG:0] cut_q;
  logic [WORD_BITS-1:0] cmp_keep;
  logic [WORD_BITS-1:0] cmp_below;
  logic cmp_fire;
  logic [K_W-1:0] cmp_base;
  logic cmp_end;
  logic [K_W-1:0] rank_limit;
  logic [K_W-1:0] rank_top_q;
  rw_ranks_t ranks_q;
  logic ranks_valid_q;
  logic [RANK_W-1:0] rank_q;
  logic [RANK_WORDS-1:0][WORD_BITS-1:0] rank_write;
  logic cmp_done_q;
  logic cmp_last;

  // payload
  logic [PAY_W-1:0] payload_next;
  logic pay_done_q;
  logic pay_last;
  logic assembled;

  // emit
  logic [BEAT_W-1:0] beat_q;
  logic beat_push;
  logic beat_last;

  // output queue
  rw_beat_t out_in;
  rw_beat_t out_head;
  logic out_in_ready;
  logic [OUT_CNT_W-1:0] out_count;
  logic unused_inputs;

  // Information bits of a word, moved to the bottom in position order. Groups are
  // merged in pairs, level by level: the upper group's bits go on top of the lower
  // group's information bits. The count is the word's number of information bits.
  function automatic logic [WORD_LOG+WORD_BITS:0] compact_word(input logic [WORD_BITS-1:0] bits,
                                                               input logic [WORD_BITS-1:0] keep);
    logic [WORD_BITS-1:0] value;
    logic [WORD_BITS-1:0][WORD_LOG:0] count;
    value = bits & keep;
    for (int b = 0; b < WORD_BITS; b++) begin
      count[b] = (WORD_LOG + 1)'(keep[b]);
    end
    for (int level = 0; level < WORD_LOG; level++) begin
      for (int group = 0; group < (WORD_BITS >> (level + 1)); group++) begin
        logic [WORD_BITS-1:0] half_mask;
        logic [WORD_BITS-1:0] group_mask;
        logic [WORD_BITS-1:0] upper;
        int low;
        int high;
        low = group << (level + 1);
        high = low + (1 << level);
        half_mask = ~({WORD_BITS{1'b1}} << (1 << level));
        group_mask = ~({WORD_BITS{1'b1}} << (2 << level));
        upper = (value >> high) & half_mask;
        value = (value & ~(half_mask << high)) | (((upper << count[low]) & group_mask) << low);
        count[low] = count[low] + count[high];
      end
    end
    return {count[0], value};
  endfunction

  // acceptance of the next final choice
  assign rw_crc_final_ready = (state_q == RW_IDLE);
  assign final_take = crc_rw_final_valid && rw_crc_final_ready;
  assign final_zero = (crc_rw_final.status == RES_EARLY_TERM);
  assign final_a_len = crc_rw_prep.code.a_len;
  assign final_count = psum_rw_log_count;
  assign final_trace = !final_zero && (final_count != '0);
  assign final_last_pos = ~({POS_W{1'b1}} << crc_rw_prep.code.n_log2);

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
      // beats of 64 payload bits, at least one
      beat_end_q <= (final_a_len == '0) ? '0 : BEAT_W'((final_a_len - 1'b1) >> $clog2(RES_DATA_W));
      last_bit_q <= final_last_pos[WORD_LOG-1:0];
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
          if (assembled && trace_done_q) begin
            state_q <= (beat_push && beat_last) ? RW_FLUSH : RW_EMIT;
          end
        end
        RW_EMIT: begin
          if (beat_push && beat_last) begin
            state_q <= RW_FLUSH;
          end
        end
        RW_FLUSH: begin
          if ((out_count == '0) && frz_idle) begin
            state_q <= RW_IDLE;
          end
        end
        default: begin
          state_q <= RW_IDLE;
        end
      endcase
    end
  end

  // slot log reads, top pair first; an odd count leaves the top pair's odd entry unused
  assign rw_psum_log_half = (state_q == RW_IDLE) ? crc_rw_prep.msg_half : msg_half_q;
  assign pair_issue = (pair_left_q != '0);
  assign rw_psum_log_rd_en = pair_issue;
  assign rw_psum_log_addr = pair_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_left_q  <= '0;
      log_arrive_q <= 1'b0;
    end else begin
      log_arrive_q <= pair_issue;
      if (final_take) begin
        pair_left_q <= final_trace ? (PAIR_W + 1)'((final_count + 1'b1) >> 1) : '0;
      end else if (pair_issue) begin
        pair_left_q <= pair_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (final_take) begin
      pair_addr_q  <= PAIR_W'((final_count - 1'b1) >> 1);
      pair_first_q <= 1'b1;
      odd_top_q    <= final_count[0];
    end else if (pair_issue) begin
      pair_addr_q  <= pair_addr_q - 1'b1;
      pair_first_q <= 1'b0;
    end
    if (pair_issue) begin
      log_arrive_first_q <= pair_first_q;
      log_arrive_last_q  <= (pair_left_q == (PAIR_W + 1)'(1));
    end
  end

  // Walk the pair, odd entry first: it owns the positions up to the entry traced
  // before it, and its parent map gives the slot for the even entry.
  always_comb begin
    arrive_entry[1].valid = !(log_arrive_first_q && odd_top_q);
    arrive_entry[1].slot = path_slot_q;
    arrive_entry[1].first_bit = psum_rw_log[1].first_bit;
    arrive_entry[1].end_bit = path_end_q;
    arrive_slot = arrive_entry[1].valid ? psum_rw_log[1].parent[path_slot_q] : path_slot_q;
    arrive_entry[0].valid = 1'b1;
    arrive_entry[0].slot = arrive_slot;
    arrive_entry[0].first_bit = psum_rw_log[0].first_bit;
    arrive_entry[0].end_bit = arrive_entry[1].valid ? END_W'(psum_rw_log[1].first_bit) : path_end_q;
  end

  always_ff @(posedge clk) begin
    if (final_take) begin
      path_slot_q <= crc_rw_final.winner;
      path_end_q  <= END_W'(N_MAX);
    end else if (log_arrive_q) begin
      path_slot_q <= psum_rw_log[0].parent[arrive_slot];
      path_end_q  <= END_W'(psum_rw_log[0].first_bit);
    end
  end

  // message blocks of the traced entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      copy_valid_q <= 1'b0;
    end else begin
      read_valid_q <= log_arrive_q;
      copy_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (log_arrive_q) begin
      read_entry_q <= arrive_entry;
      read_last_q  <= log_arrive_last_q;
    end
    if (read_valid_q) begin
      copy_entry_q <= read_entry_q;
      copy_last_q  <= read_last_q;
    end
  end

  assign rw_psum_blk_rd_en = read_valid_q;
  assign rw_psum_blk_half  = msg_half_q;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      rw_psum_blk_slot[r]  = read_entry_q[r].slot;
      rw_psum_blk_index[r] = read_entry_q[r].first_bit[POS_W-1:BLOCK_LOG];
    end
  end

  // An entry owns its leaf's block from its first bit up to the first bit of the
  // entry after it. The rest of the block belongs to later leaves, which the
  // traceback has already copied.
  logic [1:0][LEAF_MAX-1:0] copy_mask;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      logic [LEAF_MAX-1:0] low;
      logic [LEAF_MAX-1:0] high;
      low  = '1 << copy_entry_q[r].first_bit[BLOCK_LOG-1:0];
      high = '1;
      if (copy_entry_q[r].end_bit[END_W-1:BLOCK_LOG]
          == {1'b0, copy_entry_q[r].first_bit[POS_W-1:BLOCK_LOG]}) begin
        high = ~('1 << copy_entry_q[r].end_bit[BLOCK_LOG-1:0]);
      end
      copy_mask[r] = copy_entry_q[r].valid ? (low & high) : '0;
    end
  end

  // Both entries of a pair can fall in one block. Their masks never overlap, so we
  // merge them into one write of that block.
  logic [BLOCKS-1:0] row_we;
  logic [BLOCKS-1:0][LEAF_MAX-1:0] row_next;

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      row_we[b]   = 1'b0;
      row_next[b] = path_row_q[b*LEAF_MAX+:LEAF_MAX];
      for (int r = 0; r < 2; r++) begin
        if (copy_valid_q
            && (copy_entry_q[r].first_bit[POS_W-1:BLOCK_LOG] == (POS_W - BLOCK_LOG)'(b))) begin
          row_we[b]   = 1'b1;
          row_next[b] = (row_next[b] & ~copy_mask[r]) | (psum_rw_blk_bits[r] & copy_mask[r]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BLOCKS; b++) begin
      if (row_we[b]) begin
        path_row_q[b*LEAF_MAX+:LEAF_MAX] <= row_next[b];
      end
    end
  end

  // every position at or above the frontier holds the winner's bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier_q   <= '0;
      trace_done_q <= 1'b1;
    end else if (final_take) begin
      frontier_q   <= final_trace ? END_W'(N_MAX) : '0;
      trace_done_q <= !final_trace;
    end else if (copy_valid_q) begin
      frontier_q <= END_W'(copy_entry_q[0].first_bit);
      if (copy_last_q) begin
        frontier_q   <= '0;
        trace_done_q <= 1'b1;
      end
    end
  end

  // Frozen-map reads go from the top word of the code down, up to two words ahead. A
  // read may take the place of a word leaving the queue in the same cycle, so the
  // reads keep up with one word a cycle. They stop once all K ranks are compacted,
  // because the words below hold no information bit, and the few words read ahead
  // drain before the next job.
  assign frz_issue = frz_active_q
                     && ((FRZ_CNT_W + 1)'(frz_count) + (FRZ_CNT_W + 1)'(frz_valid_q)
                         < (FRZ_CNT_W + 1)'(FRZ_DEPTH) + (FRZ_CNT_W + 1)'(frz_pop));
  assign frz_idle = !frz_active_q && !frz_valid_q && !frz_head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frz_active_q <= 1'b0;
      frz_word_q   <= '0;
      frz_valid_q  <= 1'b0;
    end else begin
      frz_valid_q <= frz_issue;
      if (final_take) begin
        frz_active_q <= !final_zero;
        frz_word_q   <= WORD_W'(final_last_pos >> WORD_LOG);
      end else begin
        if (frz_issue) begin
          frz_active_q <= (frz_word_q != '0);
          frz_word_q   <= frz_word_q - 1'b1;
        end
        if (cmp_fire && cmp_end) begin
          frz_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frz_issue) begin
      frz_read_word_q <= frz_word_q;
    end
  end

  assign rw_ctor_frz_rd_en = frz_issue;
  assign rw_ctor_frz_half = tbl_half_q;
  assign rw_ctor_frz_addr = N_LOG_W'(frz_word_q);

  // Positions at or above N are not part of the code. Only N = 32 leaves some in
  // its word, and the map's bits there are not defined.
  assign frz_word_mask = {WORD_BITS{1'b1}} >> ~last_bit_q;

  assign frz_in = '{word: frz_read_word_q, info: ~ctor_rw_frz_data & frz_word_mask};

  lmt_fifo #(
    .WIDTH($bits(rw_frz_t)),
    .DEPTH(FRZ_DEPTH)
  ) u_frz_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (frz_valid_q),
    .in_ready (frz_in_ready),
    .in_data  (frz_in),
    .out_valid(frz_head_valid),
    .out_ready(frz_pop),
    .out_data (frz_head),
    .count    (frz_count)
  );

  // The head word is compacted in pieces, each time the traceback passes more of its
  // information bits, so the top ranks are ready early. A piece holds the bits from
  // the frontier up to the cut below the last piece, and the word leaves the queue
  // with its last information bit.
  always_comb begin
    logic [END_W-WORD_LOG-1:0] frontier_word;
    logic [WORD_BITS-1:0] passed;
    frontier_word = frontier_q[END_W-1:WORD_LOG];
    if (frontier_word < (END_W - WORD_LOG)'(frz_head.word)) begin
      cmp_from = '0;
    end else if (frontier_word == (END_W - WORD_LOG)'(frz_head.word)) begin
      cmp_from = (WORD_LOG + 1)'(frontier_q[WORD_LOG-1:0]);
    end else begin
      cmp_from = (WORD_LOG + 1)'(WORD_BITS);
    end
    passed = {WORD_BITS{1'b1}} << cmp_from;
    cmp_keep = frz_head.info & passed & ~({WORD_BITS{1'b1}} << cut_q);
    cmp_below = frz_head.info & ~passed;
  end

  assign cmp_fire = frz_head_valid && ((cmp_keep != '0) || (cmp_below == '0));
  assign frz_pop  = cmp_fire && (cmp_below == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= (WORD_LOG + 1)'(WORD_BITS);
    end else if (frz_pop) begin
      cut_q <= (WORD_LOG + 1)'(WORD_BITS);
    end else if (cmp_fire) begin
      cut_q <= cmp_from;
    end
  end

  assign cmp_row = path_row_q[frz_head.word*WORD_BITS+:WORD_BITS];
  assign {cmp_count, cmp_bits} = compact_word(cmp_row, cmp_keep);
  assign cmp_base = rank_top_q - K_W'(cmp_count);
  assign cmp_end = (rank_top_q != '0) && ((cmp_base == '0) || (frz_pop && (frz_head.word == '0)));
  assign rank_limit = CRC_ILV ? hdr_q.k : hdr_q.a_len;

  // ranks at or above rank_top_q are compacted, or are being written this cycle
  always_ff @(posedge clk) begin
    if (final_take) begin
      rank_top_q <= crc_rw_prep.job.k;
    end else if (cmp_fire) begin
      rank_top_q <= cmp_base;
    end
    if (cmp_fire) begin
      ranks_q.last <= cmp_end;
      ranks_q.bits <= cmp_bits;
      ranks_q.base <= cmp_base;
      ranks_q.top  <= (rank_top_q < rank_limit) ? rank_top_q : rank_limit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranks_valid_q <= 1'b0;
    end else begin
      ranks_valid_q <= cmp_fire;
    end
  end

  // The ranks of a word span at most two words of the rank buffer. We rotate the
  // compacted bits to the base rank and mask each of the two words.
  always_comb begin
    logic [  WORD_BITS-1:0] rotated;
    logic [RANK_WORD_W-1:0] low_word;
    logic [RANK_WORD_W-1:0] top_word;
    logic [  WORD_BITS-1:0] low_mask;
    logic [  WORD_BITS-1:0] high_mask;
    rotated = (ranks_q.bits << ranks_q.base[WORD_LOG-1:0])
              | (ranks_q.bits >> ((WORD_LOG + 1)'(WORD_BITS) - (WORD_LOG + 1)'(ranks_q.base[WORD_LOG-1:0])));
    low_word = RANK_WORD_W'(ranks_q.base >> WORD_LOG);
    top_word = RANK_WORD_W'(ranks_q.top >> WORD_LOG);
    low_mask = {WORD_BITS{1'b1}} << ranks_q.base[WORD_LOG-1:0];
    high_mask = '0;
    if (top_word == low_word) begin
      low_mask = low_mask & ~({WORD_BITS{1'b1}} << ranks_q.top[WORD_LOG-1:0]);
    end else if (top_word < low_word) begin
      low_mask = '0;
    end else if (top_word == low_word + 1'b1) begin
      high_mask = ~({WORD_BITS{1'b1}} << ranks_q.top[WORD_LOG-1:0]);
    end
    for (int w = 0; w < RANK_WORDS; w++) begin
      rank_write[w] = '0;
      if (ranks_valid_q && (low_word == RANK_WORD_W'(w))) begin
        rank_write[w] = rotated & low_mask;
      end
      if (ranks_valid_q && (low_word + 1'b1 == RANK_WORD_W'(w))) begin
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

  assign cmp_last = ranks_valid_q && ranks_q.last;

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
    assign scatter = (pay_valid_q || pay_held_q) && (rank_top_q <= {scatter_group_q, LANE_W'(0)});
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
          pay_group_q  <= GROUP_W'((crc_rw_prep.job.k - 1'b1) >> LANE_W);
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
        lane_keep[lane] = scatter && group_bits[lane] && (K_W'(scatter_index[lane]) < hdr_q.a_len);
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
    assign unused_pay = ^cols_rw_pay;
  end

  // beats in order once the payload is complete
  assign beat_push = out_in_ready
                     && ((state_q == RW_EMIT) || ((state_q == RW_ASSEMBLE) && assembled && trace_done_q));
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

  // Releases: the frozen map once no read is left to issue, which is after the
  // last read returns, and the rows and log after their last read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frz_held_q <= 1'b0;
      rw_ctor_tbl_release <= 1'b0;
      rw_psum_msg_release <= 1'b0;
    end else begin
      frz_held_q <= final_take ? !final_zero : (frz_held_q && frz_active_q);
      rw_ctor_tbl_release <= (final_take && final_zero) || (frz_held_q && !frz_active_q);
      rw_psum_msg_release <= (final_take && !final_trace) || (copy_valid_q && copy_last_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_ctor_tbl_release_half <= 1'b0;
      rw_psum_msg_release_half <= 1'b0;
    end else if (final_take) begin
      rw_ctor_tbl_release_half <= crc_rw_prep.tbl_half;
      rw_psum_msg_release_half <= crc_rw_prep.msg_half;
    end
  end

  // beats out; the header holds for the whole record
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

  assign core_fe_res_hdr = hdr_q;
  assign core_fe_res_data = out_head.data;
  // The beat entries have no reset, so last is forced low while no beat is valid.
  assign core_fe_res_last = core_fe_res_valid && out_head.last;
  assign unused_inputs = ^{frz_in_ready, crc_rw_prep.ch_half};

endmodule
