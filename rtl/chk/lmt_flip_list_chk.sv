// Retry candidate list checks
module lmt_flip_list_chk
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic clear,
  input logic [FLIPS_W-1:0] attempt,
  input logic cand_valid,
  input logic [PM_W-1:0] cand_gap,
  input logic [STEP_W-1:0] cand_step,
  input logic insert,
  input logic dropped,
  input logic [FLIP_ENTRIES-1:0] valid_q,
  input logic [FLIP_ENTRIES-1:0][PM_W+STEP_W-1:0] entry_q,
  input logic [FLIPS_W-1:0] count_q
);

  localparam int KEY_W = PM_W + STEP_W;

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic [KEY_W-1:0] cand_key;

  assign cand_key = {cand_gap, cand_step};

  // count and valid entries agree, valid entries from 0
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    count_q <= FLIPS_W'(FLIP_ENTRIES) && count_q == FLIPS_W'($countones(
      valid_q
  )));

  // ascending (gap, step), steps distinct
  for (genvar i = 0; i + 1 < FLIP_ENTRIES; i++) begin : g_order
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid_q[i+1] |-> valid_q[i] && entry_q[i] < entry_q[i+1]);
  end

  // a dropped candidate's gap is at least entry 7's
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    insert && dropped |-> valid_q[FLIP_ENTRIES-1]
                          && entry_q[FLIP_ENTRIES-1][KEY_W-1:STEP_W] <= cand_gap);

  // nothing recorded past the first attempt
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    insert == (cand_valid && attempt == '0));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    attempt != '0 && !clear |=> $stable(
      valid_q
  ) && $stable(
      entry_q
  ) && $stable(
      count_q
  ));

  // Steps arrive in increasing order between clears, and the list holds the
  // smallest keys: every entry is below every candidate that was dropped or
  // fell off since the clear, and an inserted one is in the list.
  logic seen_q;
  logic [STEP_W-1:0] last_step_q;
  logic lost_q;
  logic [KEY_W-1:0] lost_min_q;
  logic [KEY_W-1:0] leaving;
  logic [KEY_W-1:0] inserted_q;
  logic kept_q;
  logic found;

  assign leaving = dropped ? cand_key : entry_q[FLIP_ENTRIES-1];

  always @(posedge clk) begin
    kept_q <= 1'b0;
    if (!rst_n || clear) begin
      seen_q <= 1'b0;
      lost_q <= 1'b0;
    end else if (insert) begin
      seen_q <= 1'b1;
      last_step_q <= cand_step;
      kept_q <= !dropped;
      inserted_q <= cand_key;
      if (valid_q[FLIP_ENTRIES-1] && (!lost_q || (leaving < lost_min_q))) begin
        lost_q <= 1'b1;
        lost_min_q <= leaving;
      end
    end
  end

  always_comb begin
    found = 1'b0;
    for (int i = 0; i < FLIP_ENTRIES; i++) begin
      found |= valid_q[i] && (entry_q[i] == inserted_q);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    insert && seen_q |-> cand_step > last_step_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) kept_q |-> found);
  for (genvar i = 0; i < FLIP_ENTRIES; i++) begin : g_smallest
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lost_q && valid_q[i] |-> entry_q[i] < lost_min_q);
  end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    lost_q |-> valid_q[FLIP_ENTRIES-1]);

endmodule

bind lmt_flip_list lmt_flip_list_chk u_lmt_flip_list_chk (
  .clk(clk),
  .rst_n(rst_n),
  .clear(clear),
  .attempt(attempt),
  .cand_valid(cand_valid),
  .cand_gap(cand_gap),
  .cand_step(cand_step),
  .insert(insert),
  .dropped(dropped),
  .valid_q(valid_q),
  .entry_q(entry_q),
  .count_q(count_q)
);
