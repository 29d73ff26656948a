// Cover points of the PM unit: ties in survivor selection, saturated metrics,
// the retry candidate list and retry steps
module lmt_pm_unit_cov
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic fork_sort_q,
  input logic single_path,
  input logic [LIST_LOG_W-1:0] list_log2_q,
  input lmt_child_t [L_MAX-1:0] kept_child_q,
  input lmt_child_t [L_MAX-1:0] alt_child_q,
  input logic [FLIPS_W-1:0] attempt_q,
  input logic front_retry,
  input lmt_leaf_cls_e front_cls,
  input logic retry_sort_q,
  input logic fork_set,
  input logic merge_set_valid,
  input logic discard_valid,
  input logic [PM_W-1:0] discard_pm,
  input logic flip_insert,
  input logic [FLIP_ENTRIES-1:0] flip_after,
  input logic [FLIP_ENTRIES-1:0] flip_valid,
  input logic cand_valid_q,
  input logic pm_dp_commit_valid,
  input logic pm_dp_commit_last,
  input logic [FLIPS_W-1:0] pm_crc_flip_count
);

  // covers start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  localparam int CHILDREN = 2 * L_MAX;
  localparam int COUNT_W = $clog2(CHILDREN + 1);

  // A tie at the boundary is a PM shared by children on both sides of the
  // L-th place, so the kind and parent tie-break decides which of them survive.
  lmt_child_t [CHILDREN-1:0] child;
  logic [COUNT_W-1:0] list_size;
  logic tie_any;
  logic tie_boundary;
  logic saturated;

  always_comb begin
    child = {alt_child_q, kept_child_q};
    list_size = COUNT_W'(1) << list_log2_q;
    tie_any = 1'b0;
    tie_boundary = 1'b0;
    saturated = 1'b0;
    for (int i = 0; i < CHILDREN; i++) begin
      automatic logic [COUNT_W-1:0] below = '0;
      automatic logic [COUNT_W-1:0] same = '0;
      for (int j = 0; j < CHILDREN; j++) begin
        if (child[j].valid && child[i].valid) begin
          below += COUNT_W'(child[j].pm < child[i].pm);
          same += COUNT_W'(child[j].pm == child[i].pm);
        end
      end
      if (child[i].valid) begin
        tie_any |= (same > COUNT_W'(1));
        tie_boundary |= (below < list_size) && (below + same > list_size);
        saturated |= (child[i].pm == PM_MAX);
      end
    end
  end

  logic fork_step;

  // a retry step's children are complemented, so it does not count here
  assign fork_step = fork_sort_q && !single_path && !retry_sort_q;

  c_tie_any :
  cover property (fork_step && tie_any);
  c_tie_boundary_l2 :
  cover property (fork_step && tie_boundary && list_log2_q == 1);
  c_tie_boundary_l4 :
  cover property (fork_step && tie_boundary && list_log2_q == 2);
  c_tie_boundary_l8 :
  cover property (fork_step && tie_boundary && list_log2_q == 3);

  // a child metric held at the top of the saturating range
  c_pm_saturated :
  cover property (fork_sort_q && !retry_sort_q && saturated);

  // a candidate whose best discarded child is saturated, which records nothing
  c_cand_saturated :
  cover property (fork_set && attempt_q == '0 && (single_path
    ? kept_child_q[0].valid && alt_child_q[0].pm == PM_MAX
    : merge_set_valid && discard_valid && discard_pm == PM_MAX));

  // insertion into a full candidate list at the head, the middle, the tail, and past it
  logic flip_full;

  assign flip_full = flip_valid[FLIP_ENTRIES-1];

  c_flip_insert_head :
  cover property (flip_insert && flip_full && !flip_after[0]);
  c_flip_insert_middle :
  cover property (flip_insert && flip_full && flip_after[0] && !flip_after[FLIP_ENTRIES-2]);
  c_flip_insert_tail :
  cover property (flip_insert && flip_full && flip_after[FLIP_ENTRIES-2]
    && !flip_after[FLIP_ENTRIES-1]);
  c_flip_drop :
  cover property (flip_insert && flip_after[FLIP_ENTRIES-1]);

  // a first attempt that ends with an empty list
  c_flip_none_at_end :
  cover property (pm_dp_commit_valid && pm_dp_commit_last && attempt_q == '0
    && pm_crc_flip_count == '0 && !cand_valid_q);

  // retry steps with dropped parents, in SPC and R1 leaves and at every list size
  logic [SLOT_W:0] parent_count;

  always_comb begin
    parent_count = '0;
    for (int i = 0; i < L_MAX; i++) begin
      parent_count += (SLOT_W + 1)'(kept_child_q[i].valid);
    end
  end

  c_retry_partial :
  cover property (retry_sort_q && (int'(parent_count) < (1 << list_log2_q)));
  c_retry_spc :
  cover property (front_retry && front_cls == LEAF_SPC);
  c_retry_r1 :
  cover property (front_retry && front_cls == LEAF_R1);
  c_retry_l1 :
  cover property (front_retry && list_log2_q == 0);
  c_retry_l2 :
  cover property (front_retry && list_log2_q == 1);
  c_retry_l4 :
  cover property (front_retry && list_log2_q == 2);
  c_retry_l8 :
  cover property (front_retry && list_log2_q == 3);

endmodule

bind lmt_pm_unit lmt_pm_unit_cov u_pm_unit_cov (
  .clk(clk),
  .rst_n(rst_n),
  .fork_sort_q(u_ctrl.fork_sort_q),
  .single_path(u_ctrl.single_path),
  .list_log2_q(list_log2_q),
  .kept_child_q(kept_child_q),
  .alt_child_q(alt_child_q),
  .attempt_q(attempt_q),
  .front_retry(front_retry),
  .front_cls(front_cls),
  .retry_sort_q(u_ctrl.retry_sort_q),
  .fork_set(fork_set),
  .merge_set_valid(merge_set_valid),
  .discard_valid(u_survivor_sel.discard_valid),
  .discard_pm(u_survivor_sel.discard_pm),
  .flip_insert(u_flip_list.insert),
  .flip_after(u_flip_list.after),
  .flip_valid(u_flip_list.valid_q),
  .cand_valid_q(cand_valid_q),
  .pm_dp_commit_valid(pm_dp_commit_valid),
  .pm_dp_commit_last(pm_dp_commit.last),
  .pm_crc_flip_count(pm_crc_flip_count)
);
