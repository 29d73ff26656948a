// Leaf reductions on the PE outputs
//
// We register the PE outputs of every block of a leaf step, reduce each PE
// group to its hard decisions, two magnitude sums and three smallest
// magnitudes, join the groups of each list position in a fixed tree and fold
// the result into a running total per position. red_pm_valid rises two cycles
// after the leaf's last block is at s1, and red_pm_red is valid in that cycle
// only, because the next leaf's first block overwrites it one cycle later.
module lmt_leaf_reduce
  import lmt_pkg::*;
#(
  localparam int CHUNK_W = POS_W - 4
) (
  input logic clk,
  input logic rst_n,

  // job start and abort
  input logic seq_dp_start,
  input logic seq_dp_abort,

  // producing step at s1
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_last_s1,
  input logic seq_dp_step_leaf_s1,
  input lmt_leaf_t seq_dp_leaf_s1,
  input logic [PE_GROUPS-1:0] seq_dp_grp_valid_s1,
  input logic [PE_GROUPS-1:0][CHUNK_W-1:0] seq_dp_grp_chunk_s1,
  input logic [LIST_LOG_W-1:0] pm_seq_path_log2,
  input logic signed [PE_NUM-1:0][LLR_W-1:0] pe_dp_llr,

  // leaf totals per list position
  output logic red_pm_valid,
  output lmt_leaf_t red_pm_leaf,
  output lmt_leaf_red_t [L_MAX-1:0] red_pm_red
);

  localparam int KEY_W = MAG_W + 1;
  localparam int LANE_W = $clog2(PE_PER_GROUP);
  localparam int CHUNK_SEL_W = LEAF_POS_W - LANE_W;
  localparam int LEAF_CHUNKS = LEAF_MAX / PE_PER_GROUP;
  localparam int BLOCK_SUM_W = 13;
  localparam int GROUP_LOG_W = LIST_LOG_W;
  localparam logic [KEY_W-1:0] KEY_NONE = '1;
  localparam logic [LEAF_SUM_W-1:0] SUM_MAX = '1;

  // A key is the magnitude with an absent flag above it, so lanes past the
  // leaf and idle groups order after every real LLR.
  typedef struct packed {
    logic [KEY_W-1:0] key;
    logic [LEAF_POS_W-1:0] pos;
  } entry_t;

  typedef entry_t [MINS-1:0] top_t;

  typedef struct packed {
    logic [BLOCK_SUM_W-1:0] sum_neg;
    logic [BLOCK_SUM_W-1:0] sum_pos;
    top_t top;
  } part_t;

  // Three smallest of two ordered lists. Every position in low is below every
  // position in high, so low wins on equal keys. All nine compares run in
  // parallel and each output is picked by at most two mux levels, because the
  // rank-and-decode form of this merge set the critical path of the tree.
  function automatic top_t merge_top(input top_t low, input top_t high);
    logic [MINS-1:0][MINS-1:0] high_ahead;
    top_t merged;
    for (int i = 0; i < MINS; i++) begin
      for (int j = 0; j < MINS; j++) begin
        high_ahead[i][j] = high[j].key < low[i].key;
      end
    end
    merged[0] = high_ahead[0][0] ? high[0] : low[0];
    if (high_ahead[0][0]) begin
      merged[1] = high_ahead[0][1] ? high[1] : low[0];
      if (high_ahead[0][1]) begin
        merged[2] = high_ahead[0][2] ? high[2] : low[0];
      end else begin
        merged[2] = high_ahead[1][1] ? high[1] : low[1];
      end
    end else begin
      merged[1] = high_ahead[1][0] ? high[0] : low[1];
      if (high_ahead[1][0]) begin
        merged[2] = high_ahead[1][1] ? high[1] : low[1];
      end else begin
        merged[2] = high_ahead[2][0] ? high[0] : low[2];
      end
    end
    return merged;
  endfunction

  function automatic part_t join_parts(input part_t low, input part_t high);
    part_t joined;
    joined.sum_neg = low.sum_neg + high.sum_neg;
    joined.sum_pos = low.sum_pos + high.sum_pos;
    joined.top = merge_top(low.top, high.top);
    return joined;
  endfunction

  function automatic logic [LEAF_SUM_W-1:0] sat_sum(input logic [BLOCK_SUM_W:0] value);
    return (value > (BLOCK_SUM_W + 1)'(SUM_MAX)) ? SUM_MAX : value[LEAF_SUM_W-1:0];
  endfunction

  // s1 capture

  logic capture_s1;
  logic open_q;
  logic [PE_NUM-1:0] lane_valid_s1;

  assign capture_s1 = seq_dp_step_valid_s1 && seq_dp_step_leaf_s1 && !seq_dp_abort;

  always_comb begin
    for (int g = 0; g < PE_GROUPS; g++) begin
      for (int l = 0; l < PE_PER_GROUP; l++) begin
        lane_valid_s1[g*PE_PER_GROUP+l] = seq_dp_grp_valid_s1[g]
            && ((seq_dp_leaf_s1.size_log2 >= LEAF_LOG_W'(LANE_W)) || ((l >> seq_dp_leaf_s1.size_log2) == 0));
      end
    end
  end

  logic red_valid_r1_q;
  logic red_first_r1_q;
  logic red_last_r1_q;
  lmt_leaf_t red_leaf_r1_q;
  logic [GROUP_LOG_W-1:0] red_group_log2_r1_q;
  logic [PE_NUM-1:0] red_lane_valid_r1_q;
  logic [PE_GROUPS-1:0][CHUNK_W-1:0] red_chunk_r1_q;
  logic signed [PE_NUM-1:0][LLR_W-1:0] red_llr_r1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      red_valid_r1_q <= 1'b0;
    end else if (seq_dp_start || seq_dp_abort) begin
      open_q <= 1'b0;
      red_valid_r1_q <= 1'b0;
    end else begin
      red_valid_r1_q <= capture_s1;
      if (capture_s1) begin
        open_q <= !seq_dp_step_last_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_s1) begin
      red_first_r1_q <= !open_q;
      red_last_r1_q <= seq_dp_step_last_s1;
      red_leaf_r1_q <= seq_dp_leaf_s1;
      red_group_log2_r1_q <= GROUP_LOG_W'(3) - pm_seq_path_log2;
      red_lane_valid_r1_q <= lane_valid_s1;
      red_chunk_r1_q <= seq_dp_grp_chunk_s1;
      red_llr_r1_q <= pe_dp_llr;
    end
  end

  // group reductions

  logic [PE_NUM-1:0] hard_r1;
  logic [PE_NUM-1:0][MAG_W-1:0] mag_r1;
  part_t [PE_GROUPS-1:0] group_r1;

  always_comb begin
    for (int lane = 0; lane < PE_NUM; lane++) begin
      hard_r1[lane] = red_lane_valid_r1_q[lane] && red_llr_r1_q[lane][LLR_W-1];
      mag_r1[lane]  = red_llr_r1_q[lane][LLR_W-1] ? MAG_W'(-red_llr_r1_q[lane]) : MAG_W'(red_llr_r1_q[lane]);
    end
  end

  always_comb begin
    part_t [  PE_PER_GROUP-1:0] single;
    part_t [PE_PER_GROUP/2-1:0] pair;
    part_t [PE_PER_GROUP/4-1:0] quad;
    for (int g = 0; g < PE_GROUPS; g++) begin
      for (int l = 0; l < PE_PER_GROUP; l++) begin
        single[l] = '0;
        for (int k = 0; k < MINS; k++) begin
          single[l].top[k].key = KEY_NONE;
        end
        if (red_lane_valid_r1_q[g*PE_PER_GROUP+l]) begin
          single[l].top[0].key = {1'b0, mag_r1[g*PE_PER_GROUP+l]};
          if (hard_r1[g*PE_PER_GROUP+l]) begin
            single[l].sum_neg = BLOCK_SUM_W'(mag_r1[g*PE_PER_GROUP+l]);
          end else begin
            single[l].sum_pos = BLOCK_SUM_W'(mag_r1[g*PE_PER_GROUP+l]);
          end
        end
        single[l].top[0].pos = {CHUNK_SEL_W'(red_chunk_r1_q[g]), LANE_W'(l)};
      end
      for (int i = 0; i < PE_PER_GROUP / 2; i++) begin
        pair[i] = join_parts(single[2*i], single[2*i+1]);
      end
      for (int i = 0; i < PE_PER_GROUP / 4; i++) begin
        quad[i] = join_parts(pair[2*i], pair[2*i+1]);
      end
      group_r1[g] = join_parts(quad[0], quad[1]);
    end
  end

  // groups of one list position: 1, 2, 4 or 8 neighbours joined in a tree
  part_t [PE_GROUPS/2-1:0] join2_r1;
  part_t [PE_GROUPS/4-1:0] join4_r1;
  part_t join8_r1;
  part_t [L_MAX-1:0] block_r1;
  top_t [L_MAX-1:0] narrow_top_r1;

  always_comb begin
    for (int i = 0; i < PE_GROUPS / 2; i++) begin
      join2_r1[i] = join_parts(group_r1[2*i], group_r1[2*i+1]);
    end
    for (int i = 0; i < PE_GROUPS / 4; i++) begin
      join4_r1[i] = join_parts(join2_r1[2*i], join2_r1[2*i+1]);
    end
    join8_r1 = join_parts(join4_r1[0], join4_r1[1]);

    for (int p = 0; p < L_MAX; p++) begin
      case (red_group_log2_r1_q)
        2'd0: block_r1[p] = group_r1[p];
        2'd1: block_r1[p] = join2_r1[p%(PE_GROUPS/2)];
        2'd2: block_r1[p] = join4_r1[p%(PE_GROUPS/4)];
        default: block_r1[p] = join8_r1;
      endcase
      narrow_top_r1[p] = red_group_log2_r1_q[0] ? join2_r1[p%(PE_GROUPS/2)].top : group_r1[p].top;
    end
  end

  // running totals per list position

  lmt_leaf_red_t [L_MAX-1:0] total_q;
  lmt_leaf_red_t [L_MAX-1:0] total_next;
  logic [L_MAX-1:0][MINS-1:0] total_absent_q;
  logic [L_MAX-1:0][MINS-1:0] total_absent_next;

  always_comb begin
    top_t running;
    top_t merged;
    for (int p = 0; p < L_MAX; p++) begin
      for (int k = 0; k < MINS; k++) begin
        running[k].key = {total_absent_q[p][k], total_q[p].mag[k]};
        running[k].pos = total_q[p].pos[k];
      end
      // A leaf of up to 32 bits spans more than one block only with one or two
      // groups per path, and larger leaves are R0 and need no minima. So we
      // fold minima into the running total only from the narrow tree, which
      // keeps the running merge off the end of the eight-group join.
      merged = (red_first_r1_q || red_group_log2_r1_q[1]) ? block_r1[p].top :
          merge_top(running, narrow_top_r1[p]);

      total_next[p].hard = red_first_r1_q ? '0 : total_q[p].hard;
      total_next[p].sum_neg = sat_sum((BLOCK_SUM_W + 1)'(block_r1[p].sum_neg)
                                      + (red_first_r1_q ? '0 : (BLOCK_SUM_W + 1)'(total_q[p].sum_neg))
          );
      total_next[p].sum_pos = sat_sum((BLOCK_SUM_W + 1)'(block_r1[p].sum_pos)
                                      + (red_first_r1_q ? '0 : (BLOCK_SUM_W + 1)'(total_q[p].sum_pos))
          );
      for (int k = 0; k < MINS; k++) begin
        total_next[p].mag[k] = merged[k].key[MAG_W-1:0];
        total_next[p].pos[k] = merged[k].pos;
        total_absent_next[p][k] = merged[k].key[MAG_W];
      end
    end

    // hard decisions land at their chunk; chunks past 32 bits belong to R0 leaves
    for (int g = 0; g < PE_GROUPS; g++) begin
      for (int c = 0; c < LEAF_CHUNKS; c++) begin
        if ((red_chunk_r1_q[g] == CHUNK_W'(c)) && (red_lane_valid_r1_q[g*PE_PER_GROUP+:PE_PER_GROUP] != '0)) begin
          total_next[g>>red_group_log2_r1_q].hard[c*PE_PER_GROUP+:PE_PER_GROUP] =
              hard_r1[g*PE_PER_GROUP+:PE_PER_GROUP];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (red_valid_r1_q) begin
      total_q <= total_next;
      total_absent_q <= total_absent_next;
    end
  end

  // leaf done
  logic red_valid_q;
  lmt_leaf_t red_leaf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_valid_q <= 1'b0;
    end else begin
      red_valid_q <= red_valid_r1_q && red_last_r1_q && !seq_dp_start && !seq_dp_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (red_valid_r1_q && red_last_r1_q) begin
      red_leaf_q <= red_leaf_r1_q;
    end
  end

  assign red_pm_valid = red_valid_q;
  assign red_pm_leaf  = red_leaf_q;
  assign red_pm_red   = total_q;

endmodule
