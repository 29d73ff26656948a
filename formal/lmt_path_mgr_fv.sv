// Path manager through any sequence of fork steps and commits
//
// The environment offers survivor sets of the shape survivor selection
// delivers: min(L, 2a) distinct (parent, kind) children of the a valid
// positions, ranked 0 up. A ghost follows the slot each position's path held
// when its leaf began, which the composed source at the commit must name.
module lmt_path_mgr_fv
  import lmt_pkg::*;
#(
  parameter int LIST_LOG2_MAX = 2
) (
  input logic clk,
  input logic rst_n,

  input logic any_start,
  input logic [LIST_LOG_W-1:0] any_list_log2,
  input logic any_fork,
  input logic any_commit,
  input lmt_child_t [L_MAX-1:0] any_set_child,
  input logic [L_MAX-1:0][SLOT_W-1:0] any_set_rank
);

  // slots in use for 1, 2, 4 and 8 paths
  localparam logic [3:0][L_MAX-1:0] SLOTS_IN_USE = {
    8'b1111_1111, 8'b0101_0101, 8'b0001_0001, 8'b0000_0001
  };

  logic set_valid;
  logic set_first_step;
  logic [L_MAX-1:0][SLOT_W-1:0] set_slot;
  logic [L_MAX-1:0] pos_valid;
  logic [L_MAX-1:0][SLOT_W-1:0] pos_slot;
  logic [LIST_LOG_W-1:0] path_log2;
  logic [L_MAX-1:0] slot_valid;
  logic [L_MAX-1:0][SLOT_W-1:0] src_slot;

  lmt_path_mgr u_path_mgr (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dp_start(any_start),
    .set_valid(set_valid),
    .set_first_step(set_first_step),
    .set_child(any_set_child),
    .set_rank(any_set_rank),
    .set_slot(set_slot),
    .pos_valid(pos_valid),
    .pos_slot(pos_slot),
    .path_log2(path_log2),
    .slot_valid(slot_valid),
    .src_slot(src_slot)
  );

  // reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // job and leaf state of the environment
  logic running_q;
  logic leaf_open_q;
  logic commit_valid;
  logic [LIST_LOG_W-1:0] list_log2_q;
  logic [LIST_LOG_W-1:0] active_log2_q;

  assign set_valid = running_q && !any_start && any_fork;
  assign set_first_step = !leaf_open_q;
  assign commit_valid = running_q && !any_start && !any_fork && any_commit && leaf_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      leaf_open_q <= 1'b0;
      list_log2_q <= '0;
      active_log2_q <= '0;
    end else if (any_start) begin
      assume (any_list_log2 <= LIST_LOG_W'(LIST_LOG2_MAX));
      running_q <= 1'b1;
      leaf_open_q <= 1'b0;
      list_log2_q <= any_list_log2;
      active_log2_q <= '0;
    end else if (set_valid) begin
      leaf_open_q <= 1'b1;
      if (active_log2_q < list_log2_q) begin
        active_log2_q <= active_log2_q + 2'd1;
      end
    end else if (commit_valid) begin
      leaf_open_q <= 1'b0;
    end
  end

  // survivor sets
  logic [L_MAX-1:0] survivor_mask;
  logic [SLOT_W:0] active_paths;
  logic [SLOT_W:0] survivors;

  always_comb begin
    active_paths = (SLOT_W + 1)'(1) << active_log2_q;
    survivors = (active_log2_q < list_log2_q) ? (active_paths << 1) : active_paths;
    for (int i = 0; i < L_MAX; i++) begin
      survivor_mask[i] = any_set_child[i].valid;
    end
    if (set_valid) begin
      assume ((SLOT_W + 1)'($countones(survivor_mask)) == survivors);
      for (int i = 0; i < L_MAX; i++) begin
        if (any_set_child[i].valid) begin
          assume ((SLOT_W + 1)'(any_set_child[i].parent) < active_paths);
          assume ((SLOT_W + 1)'(any_set_rank[i]) < survivors);
          for (int r = i + 1; r < L_MAX; r++) begin
            if (any_set_child[r].valid) begin
              assume ({any_set_child[i].parent, any_set_child[i].alt}
                      != {any_set_child[r].parent, any_set_child[r].alt});
              assume (any_set_rank[i] != any_set_rank[r]);
            end
          end
        end
      end
    end
  end

  // ghost: slot each position's path held when its leaf began
  logic [L_MAX-1:0][SLOT_W-1:0] origin_q;

  always_ff @(posedge clk) begin
    if (set_valid) begin
      for (int i = 0; i < L_MAX; i++) begin
        if (any_set_child[i].valid) begin
          origin_q[any_set_rank[i]] <= set_first_step ? pos_slot[any_set_child[i].parent]
                                                      : origin_q[any_set_child[i].parent];
        end
      end
    end
  end

  // list map: positions 0 to a-1 on distinct slots, the first a of the slot order
  logic [L_MAX-1:0] mapped_slots;

  always_comb begin
    mapped_slots = '0;
    for (int p = 0; p < L_MAX; p++) begin
      if (pos_valid[p]) begin
        mapped_slots[pos_slot[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && running_q) begin
      assert (list_log2_q <= LIST_LOG_W'(LIST_LOG2_MAX));
      assert (active_log2_q <= list_log2_q);
      assert (path_log2 == active_log2_q);
      assert (pos_valid == L_MAX'((1 << (1 << active_log2_q)) - 1));
      assert (slot_valid == SLOTS_IN_USE[active_log2_q]);
      assert (mapped_slots == slot_valid);
    end
  end

  // survivors land on distinct slots
  always_comb begin
    if (rst_n && set_valid) begin
      for (int i = 0; i < L_MAX; i++) begin
        for (int r = i + 1; r < L_MAX; r++) begin
          if (any_set_child[i].valid && any_set_child[r].valid) begin
            assert (set_slot[i] != set_slot[r]);
          end
        end
      end
    end
  end

  // within a leaf, and so at its commit, every slot names the slot its path came from
  always_comb begin
    if (rst_n && running_q && leaf_open_q) begin
      for (int p = 0; p < L_MAX; p++) begin
        if (pos_valid[p]) begin
          assert (src_slot[pos_slot[p]] == origin_q[p]);
        end
      end
    end
  end

endmodule
