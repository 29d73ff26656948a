// Survivor selection checks, in ordinary and retry steps
module lmt_survivor_sel_chk
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [LIST_LOG_W-1:0] list_log2,
  input logic in_valid,
  input logic in_retry,
  input lmt_child_t [L_MAX-1:0] in_kept,
  input lmt_child_t [L_MAX-1:0] in_alt,
  input logic set_valid,
  input lmt_child_t [L_MAX-1:0] set_child,
  input logic [L_MAX-1:0][SLOT_W-1:0] set_rank,
  input logic set_cand,
  input logic [PM_W-1:0] set_gap,
  input logic out_valid,
  input lmt_child_t [L_MAX-1:0] out_child
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // inputs in key order
  for (genvar k = 0; k + 1 < L_MAX; k++) begin : g_in
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_valid |-> child_key(
        in_kept[k]
    ) <= child_key(
        in_kept[k+1]
    ) && child_key(
        in_alt[k]
    ) <= child_key(
        in_alt[k+1]
    ));
  end

  // set ranks are a permutation, and a lower rank never has a larger key
  for (genvar i = 0; i < L_MAX; i++) begin : g_set
    for (genvar r = 0; r < L_MAX; r++) begin : g_other
      if (i != r) begin : g_pair
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          set_valid |-> set_rank[i] != set_rank[r]);
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          set_valid && set_child[r].valid && (set_rank[i] < set_rank[r])
          |-> set_child[i].valid && child_key(
            set_child[i]
        ) < child_key(
            set_child[r]
        ));
      end
    end
  end

  // survivors in strict key order, renormalized to the first, distinct (parent, kind)
  for (genvar k = 0; k < L_MAX; k++) begin : g_out
    if (k + 1 < L_MAX) begin : g_next
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        out_valid && out_child[k+1].valid
        |-> out_child[k].valid && child_key(
          out_child[k]
      ) < child_key(
          out_child[k+1]
      ));
    end
    for (genvar r = k + 1; r < L_MAX; r++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        out_valid && out_child[k].valid && out_child[r].valid
        |-> {out_child[k].parent, out_child[k].alt} != {out_child[r].parent, out_child[r].alt});
    end
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid && out_child[k].valid |-> (k >> $past(
        list_log2, 2
    )) == 0);
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid && out_child[0].valid |-> out_child[0].pm == '0);

  // Exact merge: ranks over all children by key, ties to the lower index. A
  // retry step's children arrive complemented, so its first L by rank are the
  // L worst, which we turn round and complement back.
  localparam int CHILDREN = 2 * L_MAX;

  lmt_child_t [CHILDREN-1:0] every_child;
  lmt_child_t [L_MAX-1:0] survivor;
  lmt_child_t [L_MAX-1:0] chosen;
  lmt_child_t [L_MAX-1:0] expected_child;
  logic [PM_W-1:0] boundary_pm;
  logic discarded_valid;
  logic [PM_W-1:0] discarded_pm;
  int child_rank[CHILDREN];
  int window_rank[CHILDREN];
  int valid_count;
  logic distinct;

  always_comb begin
    every_child = {in_alt, in_kept};
    distinct = 1'b1;
    valid_count = 0;
    for (int c = 0; c < CHILDREN; c++) begin
      child_rank[c] = 0;
      valid_count += int'(every_child[c].valid);
      for (int d = 0; d < CHILDREN; d++) begin
        if ((child_key(every_child[d]) < child_key(every_child[c]))
            || ((child_key(every_child[d]) == child_key(every_child[c])) && (d < c))) begin
          child_rank[c] += 1;
        end
        if ((d != c) && every_child[c].valid && (every_child[d] == every_child[c])) begin
          distinct = 1'b0;
        end
      end
    end
    // The candidate's ranks count the first L entries of each list only, the
    // ones the PM unit fills.
    survivor = '0;
    boundary_pm = '0;
    discarded_valid = 1'b0;
    discarded_pm = '0;
    for (int c = 0; c < CHILDREN; c++) begin
      window_rank[c] = 0;
      for (int d = 0; d < CHILDREN; d++) begin
        if ((((d % L_MAX) >> list_log2) == 0)
            && ((child_key(every_child[d]) < child_key(every_child[c]))
            || ((child_key(every_child[d]) == child_key(every_child[c])) && (d < c)))) begin
          window_rank[c] += 1;
        end
      end
      if (every_child[c].valid && (((c % L_MAX) >> list_log2) == 0)) begin
        if (window_rank[c] == (1 << list_log2) - 1) begin
          boundary_pm = every_child[c].pm;
        end
        if (window_rank[c] == (1 << list_log2)) begin
          discarded_valid = 1'b1;
          discarded_pm = every_child[c].pm;
        end
      end
    end
    for (int k = 0; k < L_MAX; k++) begin
      for (int c = 0; c < CHILDREN; c++) begin
        if (every_child[c].valid && (child_rank[c] == k) && ((k >> list_log2) == 0)) begin
          survivor[k] = every_child[c];
        end
      end
    end
    chosen = survivor;
    if (in_retry) begin
      for (int k = 0; k < L_MAX; k++) begin
        if ((k >> list_log2) == 0) begin
          chosen[k] = survivor[(1<<list_log2)-1-k];
          chosen[k].pm = ~chosen[k].pm;
          chosen[k].alt = ~chosen[k].alt;
          chosen[k].parent = ~chosen[k].parent;
        end
      end
    end
    expected_child = chosen;
    for (int k = L_MAX - 1; k >= 0; k--) begin
      expected_child[k].pm = expected_child[k].pm - expected_child[0].pm;
    end
  end

  // A retry step was a candidate of the first attempt, so it has more than L
  // valid children, and the reversal by list size needs at least L.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid && in_retry |-> valid_count >= (1 << list_log2));

  // candidate gap of an ordinary step: rank L less rank L - 1, unless rank L is saturated
  logic expected_cand;
  logic [PM_W-1:0] expected_gap;
  logic expected_cand_q;
  logic [PM_W-1:0] expected_gap_q;

  assign expected_cand = !in_retry && discarded_valid && (discarded_pm != PM_MAX);
  assign expected_gap = discarded_pm - boundary_pm;

  always @(posedge clk) begin
    expected_cand_q <= expected_cand;
    expected_gap_q  <= expected_gap;
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    set_valid |-> set_cand == expected_cand_q && (!set_cand || set_gap == expected_gap_q));

  for (genvar k = 0; k < L_MAX; k++) begin : g_exact
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_valid |=> ##1
      out_child[k].valid == $past(expected_child[k].valid, 2)
      && (!out_child[k].valid || (out_child[k] == $past(expected_child[k], 2))));
  end

  // split set: the survivors a cycle early, in any order
  lmt_child_t [L_MAX-1:0] chosen_q;
  logic distinct_q;
  logic [L_MAX-1:0] set_mask;
  logic [L_MAX-1:0] survivor_mask;
  int set_copies[L_MAX];
  int survivor_copies[L_MAX];

  always @(posedge clk) begin
    chosen_q   <= chosen;
    distinct_q <= distinct;
  end

  always_comb begin
    for (int i = 0; i < L_MAX; i++) begin
      set_mask[i] = set_child[i].valid;
      survivor_mask[i] = chosen_q[i].valid;
      set_copies[i] = 0;
      survivor_copies[i] = 0;
      for (int r = 0; r < L_MAX; r++) begin
        if (set_child[r].valid && (set_child[r] == set_child[i])) begin
          set_copies[i] += 1;
        end
        if (chosen_q[r].valid && (chosen_q[r] == set_child[i])) begin
          survivor_copies[i] += 1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) set_valid |-> $countones(
      set_mask
  ) == $countones(
      survivor_mask
  ));

  for (genvar i = 0; i < L_MAX; i++) begin : g_split
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      set_valid && set_child[i].valid |-> set_copies[i] == survivor_copies[i]);

    // each survivor's rank is its place in the merge, for distinct valid children
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      set_valid && distinct_q && set_child[i].valid |-> chosen_q[set_rank[i]] == set_child[i]);
  end

  // as many survivors as valid children, up to L
  logic [L_MAX-1:0] in_kept_mask;
  logic [L_MAX-1:0] in_alt_mask;
  logic [L_MAX-1:0] out_mask;
  int in_count;
  int expected_count;

  always_comb begin
    for (int k = 0; k < L_MAX; k++) begin
      in_kept_mask[k] = in_kept[k].valid;
      in_alt_mask[k]  = in_alt[k].valid;
      out_mask[k]     = out_child[k].valid;
    end
    in_count = $countones(in_kept_mask) + $countones(in_alt_mask);
    expected_count = (in_count < (1 << list_log2)) ? in_count : (1 << list_log2);
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_valid |=> ##1 $countones(
      out_mask
  ) == $past(
      expected_count, 2
  ));

endmodule

bind lmt_survivor_sel lmt_survivor_sel_chk u_lmt_survivor_sel_chk (
  .clk(clk),
  .rst_n(rst_n),
  .list_log2(list_log2),
  .in_valid(in_valid),
  .in_retry(in_retry),
  .in_kept(in_kept),
  .in_alt(in_alt),
  .set_valid(set_valid),
  .set_child(set_child),
  .set_rank(set_rank),
  .set_cand(set_cand),
  .set_gap(set_gap),
  .out_valid(out_valid),
  .out_child(out_child)
);
