// Stand-in for lmt_core in the front-end bring-up test: reads a job's span and
// answers with a result derived from its LLRs alone, so the test can tell which
// packet and which span a job saw, and equal spans give equal payloads.
module lmt_core
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit IHP_MACRO = 1'b0,
  parameter bit CRC_ILV = 1'b0,
  parameter bit GATHER_WIDE = 1'b0
) (
  input logic clk,
  input logic rst_n,

  input logic fe_core_job_valid,
  output logic core_fe_job_ready,
  input lmt_job_t fe_core_job,

  input logic [E_W-1:0] fe_core_llr_loaded,

  output logic [BUF_BANKS-1:0] core_buf_rd_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] core_buf_rd_addr,
  input logic [BUF_BANKS-1:0][LLR_CH_W-1:0] buf_core_rd_llr,
  output logic [BUF_BANKS-1:0] core_buf_rd_a_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] core_buf_rd_a_addr,
  input logic [BUF_BANKS-1:0][LLR_CH_W-1:0] buf_core_rd_a_llr,

  output logic core_fe_llr_req,
  output logic [JOB_ID_W-1:0] core_fe_llr_req_id,
  output logic core_fe_llr_done,
  output logic [JOB_ID_W-1:0] core_fe_llr_done_id,

  output logic core_fe_res_valid,
  input logic fe_core_res_ready,
  output lmt_res_hdr_t core_fe_res_hdr,
  output logic [RES_DATA_W-1:0] core_fe_res_data,
  output logic core_fe_res_last,

  output logic core_fe_idle
);

  localparam int DECODE_CYCLES = 20;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_DECODE,
    ST_RESULT
  } state_e;

  state_e state_q;
  lmt_job_t job_q;
  logic [E_W:0] pos_q;
  logic [E_W:0] span_end;
  logic read_q;
  logic [E_W:0] read_base_q;
  logic signed [23:0] sum_q;
  logic signed [7:0] first_q;
  logic [7:0] wait_q;
  logic [1:0] beat_q;
  logic [1:0] beats;
  logic read_go;

  assign span_end = (E_W + 1)'(job_q.llr_base) + (E_W + 1)'(job_q.e);
  assign core_fe_job_ready = (state_q == ST_IDLE) && rst_n;
  assign core_fe_idle = (state_q == ST_IDLE);
  assign beats = (job_q.k - 10'd24 > 10'd128) ? 2'd3 : (job_q.k - 10'd24 > 10'd64) ? 2'd2 : 2'd1;

  // the span is read only while the shared read port is ours
  assign read_go = (state_q == ST_READ) && (fe_core_llr_loaded != '0);
  assign core_fe_llr_req = (state_q == ST_READ);
  assign core_fe_llr_req_id = job_q.id;

  // eight consecutive positions a cycle, one per bank
  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_read
    logic [E_W:0] position;
    assign position = {pos_q[E_W:3], 3'(bank)};
    assign core_buf_rd_en[bank] = read_go;
    assign core_buf_rd_addr[bank] = BUF_BANK_ADDR_W'(position >> 3);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      read_q <= 1'b0;
      core_fe_llr_done <= 1'b0;
      beat_q <= '0;
    end else begin
      core_fe_llr_done <= 1'b0;
      read_q <= read_go;
      read_base_q <= {pos_q[E_W:3], 3'b0};
      if (read_q) begin
        logic signed [23:0] sum;
        sum = sum_q;
        for (int bank = 0; bank < BUF_BANKS; bank++) begin
          logic [E_W:0] position;
          position = read_base_q + (E_W + 1)'(bank);
          if (position >= (E_W + 1)'(job_q.llr_base) && position < span_end) begin
            sum += 24'(signed'(buf_core_rd_llr[bank]));
            if (position == (E_W + 1)'(job_q.llr_base)) begin
              first_q <= 8'(signed'(buf_core_rd_llr[bank]));
            end
          end
        end
        sum_q <= sum;
      end
      case (state_q)
        ST_IDLE: begin
          if (fe_core_job_valid) begin
            job_q   <= fe_core_job;
            pos_q   <= (E_W + 1)'(fe_core_job.llr_base);
            sum_q   <= '0;
            state_q <= ST_READ;
          end
        end
        ST_READ: begin
          if (read_go) begin
            pos_q <= {pos_q[E_W:3], 3'b0} + (E_W + 1)'(8);
          end
          if (read_go && {pos_q[E_W:3], 3'b0} + (E_W + 1)'(8) >= span_end) begin
            state_q <= ST_DECODE;
            wait_q  <= 8'(DECODE_CYCLES);
          end
        end
        ST_DECODE: begin
          if (wait_q == 8'd18) begin
            core_fe_llr_done <= 1'b1;
            core_fe_llr_done_id <= job_q.id;
          end
          wait_q <= wait_q - 1'b1;
          if (wait_q == 0) begin
            state_q <= ST_RESULT;
            beat_q  <= '0;
          end
        end
        default: begin
          if (fe_core_res_ready) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q + 1'b1 == beats) begin
              state_q <= ST_IDLE;
            end
          end
        end
      endcase
    end
  end

  // CRC passes when the first LLR of the span is negative and the candidate is
  // early-terminated when it is 0; the gap is |sum| and the attempt |sum| mod (flips + 1)
  always_comb begin
    logic signed [23:0] magnitude;
    magnitude = (sum_q < 0) ? -sum_q : sum_q;
    core_fe_res_valid = (state_q == ST_RESULT);
    core_fe_res_last = (beat_q + 1'b1 == beats);
    core_fe_res_hdr.id = job_q.id;
    core_fe_res_hdr.tag = job_q.tag;
    core_fe_res_hdr.cand = job_q.cand;
    core_fe_res_hdr.k = job_q.k;
    core_fe_res_hdr.a_len = job_q.k - 10'd24;
    core_fe_res_hdr.status = (first_q < 0) ? RES_CRC_OK :
        (first_q == 0) ? RES_EARLY_TERM : RES_CRC_FAIL;
    core_fe_res_hdr.pm_gap = (magnitude > 1023) ? 10'd1023 : 10'(magnitude);
    core_fe_res_hdr.cycles = 16'(job_q.e);
    core_fe_res_hdr.attempt = FLIPS_W'(32'(magnitude) % (32'(job_q.flips) + 32'd1));
    core_fe_res_data = {16'(beat_q), 16'(sum_q), 16'(job_q.e), 16'(first_q)};
  end

  // the stand-in reads through port B only
  assign core_buf_rd_a_en = '0;
  assign core_buf_rd_a_addr = '0;

  logic unused_rd_a;
  assign unused_rd_a = ^{GATHER_WIDE, buf_core_rd_a_llr};

endmodule
