// Two child sorters feeding survivor selection, as in the PM unit
module lmt_list_sel_harness
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [LIST_LOG_W-1:0] list_log2,
  input logic in_valid,
  input logic in_retry,
  input lmt_child_t [L_MAX-1:0] in_kept,
  input lmt_child_t [L_MAX-1:0] in_alt,
  output logic sort_valid,
  output lmt_child_t [L_MAX-1:0] sort_kept,
  output lmt_child_t [L_MAX-1:0] sort_alt,
  output logic set_valid,
  output lmt_child_t [L_MAX-1:0] set_child,
  output logic [L_MAX-1:0][SLOT_W-1:0] set_rank,
  output logic set_cand,
  output logic [PM_W-1:0] set_gap,
  output logic out_valid,
  output lmt_child_t [L_MAX-1:0] out_child
);

  logic [LIST_LOG_W-1:0] list_log2_q;
  logic retry_q;
  logic unused_alt_valid;

  always_ff @(posedge clk) begin
    list_log2_q <= list_log2;
    retry_q <= in_retry;
  end

  lmt_child_sort u_sort_kept (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_child(in_kept),
    .out_valid(sort_valid),
    .out_child(sort_kept)
  );

  lmt_child_sort u_sort_alt (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_child(in_alt),
    .out_valid(unused_alt_valid),
    .out_child(sort_alt)
  );

  lmt_survivor_sel u_survivor_sel (
    .clk(clk),
    .rst_n(rst_n),
    .list_log2(list_log2_q),
    .in_valid(sort_valid),
    .in_retry(retry_q),
    .in_kept(sort_kept),
    .in_alt(sort_alt),
    .set_valid(set_valid),
    .set_child(set_child),
    .set_rank(set_rank),
    .set_cand(set_cand),
    .set_gap(set_gap),
    .out_valid(out_valid),
    .out_child(out_child)
  );

endmodule
