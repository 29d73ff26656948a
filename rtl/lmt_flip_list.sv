// Retry candidates of a job: the fork steps with the smallest PM gaps
//
// The list holds up to eight (gap, step) entries in ascending order. A new
// candidate is compared with every entry at once and lands after all entries
// whose gap is not larger, so an equal gap keeps the earlier step first; the
// entries behind it shift down and entry 7 falls off. The list is cleared at a
// job's first attempt and only that attempt records.
module lmt_flip_list
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // clear at the start of a job's first attempt
  input logic clear,

  // candidate of the last fork step
  input logic [FLIPS_W-1:0] attempt,
  input logic cand_valid,
  input logic [PM_W-1:0] cand_gap,
  input logic [STEP_W-1:0] cand_step,

  // retry step of an attempt, and the entry count
  input logic [$clog2(FLIP_ENTRIES)-1:0] read_index,
  output logic [STEP_W-1:0] read_step,
  output logic [FLIPS_W-1:0] count
);

  typedef struct packed {
    logic [PM_W-1:0]   gap;
    logic [STEP_W-1:0] step;
  } lmt_flip_entry_t;

  logic [FLIP_ENTRIES-1:0] valid_q;
  lmt_flip_entry_t [FLIP_ENTRIES-1:0] entry_q;
  logic [FLIPS_W-1:0] count_q;

  // one comparison per entry
  logic insert;
  logic [FLIP_ENTRIES-1:0] after;
  logic dropped;
  lmt_flip_entry_t cand;

  assign insert = cand_valid && (attempt == '0);
  assign cand   = '{gap: cand_gap, step: cand_step};

  always_comb begin
    for (int i = 0; i < FLIP_ENTRIES; i++) begin
      after[i] = valid_q[i] && (entry_q[i].gap <= cand_gap);
    end
  end

  assign dropped = after[FLIP_ENTRIES-1];

  // insertion and shift, from the entry above each one
  logic [FLIP_ENTRIES-1:0] after_above;
  logic [FLIP_ENTRIES-1:0] valid_above;
  lmt_flip_entry_t [FLIP_ENTRIES-1:0] entry_above;
  logic [FLIP_ENTRIES-1:0] valid_next;
  lmt_flip_entry_t [FLIP_ENTRIES-1:0] entry_next;

  assign after_above = {after[FLIP_ENTRIES-2:0], 1'b1};
  assign valid_above = {valid_q[FLIP_ENTRIES-2:0], 1'b0};
  assign entry_above = {entry_q[FLIP_ENTRIES-2:0], cand};

  always_comb begin
    for (int i = 0; i < FLIP_ENTRIES; i++) begin
      if (after[i]) begin
        valid_next[i] = valid_q[i];
        entry_next[i] = entry_q[i];
      end else if (after_above[i]) begin
        valid_next[i] = 1'b1;
        entry_next[i] = cand;
      end else begin
        valid_next[i] = valid_above[i];
        entry_next[i] = entry_above[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      count_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
      count_q <= '0;
    end else if (insert && !dropped) begin
      valid_q <= valid_next;
      if (!valid_q[FLIP_ENTRIES-1]) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // The entries are reset although only valid ones are read, so that a
  // gate-level run from X never compares an unknown gap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (insert && !dropped && !clear) begin
      entry_q <= entry_next;
    end
  end

  assign read_step = entry_q[read_index].step;
  assign count = count_q;

endmodule
