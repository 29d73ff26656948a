// Cover points of the PM unit: ties in survivor selection and saturated metrics
module lmt_pm_unit_cov
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic fork_sort_q,
  input logic single_path,
  input logic [LIST_LOG_W-1:0] list_log2_q,
  input lmt_child_t [L_MAX-1:0] kept_child_q,
  input lmt_child_t [L_MAX-1:0] alt_child_q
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

  assign fork_step = fork_sort_q && !single_path;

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
  cover property (fork_sort_q && saturated);

endmodule

bind lmt_pm_unit lmt_pm_unit_cov u_pm_unit_cov (
  .clk(clk),
  .rst_n(rst_n),
  .fork_sort_q(u_ctrl.fork_sort_q),
  .single_path(u_ctrl.single_path),
  .list_log2_q(list_log2_q),
  .kept_child_q(kept_child_q),
  .alt_child_q(alt_child_q)
);
