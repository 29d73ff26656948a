// Information positions in decoding order
//
// We scan the information bitmap one 64-bit word at a time and hand out its
// set bits in increasing order, up to eight a cycle and no more than the
// caller's cap, each with its decoding-order slot. A word with more set bits
// than fit stays for further cycles. The first cycle of every word also
// writes its complement to the frozen map.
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
  output logic [63:0] scan_ctor_frz_data,

  // information positions, lane l holds slot scan_ctor_slot + l
  input logic [3:0] ctor_scan_cap,
  output logic [K_W-1:0] scan_ctor_slot,
  output logic [LANES-1:0] scan_ctor_pos_valid,
  output logic [LANES-1:0][POS_W-1:0] scan_ctor_pos
);

  localparam int WORD_CNT_W = FRZ_ADDR_W + 1;
  localparam int SAT_W = 4;

  logic active_q;
  logic loaded_q;
  logic [WORD_CNT_W-1:0] word_q;
  logic [WORD_CNT_W-1:0] words_q;
  logic [63:0] rest_q;
  logic [K_W-1:0] slot_q;

  logic [N_MAX-1:0] info_padded;
  logic [63:0] word_bits;
  logic [63:0] current;
  logic [63:0][SAT_W-1:0] rank;
  logic [63:0] taken_mask;
  logic [63:0] rest_next;
  logic [SAT_W-1:0] take_cnt;
  logic last_word;

  assign info_padded = walk_scan_info;
  assign word_bits = info_padded[word_q[FRZ_ADDR_W-1:0]*64+:64];
  assign current = loaded_q ? rest_q : word_bits;

  // set bits rank each position, saturated at 8, by a parallel prefix
  always_comb begin
    logic [63:0][SAT_W-1:0] level;
    logic [SAT_W:0] sum;
    sum = '0;
    for (int b = 0; b < 64; b++) begin
      level[b] = (b == 0) ? '0 : SAT_W'(current[b-1]);
    end
    for (int span = 1; span < 64; span = span * 2) begin
      for (int b = 63; b >= 0; b--) begin
        if (b >= span) begin
          sum = {1'b0, level[b]} + {1'b0, level[b-span]};
          level[b] = (sum > 5'd8) ? SAT_W'(8) : sum[SAT_W-1:0];
        end
      end
    end
    rank = level;
  end

  // lowest set bits up to the cap
  always_comb begin
    logic [5:0] index;
    logic found;
    take_cnt = '0;
    for (int b = 0; b < 64; b++) begin
      taken_mask[b] = active_q && current[b] && (rank[b] < ctor_scan_cap);
      take_cnt = take_cnt + SAT_W'(taken_mask[b]);
    end
    for (int l = 0; l < LANES; l++) begin
      index = '0;
      found = 1'b0;
      for (int b = 0; b < 64; b++) begin
        if (taken_mask[b] && (rank[b] == SAT_W'(l))) begin
          index = index | 6'(b);
          found = 1'b1;
        end
      end
      scan_ctor_pos_valid[l] = found;
      scan_ctor_pos[l] = POS_W'({word_q[FRZ_ADDR_W-1:0], index});
    end
    rest_next = current & ~taken_mask;
  end

  assign scan_ctor_slot = slot_q;
  assign last_word = word_q == words_q - WORD_CNT_W'(1);

  // frozen map word on its first cycle
  assign scan_ctor_frz_we = active_q && !loaded_q;
  assign scan_ctor_frz_addr = word_q[FRZ_ADDR_W-1:0];
  assign scan_ctor_frz_data = ~word_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      loaded_q <= 1'b0;
      word_q   <= '0;
      words_q  <= '0;
      slot_q   <= '0;
    end else if (ctor_scan_start) begin
      active_q <= 1'b1;
      loaded_q <= 1'b0;
      word_q <= '0;
      words_q <= (ctor_scan_n_log2 > N_LOG_W'(6)) ? WORD_CNT_W'(1) << (ctor_scan_n_log2 - N_LOG_W'(6))
                                                  : WORD_CNT_W'(1);
      slot_q <= '0;
    end else if (active_q) begin
      slot_q <= slot_q + K_W'(take_cnt);
      if (rest_next == '0) begin
        loaded_q <= 1'b0;
        word_q   <= word_q + WORD_CNT_W'(1);
        if (last_word) begin
          active_q <= 1'b0;
        end
      end else begin
        loaded_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (active_q) begin
      rest_q <= rest_next;
    end
  end

  assign scan_ctor_done = active_q && last_word && (rest_next == '0);

endmodule
