// Path manager checks
module lmt_path_mgr_chk
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic seq_dp_start,
  input logic set_valid,
  input logic set_first_step,
  input lmt_child_t [L_MAX-1:0] set_child,
  input logic [L_MAX-1:0][SLOT_W-1:0] set_rank,
  input logic [L_MAX-1:0][SLOT_W-1:0] set_slot,
  input logic [L_MAX-1:0] pos_valid_q,
  input logic [L_MAX-1:0][SLOT_W-1:0] pos_slot_q,
  input logic [LIST_LOG_W-1:0] path_log2_q,
  input logic [L_MAX-1:0] slot_valid_q,
  input logic [L_MAX-1:0][SLOT_W-1:0] src_slot_q
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // slots in use for 1, 2, 4 and 8 paths: the first a of 0, 4, 2, 6, 1, 5, 3, 7
  function automatic logic [L_MAX-1:0] slots_in_use(input logic [LIST_LOG_W-1:0] log2_paths);
    case (log2_paths)
      2'd0: return 8'b0000_0001;
      2'd1: return 8'b0001_0001;
      2'd2: return 8'b0101_0101;
      default: return 8'b1111_1111;
    endcase
  endfunction

  logic [L_MAX-1:0] mapped_slots;

  always_comb begin
    mapped_slots = '0;
    for (int p = 0; p < L_MAX; p++) begin
      if (pos_valid_q[p]) begin
        mapped_slots[pos_slot_q[p]] = 1'b1;
      end
    end
  end

  // valid positions are 0 .. a-1, on distinct slots that are the first a in slot order
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pos_valid_q == L_MAX'((1 << (1 << path_log2_q)) - 1));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(
      mapped_slots
  ) == $countones(
      pos_valid_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mapped_slots == slot_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slot_valid_q == slots_in_use(
      path_log2_q
  ));

  // survivors of a step are distinct (parent, kind) pairs of valid parents on distinct slots
  for (genvar i = 0; i < L_MAX; i++) begin : g_set
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      set_valid && set_child[i].valid |-> pos_valid_q[set_child[i].parent]);
    for (genvar r = i + 1; r < L_MAX; r++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        set_valid && set_child[i].valid && set_child[r].valid
        |-> {set_child[i].parent, set_child[i].alt} != {set_child[r].parent, set_child[r].alt}
            && set_slot[i] != set_slot[r]);
    end
  end

  // The slot each position's path held when its leaf began. After every fork
  // step the composed source of a path's slot must name it.
  logic lineage_q;
  logic [L_MAX-1:0][SLOT_W-1:0] origin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lineage_q <= 1'b0;
    end else if (seq_dp_start) begin
      lineage_q <= 1'b0;
    end else if (set_valid) begin
      lineage_q <= 1'b1;
    end
  end

  // Next origins are built in a variable first, because Verilator let later
  // iterations of a loop of nonblocking writes to origin_q read earlier ones.
  logic [L_MAX-1:0][SLOT_W-1:0] origin_next;

  always_comb begin
    origin_next = origin_q;
    for (int i = 0; i < L_MAX; i++) begin
      if (set_child[i].valid) begin
        origin_next[set_rank[i]] = set_first_step ? pos_slot_q[set_child[i].parent]
                                                  : origin_q[set_child[i].parent];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (set_valid) begin
      origin_q <= origin_next;
    end
  end

  for (genvar p = 0; p < L_MAX; p++) begin : g_lineage
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lineage_q && pos_valid_q[p] |-> src_slot_q[pos_slot_q[p]] == origin_q[p]);
  end

endmodule

bind lmt_path_mgr lmt_path_mgr_chk u_lmt_path_mgr_chk (
  .clk(clk),
  .rst_n(rst_n),
  .seq_dp_start(seq_dp_start),
  .set_valid(set_valid),
  .set_first_step(set_first_step),
  .set_child(set_child),
  .set_rank(set_rank),
  .set_slot(set_slot),
  .pos_valid_q(pos_valid_q),
  .pos_slot_q(pos_slot_q),
  .path_log2_q(path_log2_q),
  .slot_valid_q(slot_valid_q),
  .src_slot_q(src_slot_q)
);
