// Leaf schedule builder
//
// We turn a job's frozen map into its leaf schedule at one leaf a cycle. Words
// that are frozen throughout are never read: the all-frozen summary from code
// construction gives their rate-0 leaves of 64 bits and more directly. Every
// other word is read ahead of use into a two-word queue, and its leaves are cut
// from a tree of node flags by taking, at the current position, the largest
// aligned node that is a leaf. With SPECIAL_LEAVES clear every bit is a leaf.
module lmt_sched_build
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit SPECIAL_LEAVES = 1'b1,
  localparam int FRZ_WORDS = N_MAX / 64
) (
  input logic clk,
  input logic rst_n,

  // job to build
  input logic seq_build_start,
  input logic seq_build_abort,
  input logic [N_LOG_W-1:0] seq_build_n_log2,
  input logic seq_build_half,
  input logic [FRZ_WORDS-1:0] ctor_build_frz_full,
  output logic build_seq_busy,

  // frozen map, one-cycle read latency
  output logic build_ctor_frz_rd_en,
  output logic build_ctor_frz_half,
  output logic [N_LOG_W-1:0] build_ctor_frz_addr,
  input logic [63:0] ctor_build_frz_data,

  // leaves in decoding order
  output logic build_seq_leaf_valid,
  output lmt_leaf_t build_seq_leaf
);

  localparam int WORD_W = $clog2(FRZ_WORDS);
  localparam int WORD_CNT_W = WORD_W + 1;
  localparam int GROUP_LEVELS = WORD_W + 1;
  localparam int NODE_LEVELS = 6;
  localparam int QUEUE_DEPTH = 2;
  localparam int SPECIAL_LOG_MAX = 5;

  typedef struct packed {
    logic frozen;
    logic info;
    logic rep;
    logic spc;
  } node_flags_t;

  logic active_q;
  logic [N_LOG_W-1:0] n_log2_q;
  logic half_q;
  logic [FRZ_WORDS-1:0] full_q;
  logic [WORD_CNT_W-1:0] words_q;
  logic [WORD_CNT_W-1:0] word_q;
  logic [5:0] offset_q;

  // words to read: every word that is not frozen throughout
  logic [FRZ_WORDS-1:0] mixed;
  logic [WORD_CNT_W-1:0] read_next_q;
  logic read_any;
  logic [WORD_W-1:0] read_word;
  logic read_pending_q;

  // the first read goes out with the start, so a leading rate-0 leaf never
  // leaves the word queue behind
  logic [FRZ_WORDS-1:0] start_full;
  logic [WORD_CNT_W-1:0] start_words;

  assign start_full = (SPECIAL_LEAVES && (seq_build_n_log2 >= N_LOG_W'(6))) ? ctor_build_frz_full : '0;
  assign start_words = (seq_build_n_log2 > N_LOG_W'(6))
                       ? WORD_CNT_W'(1) << (seq_build_n_log2 - N_LOG_W'(6)) : WORD_CNT_W'(1);

  always_comb begin
    mixed = '0;
    for (int w = 0; w < FRZ_WORDS; w++) begin
      if (seq_build_start) begin
        mixed[w] = !start_full[w] && (WORD_CNT_W'(w) < start_words);
      end else begin
        mixed[w] = active_q && !full_q[w] && (WORD_CNT_W'(w) < words_q)
                   && (WORD_CNT_W'(w) >= read_next_q);
      end
    end
    read_any  = |mixed;
    read_word = '0;
    for (int w = FRZ_WORDS - 1; w >= 0; w--) begin
      if (mixed[w]) begin
        read_word = WORD_W'(w);
      end
    end
  end

  // word queue
  logic [QUEUE_DEPTH-1:0][63:0] queue_q;
  logic queue_wr_q;
  logic queue_rd_q;
  logic [1:0] queue_count_q;
  logic queue_pop;
  logic [63:0] head_word;

  assign build_ctor_frz_rd_en = read_any
                                && ((queue_count_q + 2'(read_pending_q)) < 2'(QUEUE_DEPTH));
  assign build_ctor_frz_half = seq_build_start ? seq_build_half : half_q;
  assign build_ctor_frz_addr = N_LOG_W'(read_word);
  assign head_word = queue_q[queue_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_next_q <= '0;
      read_pending_q <= 1'b0;
      queue_wr_q <= 1'b0;
      queue_rd_q <= 1'b0;
      queue_count_q <= '0;
    end else if (seq_build_start) begin
      read_next_q <= WORD_CNT_W'(read_word) + 1'b1;
      read_pending_q <= build_ctor_frz_rd_en;
      queue_wr_q <= 1'b0;
      queue_rd_q <= 1'b0;
      queue_count_q <= '0;
    end else begin
      read_pending_q <= build_ctor_frz_rd_en;
      if (build_ctor_frz_rd_en) begin
        read_next_q <= WORD_CNT_W'(read_word) + 1'b1;
      end
      if (read_pending_q) begin
        queue_wr_q <= !queue_wr_q;
      end
      if (queue_pop) begin
        queue_rd_q <= !queue_rd_q;
      end
      if (read_pending_q != queue_pop) begin
        queue_count_q <= read_pending_q ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      queue_q[queue_wr_q] <= ctor_build_frz_data;
    end
  end

  // node flags of the head word, level j holds the nodes of 2^j bits
  node_flags_t [NODE_LEVELS-1:0][63:0] node;

  always_comb begin
    node = '0;
    for (int i = 0; i < 64; i++) begin
      node[0][i].frozen = head_word[i];
      node[0][i].info   = !head_word[i];
    end
    for (int j = 1; j < NODE_LEVELS; j++) begin
      for (int i = 0; i < (64 >> j); i++) begin
        node[j][i].frozen = node[j-1][2*i].frozen && node[j-1][2*i+1].frozen;
        node[j][i].info   = node[j-1][2*i].info && node[j-1][2*i+1].info;
        if (j == 1) begin
          node[j][i].rep = head_word[2*i] && !head_word[2*i+1];
          node[j][i].spc = head_word[2*i] && !head_word[2*i+1];
        end else begin
          node[j][i].rep = node[j-1][2*i].frozen && node[j-1][2*i+1].rep;
          node[j][i].spc = node[j-1][2*i].spc && node[j-1][2*i+1].info;
        end
      end
    end
  end

  // largest aligned leaf at the current position of the head word
  logic [N_LOG_W-1:0] word_log_max;
  logic [2:0] node_log;
  logic node_frozen;
  logic node_info;
  logic node_rep;
  lmt_leaf_cls_e node_cls;
  logic [6:0] offset_next;
  logic word_end;

  assign word_log_max = (n_log2_q < N_LOG_W'(6)) ? n_log2_q : N_LOG_W'(6);

  always_comb begin
    node_flags_t here;
    logic is_leaf;
    node_log = '0;
    node_frozen = head_word[offset_q];
    node_info = !head_word[offset_q];
    node_rep = 1'b0;
    for (int j = 0; j < NODE_LEVELS; j++) begin
      here = node[j][offset_q>>j];
      is_leaf = (j == 0);
      if (SPECIAL_LEAVES && (j >= 1) && (j <= SPECIAL_LOG_MAX)) begin
        is_leaf = here.frozen || here.info || here.rep || ((j >= 2) && here.spc);
      end
      if (((offset_q & 6'((1 << j) - 1)) == '0) && (N_LOG_W'(j) <= word_log_max) && is_leaf) begin
        node_log = 3'(j);
        node_frozen = here.frozen;
        node_info = here.info;
        node_rep = here.rep;
      end
    end

    if (node_frozen) begin
      node_cls = LEAF_R0;
    end else if (node_log == '0) begin
      node_cls = LEAF_BIT;
    end else if (node_info) begin
      node_cls = LEAF_R1;
    end else if (node_rep) begin
      node_cls = LEAF_REP;
    end else begin
      node_cls = LEAF_SPC;
    end

    offset_next = 7'(offset_q) + (7'(1) << node_log);
    word_end = (offset_next == (7'(1) << word_log_max));
  end

  // frozen word groups from the summary, level k holds groups of 2^k words
  logic [GROUP_LEVELS-1:0][FRZ_WORDS-1:0] group_full;
  logic [WORD_CNT_W-1:0] group_log;

  always_comb begin
    group_full = '0;
    group_full[0] = full_q;
    for (int k = 1; k < GROUP_LEVELS; k++) begin
      for (int g = 0; g < (FRZ_WORDS >> k); g++) begin
        group_full[k][g] = group_full[k-1][2*g] && group_full[k-1][2*g+1];
      end
    end
    group_log = '0;
    for (int k = 1; k < GROUP_LEVELS; k++) begin
      if (((word_q & WORD_CNT_W'((1 << k) - 1)) == '0)
          && ((WORD_CNT_W'(1) << k) <= words_q)
          && group_full[k][word_q[WORD_W-1:0]>>k]) begin
        group_log = WORD_CNT_W'(k);
      end
    end
  end

  // one leaf a cycle
  logic from_summary;
  logic emit;
  logic [WORD_CNT_W-1:0] word_next;
  lmt_leaf_t leaf;

  assign from_summary = full_q[word_q[WORD_W-1:0]];
  assign emit = active_q && (from_summary || (queue_count_q != '0));
  assign queue_pop = emit && !from_summary && word_end;

  always_comb begin
    word_next = word_q;
    leaf.first_bit = POS_W'({word_q[WORD_W-1:0], offset_q});
    if (from_summary) begin
      word_next = word_q + (WORD_CNT_W'(1) << group_log);
      leaf.cls = LEAF_R0;
      leaf.size_log2 = LEAF_LOG_W'(group_log) + LEAF_LOG_W'(6);
    end else begin
      if (word_end) begin
        word_next = word_q + 1'b1;
      end
      leaf.cls = node_cls;
      leaf.size_log2 = LEAF_LOG_W'(node_log);
    end
    leaf.last = (word_next == words_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      n_log2_q <= '0;
      half_q   <= 1'b0;
      full_q   <= '0;
      words_q  <= '0;
      word_q   <= '0;
      offset_q <= '0;
    end else if (seq_build_start) begin
      active_q <= 1'b1;
      n_log2_q <= seq_build_n_log2;
      half_q   <= seq_build_half;
      full_q   <= start_full;
      words_q  <= start_words;
      word_q   <= '0;
      offset_q <= '0;
    end else if (seq_build_abort) begin
      active_q <= 1'b0;
    end else if (emit) begin
      word_q   <= word_next;
      offset_q <= (from_summary || word_end) ? '0 : offset_next[5:0];
      if (leaf.last) begin
        active_q <= 1'b0;
      end
    end
  end

  assign build_seq_busy = active_q;

  // registered leaf out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_seq_leaf_valid <= 1'b0;
    end else begin
      build_seq_leaf_valid <= emit && !seq_build_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      build_seq_leaf <= leaf;
    end
  end

endmodule
