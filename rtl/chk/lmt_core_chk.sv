// Core checks across units: channel halves in use, one final per job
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
  input logic rr_ch_wr_half,
  input logic [FLIPS_W-1:0] seq_dp_attempt,
  input logic crc_rw_final_valid,
  input logic rw_crc_final_ready,
  input logic core_fe_res_valid,
  input logic fe_core_res_ready,
  input logic core_fe_res_last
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

  // A job is counted from its first start to its final choice, and again to its
  // record's last beat, so no job leaves a second final or record. A retry
  // starts only while a job waits for its final.
  localparam int OPEN_W = 3;

  logic job_first_start;
  logic final_take;
  logic record_end;
  logic [OPEN_W-1:0] final_open_q;
  logic [OPEN_W-1:0] record_open_q;

  assign job_first_start = seq_dp_start && (seq_dp_attempt == '0);
  assign final_take = crc_rw_final_valid && rw_crc_final_ready;
  assign record_end = core_fe_res_valid && fe_core_res_ready && core_fe_res_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_open_q  <= '0;
      record_open_q <= '0;
    end else begin
      if (job_first_start != final_take) begin
        final_open_q <= job_first_start ? final_open_q + 1'b1 : final_open_q - 1'b1;
      end
      if (job_first_start != record_end) begin
        record_open_q <= job_first_start ? record_open_q + 1'b1 : record_open_q - 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) final_take |-> final_open_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) record_end |-> record_open_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_dp_start && (seq_dp_attempt != '0) |-> final_open_q != '0);

endmodule

bind lmt_core lmt_core_chk u_lmt_core_chk (
  .clk(clk),
  .rst_n(rst_n),
  .seq_dp_start(seq_dp_start),
  .seq_dp_ch_half(seq_dp_prep.ch_half),
  .seq_rr_ch_release(seq_rr_ch_release),
  .seq_rr_ch_release_half(seq_rr_ch_release_half),
  // a wide gather writes lanes 8 to 15 only together with lanes 0 to 7
  .rr_ch_wr_en(rr_ch_wr_en[LANES-1:0]),
  .rr_ch_wr_half(rr_ch_wr_half),
  .seq_dp_attempt(seq_dp_attempt),
  .crc_rw_final_valid(crc_rw_final_valid),
  .rw_crc_final_ready(rw_crc_final_ready),
  .core_fe_res_valid(core_fe_res_valid),
  .fe_core_res_ready(fe_core_res_ready),
  .core_fe_res_last(core_fe_res_last)
);
