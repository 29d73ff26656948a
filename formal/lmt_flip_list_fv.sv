// Candidate list against the rule: the eight smallest (gap, step) keys of the
// first attempt's candidates since the clear, ascending
//
// We watch one candidate, chosen freely when it arrives, and one key, chosen
// freely at reset. The watched candidate must stay in the list unless the
// list is full of smaller keys, the watched key must not be in the list unless
// it arrived, and the count must be the number of arrivals up to eight.
// Together these pin the list to the smallest keys.
module lmt_flip_list_fv
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic clear,
  input logic [FLIPS_W-1:0] attempt,
  input logic cand_valid,
  input logic [PM_W-1:0] cand_gap,
  input logic [STEP_W-1:0] cand_step,
  input logic [$clog2(FLIP_ENTRIES)-1:0] read_index,

  input logic watch_pick,
  input logic [PM_W+STEP_W-1:0] ghost_pick
);

  localparam int KEY_W = PM_W + STEP_W;
  localparam int ARRIVED_W = FLIPS_W;

  logic [STEP_W-1:0] read_step;
  logic [FLIPS_W-1:0] count;

  lmt_flip_list u_flip_list (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .attempt(attempt),
    .cand_valid(cand_valid),
    .cand_gap(cand_gap),
    .cand_step(cand_step),
    .read_index(read_index),
    .read_step(read_step),
    .count(count)
  );

  logic [FLIP_ENTRIES-1:0] valid;
  logic [FLIP_ENTRIES-1:0][KEY_W-1:0] entry;

  assign valid = u_flip_list.valid_q;
  assign entry = u_flip_list.entry_q;

  // reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // arrivals of the first attempt, with rising steps between clears
  logic record;
  logic [KEY_W-1:0] cand_key;
  logic [ARRIVED_W-1:0] arrived_q;
  logic [STEP_W-1:0] last_step_q;

  assign record = rst_n && !clear && cand_valid && (attempt == '0);
  assign cand_key = {cand_gap, cand_step};

  always_comb begin
    if (record && (arrived_q != '0)) begin
      assume (cand_step > last_step_q);
    end
  end

  // the watched candidate, the free key and the smallest key that has left
  logic watching_q;
  logic [KEY_W-1:0] watched_q;
  logic [KEY_W-1:0] ghost_q;
  logic ghost_arrived_q;
  logic lost_q;
  logic [KEY_W-1:0] lost_min_q;
  logic [KEY_W-1:0] leaving;

  assign leaving = (cand_key > entry[FLIP_ENTRIES-1]) ? cand_key : entry[FLIP_ENTRIES-1];

  always_ff @(posedge clk) begin
    if (!started) begin
      ghost_q <= ghost_pick;
    end
    if (!rst_n || clear) begin
      arrived_q <= '0;
      watching_q <= 1'b0;
      ghost_arrived_q <= 1'b0;
      lost_q <= 1'b0;
    end else if (record) begin
      if (arrived_q != '1) begin
        arrived_q <= arrived_q + 1'b1;
      end
      last_step_q <= cand_step;
      if (watch_pick && !watching_q) begin
        watching_q <= 1'b1;
        watched_q <= cand_key;
      end
      if (cand_key == ghost_q) begin
        ghost_arrived_q <= 1'b1;
      end
      if (valid[FLIP_ENTRIES-1] && (!lost_q || (leaving < lost_min_q))) begin
        lost_q <= 1'b1;
        lost_min_q <= leaving;
      end
    end
  end

  logic watched_in;
  logic ghost_in;

  always_comb begin
    watched_in = 1'b0;
    ghost_in = 1'b0;
    for (int k = 0; k < FLIP_ENTRIES; k++) begin
      watched_in |= valid[k] && (entry[k] == watched_q);
      ghost_in |= valid[k] && (entry[k] == ghost_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      // valid entries from 0 in strictly ascending order
      for (int k = 0; k + 1 < FLIP_ENTRIES; k++) begin
        if (valid[k+1]) begin
          assert (valid[k] && (entry[k] < entry[k+1]));
        end
      end

      // the count of arrivals up to eight
      assert (count == ((arrived_q < ARRIVED_W'(FLIP_ENTRIES)) ? arrived_q : FLIPS_W'(FLIP_ENTRIES)));
      assert (count == FLIPS_W'($countones(valid)));

      // every key that left is above every entry
      if (lost_q) begin
        for (int k = 0; k < FLIP_ENTRIES; k++) begin
          if (valid[k]) begin
            assert (entry[k] < lost_min_q);
          end
        end
      end

      // an arrival stays unless eight smaller keys are held, and nothing else gets in
      if (watching_q && !watched_in) begin
        assert (valid[FLIP_ENTRIES-1] && (entry[FLIP_ENTRIES-1] < watched_q));
      end
      if (!ghost_arrived_q) begin
        assert (!ghost_in);
      end

      // Helpers for the induction: entries, the watched key and the lost
      // minimum all arrived no later than the last step.
      assert (arrived_q != '0 || (!watching_q && !lost_q && valid == '0 && !ghost_arrived_q));
      assert (!lost_q || (arrived_q > ARRIVED_W'(FLIP_ENTRIES)));
      assert (!watching_q || (watched_q[STEP_W-1:0] <= last_step_q));
      assert (!lost_q || (lost_min_q[STEP_W-1:0] <= last_step_q));
      for (int k = 0; k < FLIP_ENTRIES; k++) begin
        if (valid[k]) begin
          assert (entry[k][STEP_W-1:0] <= last_step_q);
        end
      end

      // read port
      if (valid[read_index]) begin
        assert (read_step == entry[read_index][STEP_W-1:0]);
      end
    end
  end

endmodule
