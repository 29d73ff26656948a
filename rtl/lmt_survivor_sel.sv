// Survivor selection: merge of the ordered kept and alternative lists
//
// Stage one compares every kept child with every alternative child. A child's
// rank in the merged list is its own index plus the number of children of the
// other list that order before it, and kept children win ties, so the ranks
// are exact for any input. The survivors are the L children of rank below L,
// which we also find as the bitonic split min(kept[i], alt[L-1-i]), and they
// leave stage one with their ranks. Stage two places each survivor at its rank
// and subtracts the best PM.
module lmt_survivor_sel
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic [LIST_LOG_W-1:0] list_log2,

  input logic in_valid,
  input lmt_child_t [L_MAX-1:0] in_kept,
  input lmt_child_t [L_MAX-1:0] in_alt,

  output logic set_valid,
  output lmt_child_t [L_MAX-1:0] set_child,
  output logic [L_MAX-1:0][SLOT_W-1:0] set_rank,

  output logic out_valid,
  output lmt_child_t [L_MAX-1:0] out_child
);

  localparam int RANK_W = SLOT_W + 1;

  // stage one: pairwise order and ranks
  logic [L_MAX-1:0][L_MAX-1:0] kept_first;
  logic [L_MAX-1:0][RANK_W-1:0] kept_rank;
  logic [L_MAX-1:0][RANK_W-1:0] alt_rank;
  logic [SLOT_W-1:0] list_last;

  assign list_last = SLOT_W'((1 << list_log2) - 1);

  always_comb begin
    for (int i = 0; i < L_MAX; i++) begin
      for (int j = 0; j < L_MAX; j++) begin
        kept_first[i][j] = (child_key(in_kept[i]) <= child_key(in_alt[j]));
      end
    end
    for (int i = 0; i < L_MAX; i++) begin
      kept_rank[i] = RANK_W'(i);
      alt_rank[i]  = RANK_W'(i);
      for (int j = 0; j < L_MAX; j++) begin
        kept_rank[i] += RANK_W'(!kept_first[i][j]);
        alt_rank[i] += RANK_W'(kept_first[j][i]);
      end
    end
  end

  // bitonic split; positions past L take the unused ranks L to 7
  lmt_child_t [L_MAX-1:0] split_child;
  logic [L_MAX-1:0][SLOT_W-1:0] split_rank;
  logic [PM_W-1:0] best_pm;

  always_comb begin
    for (int i = 0; i < L_MAX; i++) begin
      logic [SLOT_W-1:0] partner;
      partner = list_last - SLOT_W'(i);
      split_child[i] = '0;
      split_rank[i] = SLOT_W'(i);
      if (SLOT_W'(i) <= list_last) begin
        if (kept_first[i][partner]) begin
          split_child[i] = in_kept[i];
          split_rank[i]  = kept_rank[i][SLOT_W-1:0];
        end else begin
          split_child[i] = in_alt[partner];
          split_rank[i]  = alt_rank[partner][SLOT_W-1:0];
        end
      end
    end
    best_pm = kept_first[0][0] ? in_kept[0].pm : in_alt[0].pm;
  end

  logic [PM_W-1:0] best_pm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid <= 1'b0;
    end else begin
      set_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      set_child <= split_child;
      set_rank  <= split_rank;
      best_pm_q <= best_pm;
    end
  end

  // stage two: place by rank and renormalize
  lmt_child_t [L_MAX-1:0] ordered;

  always_comb begin
    ordered = '0;
    for (int k = 0; k < L_MAX; k++) begin
      for (int i = 0; i < L_MAX; i++) begin
        if ((set_rank[i] == SLOT_W'(k)) && set_child[i].valid) begin
          ordered[k].valid  = 1'b1;
          ordered[k].pm     = set_child[i].pm - best_pm_q;
          ordered[k].alt    = set_child[i].alt;
          ordered[k].parent = set_child[i].parent;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= set_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (set_valid) begin
      out_child <= ordered;
    end
  end

endmodule
