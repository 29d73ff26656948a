// Frozen map from the information bitmap, one 64-bit word a cycle
module lmt_info_scan
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  localparam int FRZ_WORDS = (N_MAX + 63) / 64,
  localparam int FRZ_ADDR_W = (FRZ_WORDS > 1) ? $clog2(FRZ_WORDS) : 1
) (
  input logic clk,
  input logic rst_n,

  input logic ctor_scan_start,
  input logic [N_LOG_W-1:0] ctor_scan_n_log2,
  output logic scan_ctor_done,

  input logic [N_MAX-1:0] walk_scan_info,

  // frozen map word
  output logic scan_ctor_frz_we,
  output logic [FRZ_ADDR_W-1:0] scan_ctor_frz_addr,
  output logic [63:0] scan_ctor_frz_data
);

  localparam int WORD_CNT_W = FRZ_ADDR_W + 1;

  logic active_q;
  logic [WORD_CNT_W-1:0] word_q;
  logic [WORD_CNT_W-1:0] words_q;
  logic last_word;

  assign last_word = word_q == words_q - WORD_CNT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      word_q   <= '0;
      words_q  <= '0;
    end else if (ctor_scan_start) begin
      active_q <= 1'b1;
      word_q <= '0;
      words_q <= (ctor_scan_n_log2 > N_LOG_W'(6)) ? WORD_CNT_W'(1) << (ctor_scan_n_log2 - N_LOG_W'(6))
                                                  : WORD_CNT_W'(1);
    end else if (active_q) begin
      word_q <= word_q + WORD_CNT_W'(1);
      if (last_word) begin
        active_q <= 1'b0;
      end
    end
  end

  // a job with N = 32 fills the low half of word 0, the rest reads as frozen
  assign scan_ctor_frz_we = active_q;
  assign scan_ctor_frz_addr = word_q[FRZ_ADDR_W-1:0];
  assign scan_ctor_frz_data = ~walk_scan_info[word_q[FRZ_ADDR_W-1:0]*64+:64];
  assign scan_ctor_done = active_q && last_word;

endmodule
