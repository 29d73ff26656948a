// Leaf schedule checks: order, coverage, class and size of every leaf
module lmt_sched_build_chk
  import lmt_pkg::*;
#(
  parameter int FRZ_WORDS = 16,
  parameter bit SPECIAL_LEAVES = 1'b1,
  parameter int WORD_CNT_W = 5
) (
  input logic clk,
  input logic rst_n,
  input logic seq_build_start,
  input logic [N_LOG_W-1:0] n_log2_q,
  input logic [FRZ_WORDS-1:0] full_q,
  input logic [WORD_CNT_W-1:0] words_q,
  input logic [WORD_CNT_W-1:0] word_q,
  input logic [5:0] offset_q,
  input logic [63:0] head_word,
  input logic from_summary,
  input logic emit,
  input lmt_leaf_t leaf,
  input logic [1:0] queue_count_q
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // a node qualifies as a leaf when some class takes it, ignoring its parents
  function automatic logic node_is_leaf(input logic [63:0] word, input int offset,
                                        input int size_log2);
    logic [63:0] mask;
    logic [63:0] bits;
    if (size_log2 == 0) begin
      return 1'b1;
    end
    if (!SPECIAL_LEAVES) begin
      return 1'b0;
    end
    mask = (size_log2 >= 6) ? '1 : ((64'(1) << (1 << size_log2)) - 64'(1));
    bits = (word >> offset) & mask;
    if (bits == mask) begin
      return 1'b1;
    end
    if (size_log2 > 5) begin
      return 1'b0;
    end
    return (bits == '0) || (bits == (mask >> 1)) || ((size_log2 >= 2) && (bits == 64'(1)));
  endfunction

  function automatic lmt_leaf_cls_e node_class(input logic [63:0] word, input int offset,
                                               input int size_log2);
    logic [63:0] mask;
    logic [63:0] bits;
    mask = (size_log2 >= 6) ? '1 : ((64'(1) << (1 << size_log2)) - 64'(1));
    bits = (word >> offset) & mask;
    if (bits == mask) begin
      return LEAF_R0;
    end else if (size_log2 == 0) begin
      return LEAF_BIT;
    end else if (bits == '0) begin
      return LEAF_R1;
    end else if (bits == (mask >> 1)) begin
      return LEAF_REP;
    end
    return LEAF_SPC;
  endfunction

  // Every larger aligned node at the leaf's position must be split, so that
  // the leaf is the one the rules reach first from the root.
  function automatic logic leaf_is_first(input logic [63:0] word, input int offset,
                                         input int size_log2, input int log_max);
    for (int j = size_log2 + 1; j <= log_max; j++) begin
      if (((offset % (1 << j)) == 0) && node_is_leaf(word, offset, j)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic words_full(input logic [FRZ_WORDS-1:0] full, input int first,
                                      input int count);
    for (int w = first; w < first + count; w++) begin
      if ((w >= FRZ_WORDS) || !full[w]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic active_q;
  logic [POS_W:0] next_bit_q;
  logic [POS_W:0] leaf_end;
  int word_log;
  int group_words;

  assign leaf_end = (POS_W + 1)'(leaf.first_bit) + ((POS_W + 1)'(1) << leaf.size_log2);
  assign word_log = (n_log2_q < N_LOG_W'(6)) ? int'(n_log2_q) : 6;
  assign group_words = (leaf.size_log2 >= LEAF_LOG_W'(6)) ? (1 << (leaf.size_log2 - LEAF_LOG_W'(6))) : 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      next_bit_q <= '0;
    end else if (seq_build_start) begin
      active_q   <= 1'b1;
      next_bit_q <= '0;
    end else if (emit) begin
      next_bit_q <= leaf_end;
      if (leaf.last) begin
        active_q <= 1'b0;
      end
    end
  end

  // leaves cover 0 .. N-1 in order without gap or overlap
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) emit |-> active_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit |-> (POS_W + 1)'(leaf.first_bit) == next_bit_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit |-> (leaf.last == (leaf_end == ((POS_W + 1)'(1) << n_log2_q))));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit |-> leaf_end <= ((POS_W + 1)'(1) << n_log2_q));

  // sizes within the class limits
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit && (leaf.cls == LEAF_BIT) |-> leaf.size_log2 == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit && ((leaf.cls == LEAF_R1) || (leaf.cls == LEAF_REP))
    |-> (leaf.size_log2 >= LEAF_LOG_W'(1)) && (leaf.size_log2 <= LEAF_LOG_W'(5)));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit && (leaf.cls == LEAF_SPC) |-> (leaf.size_log2 >= LEAF_LOG_W'(2)) && (leaf.size_log2 <= LEAF_LOG_W'(5)));
  if (!SPECIAL_LEAVES) begin : g_bit_sizes
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) emit |-> leaf.size_log2 == '0);
  end

  // class and first-rule choice against the frozen word
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit && !from_summary |-> queue_count_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit && !from_summary |-> int'(word_q) * 64 + int'(offset_q) == int'(leaf.first_bit));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit && !from_summary |-> node_is_leaf(
      head_word, int'(offset_q), int'(leaf.size_log2)
  ) && (leaf.cls == node_class(
      head_word, int'(offset_q), int'(leaf.size_log2)
  )) && leaf_is_first(
      head_word, int'(offset_q), int'(leaf.size_log2), word_log
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit && !from_summary && (n_log2_q >= N_LOG_W'(6)) |-> SPECIAL_LEAVES == 1'b0 || head_word != '1);

  // rate-0 leaves of whole words against the summary, and their parent group split
  if (!SPECIAL_LEAVES) begin : g_bit_leaves
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) full_q == '0);
  end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit && from_summary |-> (leaf.cls == LEAF_R0) && (offset_q == '0)
    && (leaf.size_log2 >= LEAF_LOG_W'(6)) && words_full(
      full_q, int'(word_q), group_words
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    emit && from_summary && ((int'(word_q) % (2 * group_words)) == 0)
    && (2 * group_words <= int'(words_q)) |-> !words_full(
      full_q, int'(word_q), 2 * group_words
  ));

endmodule

bind lmt_sched_build lmt_sched_build_chk #(
  .FRZ_WORDS(FRZ_WORDS),
  .SPECIAL_LEAVES(SPECIAL_LEAVES),
  .WORD_CNT_W(WORD_CNT_W)
) u_lmt_sched_build_chk (
  .clk(clk),
  .rst_n(rst_n),
  .seq_build_start(seq_build_start),
  .n_log2_q(n_log2_q),
  .full_q(full_q),
  .words_q(words_q),
  .word_q(word_q),
  .offset_q(offset_q),
  .head_word(head_word),
  .from_summary(from_summary),
  .emit(emit),
  .leaf(leaf),
  .queue_count_q(queue_count_q)
);
