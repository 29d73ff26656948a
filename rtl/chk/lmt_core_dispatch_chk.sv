// Core dispatch handshakes, route occupancy and result order
module lmt_core_dispatch_chk
  import lmt_pkg::*;
#(
  parameter  int CORES = 2,
  parameter  int ROUTE_DEPTH = 8,
  localparam int ROUTE_CNT_W = $clog2(ROUTE_DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,
  input logic fe_disp_search_start,
  input logic disp_fe_job_ready,
  input logic [CORES-1:0] disp_core_job_valid,
  input logic [CORES-1:0] core_disp_job_ready,
  input lmt_job_t [CORES-1:0] disp_core_job,
  input logic [CORES-1:0] disp_core_res_ready,
  input logic disp_fe_res_valid,
  input logic fe_disp_res_ready,
  input lmt_res_hdr_t disp_fe_res_hdr,
  input logic [RES_DATA_W-1:0] disp_fe_res_data,
  input logic disp_fe_res_last,
  input logic route_head_valid,
  input logic [JOB_ID_W-1:0] route_head_id,
  input logic [ROUTE_CNT_W-1:0] route_count
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // core inputs hold until taken
  for (genvar c = 0; c < CORES; c++) begin : g_core
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      disp_core_job_valid[c] && !core_disp_job_ready[c] |=> disp_core_job_valid[c] && $stable(
        disp_core_job[c]
    ));
  end

  // a token that reaches a core never asks for more retries than a core runs
  for (genvar c = 0; c < CORES; c++) begin : g_flips
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      disp_core_job_valid[c] |-> disp_core_job[c].flips <= FLIPS_W'(FLIPS_MAX));
  end

  // A core reuses LLRs only behind its own last token of the same span. The
  // router decides when it fills the slot, so a search start forgets the last
  // token only when no token waits in the slot.
  logic [CORES-1:0] taken_valid_q;
  logic [CORES-1:0][BUF_ADDR_W-1:0] taken_base_q;
  logic [CORES-1:0][E_W-1:0] taken_e_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid_q <= '0;
    end else begin
      for (int c = 0; c < CORES; c++) begin
        if (disp_core_job_valid[c] && core_disp_job_ready[c]) begin
          taken_valid_q[c] <= 1'b1;
        end else if (fe_disp_search_start && !disp_core_job_valid[c]) begin
          taken_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CORES; c++) begin
      if (disp_core_job_valid[c] && core_disp_job_ready[c]) begin
        taken_base_q[c] <= disp_core_job[c].llr_base;
        taken_e_q[c] <= disp_core_job[c].e;
      end
    end
  end

  for (genvar c = 0; c < CORES; c++) begin : g_share
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      disp_core_job_valid[c] && core_disp_job_ready[c] && disp_core_job[c].share_llr |->
        taken_valid_q[c] && taken_base_q[c] == disp_core_job[c].llr_base &&
        taken_e_q[c] == disp_core_job[c].e);
  end

  // route occupancy
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    route_count <= ROUTE_CNT_W'(ROUTE_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    route_count == ROUTE_CNT_W'(ROUTE_DEPTH) |-> !disp_fe_job_ready);

  // merged results follow the route head
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    disp_fe_res_valid |-> route_head_valid && (disp_fe_res_hdr.id == route_head_id));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(disp_core_res_ready));

  // merged output holds until taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    disp_fe_res_valid && !fe_disp_res_ready |=> disp_fe_res_valid && $stable(
      {disp_fe_res_hdr, disp_fe_res_data, disp_fe_res_last}
  ));

endmodule

bind lmt_core_dispatch lmt_core_dispatch_chk #(
  .CORES(CORES),
  .ROUTE_DEPTH(ROUTE_DEPTH)
) u_lmt_core_dispatch_chk (
  .clk(clk),
  .rst_n(rst_n),
  .fe_disp_search_start(fe_disp_search_start),
  .disp_fe_job_ready(disp_fe_job_ready),
  .disp_core_job_valid(disp_core_job_valid),
  .core_disp_job_ready(core_disp_job_ready),
  .disp_core_job(disp_core_job),
  .disp_core_res_ready(disp_core_res_ready),
  .disp_fe_res_valid(disp_fe_res_valid),
  .fe_disp_res_ready(fe_disp_res_ready),
  .disp_fe_res_hdr(disp_fe_res_hdr),
  .disp_fe_res_data(disp_fe_res_data),
  .disp_fe_res_last(disp_fe_res_last),
  .route_head_valid(route_head_valid),
  .route_head_id(route_head.id),
  .route_count(route_count)
);
