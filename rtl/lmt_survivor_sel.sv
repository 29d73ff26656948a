// Survivor selection: merge of the ordered kept and alternative lists
//
// Batcher's odd-even merge of the two ordered lists, pruned to the first L_MAX
// outputs, runs two compare-exchange levels in each of two stages. Beside the
// first two levels, the split comparisons of kept[i] with alt[L-1-i] at the
// job's list size give the survivor set a cycle before the network has ordered
// it. Every entry carries its split position through the network, so stage two
// reads the survivors' ranks off the network outputs and subtracts the best PM.
// In a retry step the PM unit has complemented every valid child, so the same
// network picks the L worst children, worst first, and we turn them round and
// complement them back at the outputs.
module lmt_survivor_sel
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic [LIST_LOG_W-1:0] list_log2,

  input logic in_valid,
  input logic in_retry,
  input lmt_child_t [L_MAX-1:0] in_kept,
  input lmt_child_t [L_MAX-1:0] in_alt,

  output logic set_valid,
  output lmt_child_t [L_MAX-1:0] set_child,
  output logic [L_MAX-1:0][SLOT_W-1:0] set_rank,
  output logic set_cand,
  output logic [PM_W-1:0] set_gap,

  output logic out_valid,
  output lmt_child_t [L_MAX-1:0] out_child
);

  localparam int NET_W = 2 * L_MAX;
  localparam int LEVELS = $clog2(NET_W);
  localparam int STAGE_LEVELS = LEVELS / 2;
  // the second stage's levels compare positions below L_MAX + 2 only
  localparam int HELD = L_MAX + (L_MAX >> STAGE_LEVELS);

  typedef struct packed {
    lmt_child_t child;
    logic [SLOT_W-1:0] split_pos;
  } merge_entry_t;

  typedef merge_entry_t [NET_W-1:0] merge_net_t;
  typedef merge_entry_t [1:0] merge_pair_t;

  // compare-exchange, smaller key low; equal keys stay where they are
  function automatic merge_pair_t compare_exchange(input merge_entry_t low,
                                                   input merge_entry_t high);
    if (child_key(high.child) < child_key(low.child)) begin
      return {low, high};
    end
    return {high, low};
  endfunction

  // One level of the merge at distance d. The first level compares the two
  // lists position by position, and every later level compares p with p + d
  // where p has bit d set. A compare-exchange whose low position is L_MAX or
  // above feeds no output, so it is left out.
  function automatic merge_net_t merge_level(input merge_net_t net, input int distance);
    merge_net_t next;
    next = net;
    for (int low = 0; low < L_MAX; low++) begin
      if ((distance == L_MAX) || ((low & distance) != 0)) begin
        {next[low+distance], next[low]} = compare_exchange(net[low], net[low+distance]);
      end
    end
    return next;
  endfunction

  // a valid child of a retry step back in the PM and index domain
  function automatic lmt_child_t uncomplement(input lmt_child_t child);
    lmt_child_t result;
    result = child;
    if (child.valid) begin
      result.pm = ~child.pm;
      result.alt = ~child.alt;
      result.parent = ~child.parent;
    end
    return result;
  endfunction

  // stage one: split comparisons at the job's list size
  logic [SLOT_W-1:0] list_last;
  lmt_child_t [L_MAX-1:0] partner;
  logic [L_MAX-1:0] kept_wins;
  lmt_child_t [L_MAX-1:0] split_child;
  logic [L_MAX-1:0] alt_mask;
  logic [SLOT_W-1:0] alt_count;

  assign list_last = SLOT_W'((1 << list_log2) - 1);

  always_comb begin
    for (int i = 0; i < L_MAX; i++) begin
      // partner alt[L-1-i], by list size
      partner[i] = in_alt[L_MAX-1-i];
      for (int size_log2 = 0; size_log2 < $clog2(L_MAX); size_log2++) begin
        if ((list_log2 == LIST_LOG_W'(size_log2)) && (i < (1 << size_log2))) begin
          partner[i] = in_alt[(1<<size_log2)-1-i];
        end
      end
      kept_wins[i] = (SLOT_W'(i) <= list_last) && (child_key(in_kept[i]) <= child_key(partner[i]));
      split_child[i] = '0;
      if (SLOT_W'(i) <= list_last) begin
        split_child[i] = kept_wins[i] ? in_kept[i] : partner[i];
        if (in_retry) begin
          split_child[i] = uncomplement(split_child[i]);
        end
      end
      alt_mask[i] = in_alt[i].valid;
    end

    // valid alternatives, for the ranks of invalid survivors
    alt_count = SLOT_W'($countones(alt_mask));
  end

  // The kept children win the split comparisons up to position a - 1, so the
  // best discarded child is kept[a] or alt[L-a], the partner of position a - 1.
  // Both count as invalid past the list.
  logic [L_MAX:0] wins_ext;
  lmt_child_t [L_MAX:0] kept_ext;
  lmt_child_t discard_kept;
  lmt_child_t discard_alt;

  assign wins_ext = {1'b0, kept_wins};

  always_comb begin
    kept_ext = {lmt_child_t'('0), in_kept};
    for (int i = 0; i < L_MAX; i++) begin
      if (SLOT_W'(i) > list_last) begin
        kept_ext[i] = '0;
      end
    end
    discard_kept = wins_ext[0] ? '0 : in_kept[0];
    discard_alt  = '0;
    for (int i = 0; i < L_MAX; i++) begin
      if (wins_ext[i] && !wins_ext[i+1]) begin
        discard_kept = kept_ext[i+1];
        discard_alt  = partner[i];
      end
    end
  end

  // stage one: first two levels of the merge
  merge_net_t first_net;

  always_comb begin
    for (int i = 0; i < L_MAX; i++) begin
      first_net[i].child = in_kept[i];
      first_net[i].split_pos = SLOT_W'(i);
      first_net[L_MAX+i].child = in_alt[i];
      first_net[L_MAX+i].split_pos = list_last - SLOT_W'(i);
    end
    for (int level = 0; level < STAGE_LEVELS; level++) begin
      first_net = merge_level(first_net, L_MAX >> level);
    end
  end

  merge_entry_t [HELD-1:0] held_q;
  logic [SLOT_W-1:0] list_last_q;
  logic [SLOT_W-1:0] alt_count_q;
  logic retry_q;
  lmt_child_t discard_kept_q;
  lmt_child_t discard_alt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid <= 1'b0;
    end else begin
      set_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      set_child      <= split_child;
      held_q         <= first_net[HELD-1:0];
      list_last_q    <= list_last;
      alt_count_q    <= alt_count;
      retry_q        <= in_retry;
      discard_kept_q <= discard_kept;
      discard_alt_q  <= discard_alt;
    end
  end

  // stage two: last two levels of the merge
  merge_net_t second_net;
  merge_entry_t [L_MAX-1:0] merged;

  always_comb begin
    second_net = '0;
    second_net[HELD-1:0] = held_q;
    for (int level = STAGE_LEVELS; level < LEVELS; level++) begin
      second_net = merge_level(second_net, L_MAX >> level);
    end
    merged = second_net[L_MAX-1:0];
  end

  // Survivor ranks from the outputs. Invalid children leave the network in no
  // fixed order, so an invalid survivor, always a kept child because kept wins
  // ties, takes its index plus the number of valid alternatives, its place in
  // a stable merge. Positions past L take ranks L to 7. A retry step turns the
  // valid ranks round within the list.
  logic [L_MAX-1:0][SLOT_W-1:0] merged_rank;
  logic [SLOT_W-1:0] rank_mask;

  // The turned rank L - 1 - k is k XOR (L - 1). The mask comes from registers,
  // so it adds nothing to the rank path into the next step's front.
  assign rank_mask = retry_q ? list_last_q : '0;

  always_comb begin
    for (int i = 0; i < L_MAX; i++) begin
      merged_rank[i] = '0;
      for (int k = 0; k < L_MAX; k++) begin
        if (merged[k].child.valid && (SLOT_W'(k) <= list_last_q)
            && (merged[k].split_pos == SLOT_W'(i))) begin
          merged_rank[i] |= SLOT_W'(k) ^ rank_mask;
        end
      end
      if (set_child[i].valid) begin
        set_rank[i] = merged_rank[i];
      end else if (SLOT_W'(i) <= list_last_q) begin
        set_rank[i] = SLOT_W'(i) + alt_count_q;
      end else begin
        set_rank[i] = SLOT_W'(i);
      end
    end
  end

  // last output's PM before renormalization: the worst survivor, or in a
  // retry step the best one in complement
  logic [PM_W-1:0] last_pm;

  always_comb begin
    last_pm = merged[0].child.pm;
    for (int size_log2 = 1; size_log2 <= $clog2(L_MAX); size_log2++) begin
      if (list_last_q == SLOT_W'((1 << size_log2) - 1)) begin
        last_pm = merged[(1<<size_log2)-1].child.pm;
      end
    end
  end

  // candidate gap: best discarded PM less the worst survivor's
  logic discard_valid;
  logic [PM_W-1:0] discard_pm;

  always_comb begin
    if (child_key(discard_kept_q) <= child_key(discard_alt_q)) begin
      discard_valid = discard_kept_q.valid;
      discard_pm = discard_kept_q.pm;
    end else begin
      discard_valid = discard_alt_q.valid;
      discard_pm = discard_alt_q.pm;
    end
  end

  // qualified by set_valid, so that the flag is known after reset while the
  // data registers behind it are not
  assign set_cand = set_valid && discard_valid && (discard_pm != PM_MAX) && !retry_q;
  assign set_gap  = discard_pm - last_pm;

  // stage two: renormalize by the first output, or in a retry step reverse the
  // outputs by list size and renormalize by the last one in complement
  logic [PM_W-1:0] best_pm;
  merge_entry_t [L_MAX-1:0] reversed;
  lmt_child_t [L_MAX-1:0] ordered;

  always_comb begin
    for (int k = 0; k < L_MAX; k++) begin
      reversed[k] = merged[k];
      for (int size_log2 = 0; size_log2 <= $clog2(L_MAX); size_log2++) begin
        if ((list_last_q == SLOT_W'((1 << size_log2) - 1)) && (k < (1 << size_log2))) begin
          reversed[k] = merged[(1<<size_log2)-1-k];
        end
      end
    end
  end

  always_comb begin
    best_pm = merged[0].child.pm;
    for (int k = 0; k < L_MAX; k++) begin
      ordered[k] = '0;
      if (retry_q) begin
        if (reversed[k].child.valid && (SLOT_W'(k) <= list_last_q)) begin
          ordered[k].valid  = 1'b1;
          ordered[k].pm     = last_pm - reversed[k].child.pm;
          ordered[k].alt    = ~reversed[k].child.alt;
          ordered[k].parent = ~reversed[k].child.parent;
        end
      end else if (merged[k].child.valid && (SLOT_W'(k) <= list_last_q)) begin
        ordered[k].valid  = 1'b1;
        ordered[k].pm     = merged[k].child.pm - best_pm;
        ordered[k].alt    = merged[k].child.alt;
        ordered[k].parent = merged[k].child.parent;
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
