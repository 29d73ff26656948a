// Partial sums of one slot
//
// The slot's row holds, per stage t, the 2^t partial sums of the last finished
// left child at that stage. On a commit we read the parent path's stored left
// siblings through the parent's pointers from every slot's row, combine them
// with the leaf's partial sums up the chain of right children, and store the
// result at the first stage where the node is a left child. G steps read the
// row through a word view of one stage.
module lmt_psum_slot
  import lmt_pkg::*;
#(
  parameter  int N_MAX       = 1024,
  localparam int N_MAX_LOG   = $clog2(N_MAX),
  localparam int STAGE_SEL_W = $clog2(N_MAX_LOG),
  localparam int ROW_W       = N_MAX - 1,
  localparam int LEFT_W      = N_MAX / 2,
  localparam int WORDS       = (LEFT_W > PE_NUM) ? LEFT_W / PE_NUM : 1,
  localparam int WORD_SEL_W  = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input logic clk,

  // every slot's row
  input logic [L_MAX-1:0][ROW_W-1:0] rows,

  // leaf commit into this slot
  input  logic                              commit_valid,
  input  logic                              commit_slot_valid,
  input  logic [ N_MAX_LOG-2:0][SLOT_W-1:0] commit_parent_ptr,
  input  logic [LEAF_LOG_W-1:0]             commit_size_log2,
  input  logic [ N_MAX_LOG-1:0]             commit_first_bit,
  input  logic [  LEAF_MAX-1:0]             commit_bits,
  output logic [ N_MAX_LOG-1:0]             store_en,

  // read views
  input  logic [STAGE_SEL_W-1:0] left_stage,
  input  logic [ WORD_SEL_W-1:0] left_word_sel,
  output logic [     PE_NUM-1:0] left_word,
  output logic [      ROW_W-1:0] row
);

  localparam int LEAF_LOG_MAX = $clog2(LEAF_MAX);
  localparam int VIEW_W = LEFT_W - 1;

  function automatic int stage_offset(input int stage);
    return (1 << stage) - 1;
  endfunction

  logic [ROW_W-1:0] row_q;
  logic [LEAF_LOG_MAX:0][LEAF_MAX-1:0] leaf_level;
  logic [VIEW_W-1:0] view;

  assign row = row_q;

  // β = u G of the leaf. After level t every aligned block of 2^t bits holds
  // its own transform, so a leaf of 2^t bits reads block 0 of level t.
  assign leaf_level[0] = commit_bits;
  for (genvar level = 0; level < LEAF_LOG_MAX; level++) begin : g_butterfly
    for (genvar i = 0; i < LEAF_MAX; i++) begin : g_bit
      if (((i >> level) & 1) == 0) begin : g_sum
        assign leaf_level[level+1][i] = leaf_level[level][i] ^ leaf_level[level][i+(1<<level)];
      end else begin : g_pass
        assign leaf_level[level+1][i] = leaf_level[level][i];
      end
    end
  end

  // Left siblings of the parent path. Only stages below the top one are ever
  // combined, since the top stage's node is the root's left child.
  for (genvar t = 0; t < N_MAX_LOG - 1; t++) begin : g_view
    assign view[stage_offset(t)+:(1<<t)] = rows[commit_parent_ptr[t]][stage_offset(t)+:(1<<t)];
  end

  // beta: partial sums of the node at stage t, chain: that node is on the right chain of a
  // leaf of up to 32 bits. An R0 leaf above 32 bits has its own chain (wide), which starts at
  // the leaf's stage with zero sums, and reach is either chain.
  //
  // The leaf size gates only the side inputs of the XOR chain, never the chain itself. Every
  // term below the leaf's stage is forced to zero, so the chain is zero up to that stage and
  // takes the leaf's sums there. This keeps the size decode and the leaf transform off the
  // long path from stage 0 to the top stage.
  for (genvar t = 0; t < N_MAX_LOG; t++) begin : g_chain
    logic [(1<<t)-1:0] beta;
    logic start;
    logic chain;
    logic wide;
    logic reach;

    assign start = (int'(commit_size_log2) == t);

    if (t == 0) begin : g_first
      assign beta  = start & leaf_level[0][0];
      assign chain = start;
      assign wide  = 1'b0;
    end else begin : g_combine
      localparam int HALF = 1 << (t - 1);
      logic combine;
      logic [HALF-1:0] side;
      logic [HALF-1:0] sibling;

      assign combine = (int'(commit_size_log2) < t);
      assign sibling = {HALF{combine}} & view[stage_offset(t-1)+:HALF];

      if (t <= LEAF_LOG_MAX) begin : g_leaf
        logic [2*HALF-1:0] leaf_sums;

        // A masked sibling and the leaf's sums never meet at one stage, so OR joins them.
        assign leaf_sums = start ? leaf_level[t][2*HALF-1:0] : '0;
        assign side = sibling | leaf_sums[HALF-1:0];
        assign beta = {g_chain[t-1].beta | leaf_sums[2*HALF-1:HALF], g_chain[t-1].beta ^ side};
        assign chain = start || (g_chain[t-1].chain && commit_first_bit[t-1]);
        assign wide = 1'b0;
      end else begin : g_upper
        localparam int REPEAT = 1 << (t - LEAF_LOG_MAX);
        logic [(1<<t)-1:0] siblings;

        // Siblings above the largest leaf's stage build a chain of their own, joined to the
        // lower chain's top stage by one XOR per bit, so the two chains run side by side
        // instead of one after the other.
        assign side = sibling;
        if (t == LEAF_LOG_MAX + 1) begin : g_first_sibling
          assign siblings = {HALF'(0), side};
        end else begin : g_next_sibling
          assign siblings = {
            g_chain[t-1].g_combine.g_upper.siblings, g_chain[t-1].g_combine.g_upper.siblings ^ side
          };
        end
        assign beta  = siblings ^ {REPEAT{g_chain[LEAF_LOG_MAX].beta}};
        assign chain = g_chain[t-1].chain && commit_first_bit[t-1];
        assign wide  = start || (g_chain[t-1].wide && commit_first_bit[t-1]);
      end
    end

    assign reach = chain || wide;
    assign store_en[t] = commit_valid && commit_slot_valid && reach && !commit_first_bit[t];

    always_ff @(posedge clk) begin
      if (store_en[t]) begin
        row_q[stage_offset(t)+:(1<<t)] <= beta;
      end
    end
  end

  // G-step view: one stage, zero past its width, then one word of PE_NUM bits
  logic [N_MAX_LOG-1:0][LEFT_W-1:0] stage_slice;
  logic [LEFT_W-1:0] stage_bits;

  for (genvar t = 0; t < N_MAX_LOG; t++) begin : g_slice
    assign stage_slice[t] = LEFT_W'(row_q[stage_offset(t)+:(1<<t)]);
  end

  always_comb begin
    stage_bits = '0;
    for (int t = 0; t < N_MAX_LOG; t++) begin
      if (int'(left_stage) == t) begin
        stage_bits = stage_slice[t];
      end
    end
  end

  if (WORDS > 1) begin : g_words
    assign left_word = stage_bits[left_word_sel*PE_NUM+:PE_NUM];
  end else begin : g_one_word
    logic unused_word_sel;
    assign left_word = PE_NUM'(stage_bits);
    assign unused_word_sel = ^left_word_sel;
  end

endmodule
