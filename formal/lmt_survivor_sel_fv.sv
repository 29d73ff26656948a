// Survivor selection against a rank reference, from two ordered child lists,
// in ordinary and retry steps
module lmt_survivor_sel_fv
  import lmt_pkg::*;
#(
  parameter int LIST_LOG2 = 2,
  // 1 checks retry steps, 0 ordinary ones
  parameter int RETRY = 0
) (
  input logic clk,
  input logic rst_n,

  input logic in_valid,
  input lmt_child_t [L_MAX-1:0] in_kept,
  input lmt_child_t [L_MAX-1:0] in_alt
);

  logic in_retry;

  assign in_retry = (RETRY != 0);

  localparam int LIST_SIZE = 1 << LIST_LOG2;
  localparam int CHILDREN = 2 * L_MAX;

  typedef lmt_child_t [L_MAX-1:0] child_list_t;

  logic set_valid;
  child_list_t set_child;
  logic [L_MAX-1:0][SLOT_W-1:0] set_rank;
  logic set_cand;
  logic [PM_W-1:0] set_gap;
  logic out_valid;
  child_list_t out_child;

  lmt_survivor_sel u_survivor_sel (
    .clk(clk),
    .rst_n(rst_n),
    .list_log2(LIST_LOG_W'(LIST_LOG2)),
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

  // both lists in key order, as the sorters deliver them, and children only
  // at the L list positions
  always_comb begin
    for (int k = LIST_SIZE; k < L_MAX; k++) begin
      assume (!in_kept[k].valid && !in_alt[k].valid);
    end
    for (int k = 0; k + 1 < L_MAX; k++) begin
      assume (child_key(in_kept[k]) <= child_key(in_kept[k+1]));
      assume (child_key(in_alt[k]) <= child_key(in_alt[k+1]));
    end
  end

  // In a retry step the PM unit has complemented the PM and child index of
  // every valid child, and the step was a candidate of the first attempt, so
  // it has more than L valid children. We allow any count from L up.
  lmt_child_t [CHILDREN-1:0] every_child;
  logic [$clog2(CHILDREN):0] valid_count;

  always_comb begin
    every_child = {in_alt, in_kept};
    valid_count = '0;
    for (int c = 0; c < CHILDREN; c++) begin
      if (every_child[c].valid) begin
        valid_count += 1'b1;
      end
      if (in_retry && every_child[c].valid) begin
        every_child[c].pm = ~every_child[c].pm;
        every_child[c].alt = ~every_child[c].alt;
        every_child[c].parent = ~every_child[c].parent;
      end
    end
    if (in_valid && in_retry) begin
      assume (valid_count >= ($clog2(CHILDREN) + 1)'(LIST_SIZE));
    end
  end

  // Reference: rank of every child among all of them by its own key, ties to
  // the lower index. An ordinary step keeps ranks 0 to L - 1, and a retry step
  // ranks V - L to V - 1 of its V valid children.
  logic [CHILDREN-1:0][$clog2(CHILDREN):0] rank;
  logic [$clog2(CHILDREN):0] first_rank;
  child_list_t survivor;
  child_list_t expected;
  lmt_child_t boundary;
  lmt_child_t discarded;
  logic expected_cand;
  logic [PM_W-1:0] expected_gap;
  logic distinct;

  assign first_rank = in_retry ? valid_count - ($clog2(CHILDREN) + 1)'(LIST_SIZE) : '0;

  always_comb begin
    distinct = 1'b1;
    for (int c = 0; c < CHILDREN; c++) begin
      rank[c] = '0;
      for (int d = 0; d < CHILDREN; d++) begin
        if ((child_key(every_child[d]) < child_key(every_child[c]))
            || ((child_key(every_child[d]) == child_key(every_child[c])) && (d < c))) begin
          rank[c] += 1'b1;
        end
        if ((d != c) && every_child[c].valid && (every_child[d] == every_child[c])) begin
          distinct = 1'b0;
        end
      end
    end
    survivor = '0;
    boundary = '0;
    discarded = '0;
    for (int c = 0; c < CHILDREN; c++) begin
      for (int k = 0; k < LIST_SIZE; k++) begin
        if (every_child[c].valid && (rank[c] == first_rank + k)) begin
          survivor[k] = every_child[c];
        end
      end
      if (every_child[c].valid && (rank[c] == LIST_SIZE - 1)) begin
        boundary = every_child[c];
      end
      if (every_child[c].valid && (rank[c] == LIST_SIZE)) begin
        discarded = every_child[c];
      end
    end
    expected = survivor;
    for (int k = L_MAX - 1; k >= 0; k--) begin
      expected[k].pm = expected[k].pm - expected[0].pm;
    end
  end

  assign expected_cand = !in_retry && discarded.valid && (discarded.pm != PM_MAX);
  assign expected_gap = discarded.pm - boundary.pm;

  logic [1:0] expected_valid_q;
  child_list_t [1:0] expected_q;
  child_list_t survivor_q;
  logic distinct_q;
  logic expected_cand_q;
  logic [PM_W-1:0] expected_gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q <= '0;
    end else begin
      expected_valid_q <= {expected_valid_q[0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    expected_q <= {expected_q[0], expected};
    survivor_q <= survivor;
    distinct_q <= distinct;
    expected_cand_q <= expected_cand;
    expected_gap_q <= expected_gap;
  end

  // reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // merge exact: the first L outputs are the L smallest children in key order
  always_comb begin
    if (rst_n) begin
      assert (out_valid == expected_valid_q[1]);
      if (out_valid) begin
        for (int k = 0; k < L_MAX; k++) begin
          assert (out_child[k].valid == expected_q[1][k].valid);
          if (expected_q[1][k].valid) begin
            assert (out_child[k] == expected_q[1][k]);
          end
        end
      end
    end
  end

  // split set: the survivors a cycle early, in any order
  logic [L_MAX-1:0] set_mask;
  logic [L_MAX-1:0] survivor_mask;
  logic [L_MAX-1:0][SLOT_W:0] set_copies;
  logic [L_MAX-1:0][SLOT_W:0] survivor_copies;

  always_comb begin
    for (int i = 0; i < L_MAX; i++) begin
      set_mask[i] = set_child[i].valid;
      survivor_mask[i] = survivor_q[i].valid;
      set_copies[i] = '0;
      survivor_copies[i] = '0;
      for (int r = 0; r < L_MAX; r++) begin
        if (set_child[r].valid && (set_child[r] == set_child[i])) begin
          set_copies[i] += 1'b1;
        end
        if (survivor_q[r].valid && (survivor_q[r] == set_child[i])) begin
          survivor_copies[i] += 1'b1;
        end
      end
    end
  end

  // candidate: the gap of an ordinary step with a valid, unsaturated rank L
  always_comb begin
    if (rst_n && set_valid) begin
      assert (set_cand == expected_cand_q);
      if (expected_cand_q) begin
        assert (set_gap == expected_gap_q);
      end
    end
  end

  always_comb begin
    if (rst_n && set_valid) begin
      assert ($countones(set_mask) == $countones(survivor_mask));
      for (int i = 0; i < L_MAX; i++) begin
        if (set_child[i].valid) begin
          assert (set_copies[i] == survivor_copies[i]);
        end
      end
    end
  end

  // Set ranks: a permutation, and each survivor's place in the merge. We check
  // them for distinct valid children only, as the PM unit makes them (one kind
  // and parent position each). Of two identical children the network may
  // order the copy that the split did not pick.
  always_comb begin
    if (rst_n && set_valid && distinct_q) begin
      for (int i = 0; i < L_MAX; i++) begin
        for (int r = i + 1; r < L_MAX; r++) begin
          assert (set_rank[i] != set_rank[r]);
        end
        if (set_child[i].valid) begin
          assert (survivor_q[set_rank[i]] == set_child[i]);
        end
      end
    end
  end

endmodule
