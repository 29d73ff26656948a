// Checker for lmt_dl: one summary per queued search, LLR buffer collisions
module lmt_dl_chk
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
(
  input logic clk,
  input logic rst_sync_n,
  input logic csr_fe_jobq_push,
  input logic csr_fe_jobq_pop,
  input logic [JOBQ_DEPTH-1:0] csr_fe_jobq_valid,
  input logic [TAG_W-1:0] head_tag,
  input logic ctrl_csr_rec_valid,
  input logic csr_ctrl_rec_ready,
  input logic [31:0] rec_word0,
  input logic [BUF_BANKS-1:0] ing_buf_wr_en,
  input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] ing_buf_wr_addr,
  input logic ctrl_disp_search_start,
  input logic fe_core_job_valid,
  input logic [CORES_MAX-1:0] disp_core_job_valid,
  input logic core_csr_idle,
  input logic [BUF_BANKS-1:0] core_buf_rd_en,
  input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] core_buf_rd_addr
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_sync_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int EVENT_W = 32;

  logic [EVENT_W-1:0] submits_q;
  logic [EVENT_W-1:0] summaries_q;
  logic summary_fire;

  assign summary_fire = ctrl_csr_rec_valid && csr_ctrl_rec_ready && rec_word0[REC_SUMMARY_BIT];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      submits_q   <= '0;
      summaries_q <= '0;
    end else begin
      submits_q   <= submits_q + EVENT_W'(csr_fe_jobq_push);
      summaries_q <= summaries_q + EVENT_W'(summary_fire);
    end
  end

  // a search leaves the queue exactly when its own summary is queued
  a_summary_pops :
  assert property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen) summary_fire == csr_fe_jobq_pop);
  a_summary_of_head :
  assert property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
    summary_fire |-> csr_fe_jobq_valid[0] &&
      rec_word0[23:16] == head_tag);
  a_one_summary_each :
  assert property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
    submits_q - summaries_q == EVENT_W'(csr_fe_jobq_valid[0]) + EVENT_W'(csr_fe_jobq_valid[1]));

  // A search starts only once the one before has returned every result, so
  // no token waits in the search controller or in a router slot.
  a_start_without_tokens :
  assert property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
    ctrl_disp_search_start |-> !fe_core_job_valid && disp_core_job_valid == '0);

  // STATUS.busy takes the cores' idle flags too, but a working core always has
  // its search in the job queue, which the ports cannot show.
  a_core_busy_in_search :
  assert property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
    !core_csr_idle |-> csr_fe_jobq_valid[0]);

  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_bank
    // bank address range
    assert property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      ing_buf_wr_en[bank] |-> ing_buf_wr_addr[bank] < BUF_BANK_ADDR_W'(BUF_DEPTH_DL));
    assert property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      core_buf_rd_en[bank] |-> core_buf_rd_addr[bank] < BUF_BANK_ADDR_W'(BUF_DEPTH_DL));

    // The two-port macros leave a read of the entry being written undefined. Only
    // dispatch by loaded length keeps the core off entries that ingest still writes.
    assert property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      ing_buf_wr_en[bank] && core_buf_rd_en[bank]
      |-> ing_buf_wr_addr[bank] != core_buf_rd_addr[bank]);
  end

endmodule

bind lmt_dl lmt_dl_chk u_chk (
  .clk(clk),
  .rst_sync_n(rst_sync_n),
  .csr_fe_jobq_push(csr_fe_jobq_push),
  .csr_fe_jobq_pop(csr_fe_jobq_pop),
  .csr_fe_jobq_valid(csr_fe_jobq_valid),
  .head_tag(csr_fe_jobq_search[0].tag),
  .ctrl_csr_rec_valid(ctrl_csr_rec_valid),
  .csr_ctrl_rec_ready(csr_ctrl_rec_ready),
  .rec_word0(ctrl_csr_rec[0]),
  .ing_buf_wr_en(ing_buf_wr_en),
  .ing_buf_wr_addr(ing_buf_wr_addr),
  .ctrl_disp_search_start(ctrl_disp_search_start),
  .fe_core_job_valid(fe_core_job_valid),
  .disp_core_job_valid(CORES_MAX'(disp_core_job_valid)),
  .core_csr_idle(core_csr_idle),
  .core_buf_rd_en(port_buf_rd_en),
  .core_buf_rd_addr(port_buf_rd_addr)
);
