// Path manager: list positions to slots
//
// We take the survivor set from the first merge stage, a cycle before the
// merge has ordered it. A parent's kept child keeps the parent's slot when it
// survives, otherwise its alternative child does, and a parent's second
// surviving child takes the next free slot in the order 0, 4, 2, 6, 1, 5, 3, 7.
// Because the list never shrinks, the slots in use stay the first a of that
// order. The slot each path came from is composed over the fork steps of a
// leaf for the commit.
module lmt_path_mgr
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // job start: one path at slot 0
  input logic seq_dp_start,

  // survivor set of a fork step
  input logic set_valid,
  input logic set_first_step,
  input lmt_child_t [L_MAX-1:0] set_child,
  input logic [L_MAX-1:0][SLOT_W-1:0] set_rank,
  output logic [L_MAX-1:0][SLOT_W-1:0] set_slot,

  // list state after the last fork step
  output logic [L_MAX-1:0] pos_valid,
  output logic [L_MAX-1:0][SLOT_W-1:0] pos_slot,
  output logic [LIST_LOG_W-1:0] path_log2,
  output logic [L_MAX-1:0] slot_valid,
  output logic [L_MAX-1:0][SLOT_W-1:0] src_slot
);

  localparam logic [L_MAX-1:0][SLOT_W-1:0] SLOT_ORDER = {
    3'd7, 3'd3, 3'd5, 3'd1, 3'd6, 3'd2, 3'd4, 3'd0
  };

  logic [L_MAX-1:0] pos_valid_q;
  logic [L_MAX-1:0][SLOT_W-1:0] pos_slot_q;
  logic [LIST_LOG_W-1:0] path_log2_q;
  logic [L_MAX-1:0] slot_valid_q;
  logic [L_MAX-1:0][SLOT_W-1:0] src_slot_q;

  // parents with a surviving kept child, and slots still held
  logic [L_MAX-1:0] kept_lives;
  logic [L_MAX-1:0] slot_held;
  logic [L_MAX-1:0] needs_slot;

  always_comb begin
    kept_lives = '0;
    for (int i = 0; i < L_MAX; i++) begin
      if (set_child[i].valid && !set_child[i].alt) begin
        kept_lives[set_child[i].parent] = 1'b1;
      end
    end
    slot_held = '0;
    for (int i = 0; i < L_MAX; i++) begin
      needs_slot[i] = set_child[i].valid && set_child[i].alt && kept_lives[set_child[i].parent];
      if (set_child[i].valid && !needs_slot[i]) begin
        slot_held[pos_slot_q[set_child[i].parent]] = 1'b1;
      end
    end
  end

  // k-th second child takes the k-th free slot in slot order
  logic [L_MAX-1:0] free_in_order;
  logic [L_MAX-1:0][SLOT_W-1:0] free_rank;
  logic [L_MAX-1:0][SLOT_W-1:0] need_rank;

  always_comb begin
    for (int j = 0; j < L_MAX; j++) begin
      free_in_order[j] = !slot_held[SLOT_ORDER[j]];
    end
    for (int j = 0; j < L_MAX; j++) begin
      free_rank[j] = '0;
      need_rank[j] = '0;
      for (int k = 0; k < j; k++) begin
        free_rank[j] += SLOT_W'(free_in_order[k]);
        need_rank[j] += SLOT_W'(needs_slot[k]);
      end
    end
    for (int i = 0; i < L_MAX; i++) begin
      set_slot[i] = pos_slot_q[set_child[i].parent];
      if (needs_slot[i]) begin
        set_slot[i] = '0;
        for (int j = 0; j < L_MAX; j++) begin
          if (free_in_order[j] && (free_rank[j] == need_rank[i])) begin
            set_slot[i] = SLOT_ORDER[j];
          end
        end
      end
    end
  end

  // new map, step source and composed source
  logic [L_MAX-1:0] pos_valid_next;
  logic [L_MAX-1:0][SLOT_W-1:0] pos_slot_next;
  logic [L_MAX-1:0] slot_valid_next;
  logic [L_MAX-1:0][SLOT_W-1:0] step_src;
  logic [L_MAX-1:0][SLOT_W-1:0] src_slot_next;
  logic [LIST_LOG_W-1:0] path_log2_next;

  always_comb begin
    pos_valid_next  = '0;
    pos_slot_next   = '0;
    slot_valid_next = '0;
    for (int q = 0; q < L_MAX; q++) begin
      step_src[q] = SLOT_W'(q);
    end
    for (int i = 0; i < L_MAX; i++) begin
      if (set_child[i].valid) begin
        pos_valid_next[set_rank[i]] = 1'b1;
        pos_slot_next[set_rank[i]] = set_slot[i];
        slot_valid_next[set_slot[i]] = 1'b1;
        step_src[set_slot[i]] = pos_slot_q[set_child[i].parent];
      end
    end
    for (int q = 0; q < L_MAX; q++) begin
      src_slot_next[q] = set_first_step ? step_src[q] : src_slot_q[step_src[q]];
    end

    // the list only grows, to 2, 4 or 8 valid paths
    path_log2_next = path_log2_q;
    if (pos_valid_next[4] && (path_log2_q < 2'd3)) begin
      path_log2_next = 2'd3;
    end else if (pos_valid_next[2] && (path_log2_q < 2'd2)) begin
      path_log2_next = 2'd2;
    end else if (pos_valid_next[1] && (path_log2_q < 2'd1)) begin
      path_log2_next = 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_valid_q  <= L_MAX'(1);
      pos_slot_q   <= '0;
      path_log2_q  <= '0;
      slot_valid_q <= L_MAX'(1);
      for (int q = 0; q < L_MAX; q++) begin
        src_slot_q[q] <= SLOT_W'(q);
      end
    end else if (seq_dp_start) begin
      pos_valid_q  <= L_MAX'(1);
      pos_slot_q   <= '0;
      path_log2_q  <= '0;
      slot_valid_q <= L_MAX'(1);
      for (int q = 0; q < L_MAX; q++) begin
        src_slot_q[q] <= SLOT_W'(q);
      end
    end else if (set_valid) begin
      pos_valid_q  <= pos_valid_next;
      pos_slot_q   <= pos_slot_next;
      path_log2_q  <= path_log2_next;
      slot_valid_q <= slot_valid_next;
      src_slot_q   <= src_slot_next;
    end
  end

  assign pos_valid  = pos_valid_q;
  assign pos_slot   = pos_slot_q;
  assign path_log2  = path_log2_q;
  assign slot_valid = slot_valid_q;
  assign src_slot   = src_slot_q;

endmodule
