// Core checks across units: channel halves in use
module lmt_core_chk
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic seq_dp_start,
  input logic seq_dp_ch_half,
  input logic seq_rr_ch_release,
  input logic seq_rr_ch_release_half,
  input logic [LANES-1:0] rr_ch_wr_en,
  input logic rr_ch_wr_half
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic [1:0] ch_decoding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_decoding_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (seq_dp_start && (int'(seq_dp_ch_half) == h)) begin
          ch_decoding_q[h] <= 1'b1;
        end else if (seq_rr_ch_release && (int'(seq_rr_ch_release_half) == h)) begin
          ch_decoding_q[h] <= 1'b0;
        end
      end
    end
  end

  // rate recovery never writes the channel half that a decode still reads
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (rr_ch_wr_en != '0) |-> !ch_decoding_q[rr_ch_wr_half]);

endmodule

bind lmt_core lmt_core_chk u_lmt_core_chk (
  .clk(clk),
  .rst_n(rst_n),
  .seq_dp_start(seq_dp_start),
  .seq_dp_ch_half(seq_dp_prep.ch_half),
  .seq_rr_ch_release(seq_rr_ch_release),
  .seq_rr_ch_release_half(seq_rr_ch_release_half),
  .rr_ch_wr_en(rr_ch_wr_en),
  .rr_ch_wr_half(rr_ch_wr_half)
);
