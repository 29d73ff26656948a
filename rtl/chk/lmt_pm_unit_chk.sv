// PM unit handshake and list checks
module lmt_pm_unit_chk
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic seq_dp_abort,
  input logic discard_q,
  input logic pm_crc_dec_valid,
  input logic crc_pm_dec_ready,
  input lmt_dec_t pm_crc_dec,
  input logic queue_push,
  input logic queue_in_ready,
  input logic leaf_commit,
  input logic [L_MAX-1:0] pos_valid_q,
  input logic [L_MAX-1:0][SLOT_W-1:0] pos_slot_q,
  input logic [LIST_LOG_W-1:0] path_log2_q
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // decisions held until taken, unless an abort empties the queue
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_crc_dec_valid && !crc_pm_dec_ready && !seq_dp_abort
    |=> (pm_crc_dec_valid && $stable(
      pm_crc_dec
  )) || discard_q);

  // the sequencer hold leaves room for every leaf in flight
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_push |-> queue_in_ready);

  // no leaf commits while an aborted job empties its queue
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) leaf_commit |-> !discard_q);

  // list position to slot map is a permutation of the valid slots
  for (genvar p = 0; p < L_MAX; p++) begin : g_pos
    for (genvar r = p + 1; r < L_MAX; r++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        pos_valid_q[p] && pos_valid_q[r] |-> pos_slot_q[p] != pos_slot_q[r]);
    end
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pos_valid_q[p] |-> (p >> path_log2_q) == 0);
  end

endmodule

bind lmt_pm_unit lmt_pm_unit_chk u_lmt_pm_unit_chk (
  .clk(clk),
  .rst_n(rst_n),
  .seq_dp_abort(seq_dp_abort),
  .discard_q(discard_q),
  .pm_crc_dec_valid(pm_crc_dec_valid),
  .crc_pm_dec_ready(crc_pm_dec_ready),
  .pm_crc_dec(pm_crc_dec),
  .queue_push(queue_push),
  .queue_in_ready(queue_in_ready),
  .leaf_commit(leaf_commit),
  .pos_valid_q(pos_valid_q),
  .pos_slot_q(pos_slot_q),
  .path_log2_q(path_log2_q)
);
