// Result writer compaction
//
// We follow the traceback's frontier, read the job's frozen map from the top word of the
// code down and, each time the traceback has passed more of a word's information bits,
// move those bits of the winner row to the bottom of the word in position order. Each
// piece leaves with the ranks it fills, counting down from K, for the rank buffer of
// lmt_rw_payload.
module lmt_rw_compact
  import lmt_pkg::*;
#(
  parameter  int N_MAX = 1024,
  localparam int END_W = POS_W + 1
) (
  input logic clk,
  input logic rst_n,

  // job start
  input logic               final_take,
  input logic               final_zero,
  input logic               final_trace,
  input logic [N_LOG_W-1:0] final_n_log2,
  input logic [    K_W-1:0] final_k,
  input logic [    K_W-1:0] rank_limit,

  // winner row and the traceback's copy into it
  input logic [N_MAX-1:0] trace_row,
  input logic             copy_valid,
  input logic             copy_last,
  input logic [POS_W-1:0] copy_first_bit,

  // frozen map of the job
  output logic               rw_ctor_frz_rd_en,
  output logic [N_LOG_W-1:0] rw_ctor_frz_addr,
  input  logic [       63:0] ctor_rw_frz_data,
  output logic               rw_ctor_tbl_release,

  // compacted pieces
  output logic                    ranks_valid,
  output lmt_rw_ranks_t           ranks,
  output logic          [K_W-1:0] rank_top,
  output logic                    frz_idle
);

  localparam int WORD_BITS = 64;
  localparam int WORD_LOG = $clog2(WORD_BITS);
  localparam int WORDS = N_MAX / WORD_BITS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int FRZ_DEPTH = 2;
  localparam int FRZ_CNT_W = $clog2(FRZ_DEPTH + 1);

  // information bits of a frozen-map word
  typedef struct packed {
    logic [WORD_W-1:0] word;
    logic [WORD_BITS-1:0] info;
  } rw_frz_t;

  logic [POS_W-1:0] final_last_pos;
  logic [WORD_LOG-1:0] last_bit_q;
  logic [END_W-1:0] frontier_q;

  // frozen-map reads
  logic frz_active_q;
  logic frz_held_q;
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
  logic [K_W-1:0] rank_top_q;
  lmt_rw_ranks_t ranks_q;
  logic ranks_valid_q;
  logic unused_ready;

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

  assign final_last_pos = ~({POS_W{1'b1}} << final_n_log2);

  always_ff @(posedge clk) begin
    if (final_take) begin
      last_bit_q <= final_last_pos[WORD_LOG-1:0];
    end
  end

  // Every position at or above the frontier holds the winner's bit. The frontier
  // follows the traceback's copy stage and is kept here, beside its only reader, so
  // the path from it to the frozen-map read enable stays inside this module.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier_q <= '0;
    end else if (final_take) begin
      frontier_q <= final_trace ? END_W'(N_MAX) : '0;
    end else if (copy_valid) begin
      frontier_q <= END_W'(copy_first_bit);
      if (copy_last) begin
        frontier_q <= '0;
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

  assign cmp_row = trace_row[frz_head.word*WORD_BITS+:WORD_BITS];
  assign {cmp_count, cmp_bits} = compact_word(cmp_row, cmp_keep);
  assign cmp_base = rank_top_q - K_W'(cmp_count);
  assign cmp_end = (rank_top_q != '0) && ((cmp_base == '0) || (frz_pop && (frz_head.word == '0)));

  // ranks at or above rank_top_q are compacted, or are being written this cycle
  always_ff @(posedge clk) begin
    if (final_take) begin
      rank_top_q <= final_k;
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

  assign ranks_valid = ranks_valid_q;
  assign ranks = ranks_q;
  assign rank_top = rank_top_q;

  // The frozen map is released once no read is left to issue, which is after the
  // last read returns.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frz_held_q <= 1'b0;
      rw_ctor_tbl_release <= 1'b0;
    end else begin
      frz_held_q <= final_take ? !final_zero : (frz_held_q && frz_active_q);
      rw_ctor_tbl_release <= (final_take && final_zero) || (frz_held_q && !frz_active_q);
    end
  end

  assign unused_ready = frz_in_ready;

endmodule
