// Mother code length, rate-matching mode and forced-frozen bounds of a job
module lmt_code_params
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024
) (
  input logic [K_W-1:0] job_k,
  input logic [E_W-1:0] job_e,
  output logic [N_LOG_W-1:0] code_n_log2,
  output lmt_rm_e code_mode,
  output logic [CNT_W-1:0] code_fill,
  output logic [CNT_W-1:0] code_prefix
);

  localparam int N_LOG2_MAX = $clog2(N_MAX);
  localparam int N_LOG2_MIN = 5;
  localparam int WIDE_W = E_W + 5;

  function automatic logic [3:0] msb_index(input logic [E_W-1:0] value);
    logic [3:0] index;
    index = '0;
    for (int b = 0; b < E_W; b++) begin
      if (value[b]) begin
        index = 4'(b);
      end
    end
    return index;
  endfunction

  logic [3:0] e_floor;
  logic [3:0] e_ceil;
  logic [3:0] k_floor;
  logic [3:0] k_ceil;
  logic e_pow2;
  logic k_pow2;
  logic [WIDE_W-1:0] e_wide;
  logic [WIDE_W-1:0] k_wide;
  logic near_pow2;
  logic low_rate;
  logic [3:0] n1;
  logic [3:0] n2;
  logic [3:0] n_pick;
  logic [CNT_W-1:0] n_size;
  logic [WIDE_W-1:0] n_wide;
  logic [CNT_W-1:0] prefix_high;
  logic [CNT_W-1:0] prefix_low;

  // ceil(log2) by leading-one detection
  always_comb begin
    e_floor = msb_index(job_e);
    k_floor = msb_index(E_W'(job_k));
    e_pow2  = (job_e & (job_e - E_W'(1))) == '0;
    k_pow2  = (job_k & (job_k - K_W'(1))) == '0;
    e_ceil  = e_floor + {3'd0, !e_pow2};
    k_ceil  = k_floor + {3'd0, !k_pow2};
  end

  // 38.212 5.3.1.2: E <= 9/8 * 2^(ceil(log2 E) - 1) and K/E < 9/16
  always_comb begin
    e_wide = WIDE_W'(job_e);
    k_wide = WIDE_W'(job_k);
    near_pow2 = (e_wide << 3) <= (WIDE_W'(9) << (e_ceil - 4'd1));
    low_rate = (k_wide << 4) < ((e_wide << 3) + e_wide);
    n1 = (near_pow2 && low_rate) ? e_ceil - 4'd1 : e_ceil;
    n2 = k_ceil + 4'd3;
    n_pick = (n1 < n2) ? n1 : n2;
    if (n_pick > 4'(N_LOG2_MAX)) begin
      n_pick = 4'(N_LOG2_MAX);
    end
    if (n_pick < 4'(N_LOG2_MIN)) begin
      n_pick = 4'(N_LOG2_MIN);
    end
  end

  assign code_n_log2 = N_LOG_W'(n_pick);
  assign n_size = CNT_W'(1) << n_pick;
  assign n_wide = WIDE_W'(n_size);

  // rate-matching mode
  always_comb begin
    if (e_wide >= n_wide) begin
      code_mode = RM_REPEAT;
    end else if ((k_wide << 4) <= ((e_wide << 3) - e_wide)) begin
      code_mode = RM_PUNCTURE;
    end else begin
      code_mode = RM_SHORTEN;
    end
  end

  // Fill is U = N - E for puncturing (sub-block indices below it are punctured)
  // and E for shortening (indices from it up are shortened), 0 for repetition.
  always_comb begin
    unique case (code_mode)
      RM_PUNCTURE: code_fill = CNT_W'(n_wide - e_wide);
      RM_SHORTEN: code_fill = CNT_W'(e_wide);
      default: code_fill = '0;
    endcase
  end

  // puncturing prefix: ceil(3N/4 - E/2) when E >= 3N/4, else ceil(9N/16 - E/4)
  always_comb begin
    prefix_high = CNT_W'(((n_wide << 1) + n_wide - (e_wide << 1) + WIDE_W'(3)) >> 2);
    prefix_low  = CNT_W'(((n_wide << 3) + n_wide - (e_wide << 2) + WIDE_W'(15)) >> 4);
    if (code_mode != RM_PUNCTURE) begin
      code_prefix = '0;
    end else if ((e_wide << 2) >= ((n_wide << 1) + n_wide)) begin
      code_prefix = prefix_high;
    end else begin
      code_prefix = prefix_low;
    end
  end

endmodule
