// Duplicate check of hit records
//
// Every hit record is compared in one cycle against the hits already in the
// table, one comparator per entry, and a match names the candidate of the
// earliest equal hit. The hit then takes the next free entry, so the table
// holds the first eight hits of the search, and later hits go unchecked.
module lmt_search_dup
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // search start
  input logic rec_init_go,

  // hit to check
  input logic rec_dup_check,
  input logic [A_MAX_DL-1:0] rec_dup_payload,
  input logic [CAND_W-1:0] rec_dup_cand,

  // result of the check
  output logic dup_rec_found,
  output logic dup_rec_full,
  output logic [CAND_W-1:0] dup_rec_cand
);

  localparam int DUP_IDX_W = $clog2(DUP_ENTRIES);

  // duplicate table, filled in dispatch order
  logic [DUP_ENTRIES-1:0] dup_used_q;
  logic [DUP_ENTRIES-1:0][A_MAX_DL-1:0] dup_payload_q;
  logic [DUP_ENTRIES-1:0][CAND_W-1:0] dup_cand_q;

  logic [DUP_ENTRIES-1:0] dup_match;
  logic dup_found;
  logic [DUP_IDX_W-1:0] dup_first;
  logic [DUP_IDX_W-1:0] dup_free;
  logic dup_full;

  assign dup_full = &dup_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dup_used_q <= '0;
    end else begin
      if (rec_init_go) begin
        dup_used_q <= '0;
      end
      if (rec_dup_check && !dup_full) begin
        dup_used_q[dup_free] <= 1'b1;
      end
    end
  end

  // one comparator per table entry
  always_comb begin
    for (int entry = 0; entry < DUP_ENTRIES; entry++) begin
      dup_match[entry] = dup_used_q[entry] && (dup_payload_q[entry] == rec_dup_payload);
    end
  end

  // The table fills from entry 0, so the lowest matching entry is the earliest hit.
  always_comb begin
    dup_found = 1'b0;
    dup_first = '0;
    dup_free  = '0;
    for (int entry = DUP_ENTRIES - 1; entry >= 0; entry--) begin
      if (dup_match[entry]) begin
        dup_found = 1'b1;
        dup_first = DUP_IDX_W'(entry);
      end
      if (!dup_used_q[entry]) begin
        dup_free = DUP_IDX_W'(entry);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rec_dup_check && !dup_full) begin
      dup_payload_q[dup_free] <= rec_dup_payload;
      dup_cand_q[dup_free] <= rec_dup_cand;
    end
  end

  assign dup_rec_found = dup_found;
  assign dup_rec_full  = dup_full;
  assign dup_rec_cand  = dup_cand_q[dup_first];

endmodule
