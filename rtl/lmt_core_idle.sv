// Jobs inside the core and its idle flag
module lmt_core_idle (
  input logic clk,
  input logic rst_n,

  // job intake and result records
  input logic fe_core_job_valid,
  input logic core_fe_job_ready,
  input logic core_fe_res_valid,
  input logic fe_core_res_ready,
  input logic core_fe_res_last,

  output logic core_fe_idle
);

  localparam int JOBS_W = 4;

  // idle when every accepted job has left its last result beat
  logic [JOBS_W-1:0] jobs_q;
  logic job_in;
  logic job_out;

  assign job_in  = fe_core_job_valid && core_fe_job_ready;
  assign job_out = core_fe_res_valid && fe_core_res_ready && core_fe_res_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q <= '0;
    end else if (job_in != job_out) begin
      jobs_q <= job_in ? jobs_q + 1'b1 : jobs_q - 1'b1;
    end
  end

  assign core_fe_idle = (jobs_q == '0);

endmodule
