// Children of one path in one fork step of a leaf
//
// From the path's leaf reduction we form the kept and alternative words in the
// code domain and the amounts each adds to the parent's PM. SPC and R1 leaves
// take two steps, and the second reads the word the path kept from the first.
// The PM unit saturates once when it adds an amount.
module lmt_leaf_eval
  import lmt_pkg::*;
(
  input lmt_leaf_cls_e cls,
  input logic [LEAF_LOG_W-1:0] size_log2,
  input logic step,
  input lmt_leaf_red_t red,
  input logic [LEAF_MAX-1:0] word,
  output lmt_leaf_step_t out
);

  logic [LEAF_MAX-1:0] size_mask;
  logic [LEAF_MAX-1:0] hard;
  logic [LEAF_MAX-1:0] word_in;
  logic [LEAF_MAX-1:0] flip_i1;
  logic [LEAF_MAX-1:0] flip_i2;
  logic [LEAF_MAX-1:0] flip_i3;
  logic [LEAF_SUM_W-1:0] mag_i1;
  logic [LEAF_SUM_W-1:0] mag_i2;
  logic [LEAF_SUM_W-1:0] mag_i3;
  logic parity_odd;
  logic i1_flipped;
  logic rep_ones;
  logic [LEAF_MAX-1:0] spc_word;

  always_comb begin
    for (int i = 0; i < LEAF_MAX; i++) begin
      size_mask[i] = ((i >> size_log2) == 0);
    end
  end

  assign hard = red.hard & size_mask;
  assign word_in = word & size_mask;
  assign flip_i1 = LEAF_MAX'(1) << red.pos[0];
  assign flip_i2 = LEAF_MAX'(1) << red.pos[1];
  assign flip_i3 = LEAF_MAX'(1) << red.pos[2];
  assign mag_i1 = LEAF_SUM_W'(red.mag[0]);
  assign mag_i2 = LEAF_SUM_W'(red.mag[1]);
  assign mag_i3 = LEAF_SUM_W'(red.mag[2]);

  // SPC: parity fixed on i1 before the first fork
  assign parity_odd = ^hard;
  assign spc_word = parity_odd ? (hard ^ flip_i1) : hard;
  assign i1_flipped = ((word_in ^ hard) & flip_i1) != '0;

  // REP: all ones only when the ones cost strictly less
  assign rep_ones = red.sum_pos < red.sum_neg;

  always_comb begin
    out = '0;
    out.last = 1'b1;
    case (cls)
      LEAF_BIT: begin
        out.forks = 1'b1;
        out.kept_word[0] = hard[0];
        out.alt_word[0] = !hard[0];
        out.alt_add = mag_i1;
      end
      LEAF_REP: begin
        out.forks = 1'b1;
        out.kept_word = rep_ones ? size_mask : '0;
        out.alt_word = rep_ones ? '0 : size_mask;
        out.kept_add = rep_ones ? red.sum_pos : red.sum_neg;
        out.alt_add = rep_ones ? red.sum_neg : red.sum_pos;
      end
      LEAF_SPC: begin
        out.forks = 1'b1;
        out.last  = step;
        if (!step) begin
          out.kept_word = spc_word;
          out.alt_word  = spc_word ^ flip_i1 ^ flip_i2;
          out.kept_add  = parity_odd ? mag_i1 : '0;
          out.alt_add   = parity_odd ? mag_i2 : mag_i1 + mag_i2;
        end else begin
          // |α[i3]| >= |α[i1]|, so the difference never wraps
          out.kept_word = word_in;
          out.alt_word  = word_in ^ flip_i1 ^ flip_i3;
          out.alt_add   = i1_flipped ? mag_i3 - mag_i1 : mag_i3 + mag_i1;
        end
      end
      LEAF_R1: begin
        out.forks = 1'b1;
        out.last  = step;
        if (!step) begin
          out.kept_word = hard;
          out.alt_word  = hard ^ flip_i1;
          out.alt_add   = mag_i1;
        end else begin
          out.kept_word = word_in;
          out.alt_word  = word_in ^ flip_i2;
          out.alt_add   = mag_i2;
        end
      end
      default: begin
        // R0: all zero, the negative sum as penalty
        out.kept_add = red.sum_neg;
      end
    endcase
  end

endmodule
