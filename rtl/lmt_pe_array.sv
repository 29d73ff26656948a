// Min-sum processing elements, 64 in eight groups of eight
module lmt_pe_array
  import lmt_pkg::*;
(
  input logic seq_dp_step_g_s1,
  input logic seq_dp_step_pass_s1,
  input logic signed [PE_NUM-1:0][LLR_W-1:0] mem_pe_llr_a,
  input logic signed [PE_NUM-1:0][LLR_W-1:0] mem_pe_llr_b,
  input logic [PE_NUM-1:0] psum_pe_beta,
  output logic signed [PE_NUM-1:0][LLR_W-1:0] pe_dp_llr
);

  logic signed [LLR_W-1:0] llr_a;
  logic signed [LLR_W-1:0] llr_b;
  logic [LLR_W-1:0] mag_a;
  logic [LLR_W-1:0] mag_b;
  logic [LLR_W-1:0] mag_min;
  logic signed [LLR_W-1:0] f_value;
  logic signed [LLR_W:0] g_sum;

  always_comb begin
    pe_dp_llr = '0;
    llr_a = '0;
    llr_b = '0;
    mag_a = '0;
    mag_b = '0;
    mag_min = '0;
    f_value = '0;
    g_sum = '0;
    for (int pe = 0; pe < PE_NUM; pe++) begin
      llr_a = mem_pe_llr_a[pe];
      llr_b = mem_pe_llr_b[pe];

      // f: sign product and smaller magnitude, 0 when either input is 0
      mag_a = llr_a[LLR_W-1] ? -llr_a : llr_a;
      mag_b = llr_b[LLR_W-1] ? -llr_b : llr_b;
      mag_min = (mag_a < mag_b) ? mag_a : mag_b;
      f_value = (llr_a[LLR_W-1] ^ llr_b[LLR_W-1]) ? -$signed(mag_min) : $signed(mag_min);

      // g: b plus or minus a, saturated
      g_sum = psum_pe_beta[pe] ?
          ($signed({llr_b[LLR_W-1], llr_b}) - $signed({llr_a[LLR_W-1], llr_a})) :
          ($signed({llr_b[LLR_W-1], llr_b}) + $signed({llr_a[LLR_W-1], llr_a}));

      // a root leaf at N = 32 has no step above it, so its LLRs pass through
      if (seq_dp_step_pass_s1) begin
        pe_dp_llr[pe] = llr_a;
      end else begin
        pe_dp_llr[pe] = seq_dp_step_g_s1 ? sat_llr(g_sum) : f_value;
      end
    end
  end

endmodule
