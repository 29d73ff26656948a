// One lane of the PM unit front and one list position's state
//
// Lane i evaluates one path per fork step: the path at list position i when a
// leaf arrives, or survivor i of the last step when the leaf takes another
// step. It registers both children with their metrics. The lane also holds list
// position i: its path metric and the reduction and words that a path at that
// position carries into the next step, written by whichever lane's child lands
// on position i.
module lmt_pm_lane
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [SLOT_W-1:0] lane,

  // pipeline control
  input logic seq_dp_start,
  input logic front_next,
  input logic front_fork,
  input logic front_r0,
  input logic front_complement,
  input logic fork_out,

  // leaf of the step
  input lmt_leaf_cls_e cls,
  input logic [LEAF_LOG_W-1:0] size_log2,

  // path at this list position, with its leaf reduction
  input logic pos_valid,
  input lmt_leaf_red_t red_pm_red,

  // survivor i of the last step, and the new list entry at position i
  input lmt_child_t set_child,
  input logic [SLOT_W-1:0] set_rank,
  input logic [PM_W-1:0] set_best_pm,
  input logic out_valid,
  input logic [PM_W-1:0] out_pm,

  // state that every position carries
  input lmt_leaf_red_t [L_MAX-1:0] carry_red,
  input logic [L_MAX-1:0][LEAF_MAX-1:0] carry_kept_word,
  input logic [L_MAX-1:0][LEAF_MAX-1:0] carry_alt_word,

  // every lane's step, by the position it lands on
  input logic [L_MAX-1:0][SLOT_W-1:0] step_pos,
  input lmt_leaf_red_t [L_MAX-1:0] step_red,
  input logic [L_MAX-1:0][LEAF_MAX-1:0] step_kept_word,
  input logic [L_MAX-1:0][LEAF_MAX-1:0] step_alt_word,

  // this lane's step
  output logic [SLOT_W-1:0] lane_pos,
  output lmt_leaf_red_t lane_red,
  output logic [LEAF_MAX-1:0] lane_kept_word,
  output logic [LEAF_MAX-1:0] lane_alt_word,
  output logic lane_last,

  // children of this lane
  output lmt_child_t kept_child_q,
  output lmt_child_t alt_child_q,

  // message bits of survivor i
  output logic [LEAF_MAX-1:0] set_bits,

  // state of list position i
  output logic [PM_W-1:0] pm_q,
  output lmt_leaf_red_t red_q,
  output logic [LEAF_MAX-1:0] kept_word_q,
  output logic [LEAF_MAX-1:0] alt_word_q
);

  // word that survivor i kept at the last step
  logic [LEAF_MAX-1:0] set_word;

  assign set_word = set_child.alt ? carry_alt_word[set_child.parent]
                                  : carry_kept_word[set_child.parent];
  assign set_bits = leaf_polar(set_word);

  // lane input, from the reductions or from the survivors
  logic lane_valid;
  logic [PM_W-1:0] lane_pm;
  logic [LEAF_MAX-1:0] lane_word;
  lmt_leaf_step_t lane_step;

  always_comb begin
    if (front_next) begin
      lane_valid = set_child.valid;
      lane_pm = set_child.pm - set_best_pm;
      lane_pos = set_rank;
      lane_red = carry_red[set_child.parent];
      lane_word = set_word;
    end else begin
      lane_valid = pos_valid;
      lane_pm = pm_q;
      lane_pos = lane;
      lane_red = red_pm_red;
      lane_word = '0;
    end
  end

  lmt_leaf_eval u_leaf_eval (
    .cls(cls),
    .size_log2(size_log2),
    .step(front_next),
    .red(lane_red),
    .word(lane_word),
    .out(lane_step)
  );

  assign lane_kept_word = lane_step.kept_word;
  assign lane_alt_word = lane_step.alt_word;
  assign lane_last = lane_step.last;

  // Children with their PM update. In a retry step the sum is complemented
  // beside the saturation check, ahead of its mux, so the front gets no
  // deeper. The complement leaves the valid flag, and an invalid child's other
  // fields are never read.
  function automatic logic [PM_W-1:0] child_pm(input logic [PM_W-1:0] pm,
                                               input logic [LEAF_SUM_W-1:0] amount,
                                               input logic complement);
    logic [LEAF_SUM_W:0] sum;
    logic [PM_W-1:0] mask;
    sum  = (LEAF_SUM_W + 1)'(pm) + (LEAF_SUM_W + 1)'(amount);
    mask = {PM_W{complement}};
    return (sum > (LEAF_SUM_W + 1)'(PM_MAX)) ? (PM_MAX ^ mask) : (sum[PM_W-1:0] ^ mask);
  endfunction

  logic [SLOT_W-1:0] pos_mask;

  assign pos_mask = {SLOT_W{front_complement}};

  always_ff @(posedge clk) begin
    if (front_fork) begin
      kept_child_q.valid <= lane_valid;
      kept_child_q.pm <= child_pm(lane_pm, lane_step.kept_add, front_complement);
      kept_child_q.alt <= front_complement;
      kept_child_q.parent <= lane_pos ^ pos_mask;
      alt_child_q.valid <= lane_valid;
      alt_child_q.pm <= child_pm(lane_pm, lane_step.alt_add, front_complement);
      alt_child_q.alt <= !front_complement;
      alt_child_q.parent <= lane_pos ^ pos_mask;
    end
  end

  // carried state of position i, from the lane whose child lands here
  always_ff @(posedge clk) begin
    if (front_fork) begin
      for (int i = 0; i < L_MAX; i++) begin
        if (step_pos[i] == lane) begin
          red_q <= step_red[i];
          kept_word_q <= step_kept_word[i];
          alt_word_q <= step_alt_word[i];
        end
      end
    end
  end

  // path metric of position i
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_q <= '0;
    end else if (seq_dp_start) begin
      pm_q <= '0;
    end else if (front_r0) begin
      if (pos_valid) begin
        pm_q <= add_pm(pm_q, lane_step.kept_add);
      end
    end else if (fork_out) begin
      pm_q <= out_valid ? out_pm : '0;
    end
  end

  logic unused_signals;
  assign unused_signals = lane_step.forks;

endmodule
