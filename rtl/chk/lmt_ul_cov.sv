// Cover points of lmt_ul: AXI errors, job outcomes, halts, the writeback queue and the wide gather
module lmt_ul_cov
  import lmt_pkg::*;
  import lmt_ul_pkg::*;
  import lmt_ilv_pkg::COL_W;
#(
  localparam int COUNT_W = $clog2(WIDE_LANES) + 1
) (
  input logic clk,
  input logic rst_sync_n,
  input logic m_axi_rvalid,
  input logic m_axi_rready,
  input logic [1:0] m_axi_rresp,
  input logic m_axi_bvalid,
  input logic m_axi_bready,
  input logic [1:0] m_axi_bresp,
  input logic queue_push_valid,
  input logic queue_push_ready,
  input lmt_wb_kind_e queue_push_kind,
  input logic [CODE_W-1:0] queue_push_code,
  input logic [CAUSE_W-1:0] mgr_csr_halt_cause,
  input logic mgr_csr_halted,
  input logic csr_mgr_restart,
  input logic reg_busy_error,
  input logic s_axil_bvalid,
  input logic s_axil_bready,
  input logic [1:0] s_axil_bresp,
  input logic s_axil_rvalid,
  input logic s_axil_rready,
  input logic [1:0] s_axil_rresp,
  input logic ring_pending,
  input logic fetch_busy,
  input logic wb_busy,
  input logic [BUF_BANKS-1:0] core_buf_rd_a_en,
  input logic rr_job_start,
  input logic rr_walk_go,
  input logic rr_walk_gather,
  input logic rr_gather_wide,
  input logic rr_gather_row_end,
  input logic [COL_W-1:0] rr_gather_col,
  input logic [COUNT_W-1:0] rr_gather_count,
  input logic fetch_load_running,
  input logic fetch_load_ending,
  input logic fetch_load_error,
  input logic fetch_write_idle
);

  // Covers start at the first reset, because state before it is random, and
  // a reset in a busy state counts only after the first reset has ended.
  bit reset_seen = 1'b0;
  bit released = 1'b0;

  always @(posedge clk) begin
    if (!rst_sync_n) begin
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      released <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_sync_n || !reset_seen);

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // AXI4 manager errors
  logic read_fire;
  logic write_fire;

  assign read_fire = m_axi_rvalid && m_axi_rready;
  assign write_fire = m_axi_bvalid && m_axi_bready;

  c_axi_read_slverr :
  cover property (read_fire && m_axi_rresp == RESP_SLVERR);
  c_axi_read_decerr :
  cover property (read_fire && m_axi_rresp == RESP_DECERR);
  c_axi_write_slverr :
  cover property (write_fire && m_axi_bresp == RESP_SLVERR);
  c_axi_write_decerr :
  cover property (write_fire && m_axi_bresp == RESP_DECERR);

  // job queue between fetch and writeback full, with the fetch side waiting
  c_jobq_full :
  cover property (queue_push_valid && !queue_push_ready);

  // job outcomes
  logic push;

  assign push = queue_push_valid && queue_push_ready;

  c_job_decoded :
  cover property (push && queue_push_kind == WB_DECODED);
  c_job_invalid :
  cover property (push && queue_push_kind == WB_REJECTED && queue_push_code == ST_INVALID);
  c_job_segmented :
  cover property (push && queue_push_kind == WB_REJECTED && queue_push_code == ST_SEGMENTED);
  c_job_llr_error :
  cover property (push && queue_push_kind == WB_LLR_ERROR);
  c_job_desc_error :
  cover property (push && queue_push_kind == WB_DESC_ERROR);

  // halts and restarts, the cause registered with the halted state
  c_halt_desc_read :
  cover property (mgr_csr_halted && mgr_csr_halt_cause == CAUSE_DESC_READ);
  c_halt_result_write :
  cover property (mgr_csr_halted && mgr_csr_halt_cause == CAUSE_RESULT_WRITE);
  c_halt_status_write :
  cover property (mgr_csr_halted && mgr_csr_halt_cause == CAUSE_STATUS_WRITE);
  c_restart_halted :
  cover property (csr_mgr_restart && mgr_csr_halted);

  // register port errors
  c_reg_busy_error :
  cover property (reg_busy_error);
  c_axil_write_error :
  cover property (s_axil_bvalid && s_axil_bready && s_axil_bresp == RESP_SLVERR);
  c_axil_read_error :
  cover property (s_axil_rvalid && s_axil_rready && s_axil_rresp == RESP_SLVERR);

  // resets of the front-end units
  c_reset_csr_busy :
  cover property (disable iff (1'b0) released && rst_sync_n && ring_pending ##1 !rst_sync_n);
  c_reset_fetch_busy :
  cover property (disable iff (1'b0) released && rst_sync_n && fetch_busy ##1 !rst_sync_n);
  c_reset_writeback_busy :
  cover property (disable iff (1'b0) released && rst_sync_n && wb_busy ##1 !rst_sync_n);

  // wide gather
  c_read_port_a :
  cover property (core_buf_rd_a_en != '0);

  // a row that eight lanes began and sixteen lanes go on with
  logic narrow_row_open_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      narrow_row_open_q <= 1'b0;
    end else if (rr_job_start) begin
      narrow_row_open_q <= 1'b0;
    end else if (rr_walk_go && rr_walk_gather) begin
      narrow_row_open_q <= !rr_gather_wide && !rr_gather_row_end;
    end
  end

  c_wide_gather_mid_row :
  cover property (rr_walk_go && rr_gather_wide && narrow_row_open_q);

  // A wide group shorter than its row allows is cut where the last N LLRs of
  // a repetition end.
  logic [COUNT_W-1:0] wide_row_count;

  assign wide_row_count = (rr_gather_col < COL_W'(WIDE_LANES)) ? COUNT_W'(rr_gather_col + 1'b1)
                                                                : COUNT_W'(WIDE_LANES);

  c_wide_gather_repeat_cut :
  cover property (rr_walk_go && rr_gather_wide && rr_gather_count < wide_row_count);

  // load finish waiting for the buffer writes, after a clean load and after a read error
  c_load_finish_write_wait :
  cover property (fetch_load_running && fetch_load_ending && !fetch_load_error && !fetch_write_idle);
  c_load_finish_write_wait_error :
  cover property (fetch_load_running && fetch_load_ending && fetch_load_error && !fetch_write_idle);

endmodule

bind lmt_ul lmt_ul_cov u_ul_cov (
  .clk(clk),
  .rst_sync_n(rst_sync_n),
  .m_axi_rvalid(m_axi_rvalid),
  .m_axi_rready(m_axi_rready),
  .m_axi_rresp(m_axi_rresp),
  .m_axi_bvalid(m_axi_bvalid),
  .m_axi_bready(m_axi_bready),
  .m_axi_bresp(m_axi_bresp),
  .queue_push_valid(u_axi_mgr.fetch_queue_valid),
  .queue_push_ready(u_axi_mgr.queue_fetch_ready),
  .queue_push_kind(u_axi_mgr.fetch_queue_entry.kind),
  .queue_push_code(u_axi_mgr.fetch_queue_entry.code),
  .mgr_csr_halt_cause(mgr_csr_halt_cause),
  .mgr_csr_halted(mgr_csr_halted),
  .csr_mgr_restart(csr_mgr_restart),
  .reg_busy_error(u_csr.wr_do && (u_csr.wr_ring_busy || u_csr.wr_prod_range)),
  .s_axil_bvalid(s_axil_bvalid),
  .s_axil_bready(s_axil_bready),
  .s_axil_bresp(s_axil_bresp),
  .s_axil_rvalid(s_axil_rvalid),
  .s_axil_rready(s_axil_rready),
  .s_axil_rresp(s_axil_rresp),
  .ring_pending(u_csr.enable_q && (u_csr.prod_idx_q != u_csr.cons_idx_q)),
  .fetch_busy(u_axi_mgr.fetch_busy),
  .wb_busy(u_axi_mgr.wb_busy),
  .core_buf_rd_a_en(core_buf_rd_a_en),
  .rr_job_start(u_core.u_rate_recovery.job_start),
  .rr_walk_go(u_core.u_rate_recovery.walk_go),
  .rr_walk_gather(u_core.u_rate_recovery.walk_gather_q),
  .rr_gather_wide(u_core.u_rate_recovery.gather_wide),
  .rr_gather_row_end(u_core.u_rate_recovery.gather_row_end),
  .rr_gather_col(u_core.u_rate_recovery.gather_col_q),
  .rr_gather_count(u_core.u_rate_recovery.gather_count),
  .fetch_load_running(u_axi_mgr.u_fetch.load_state_q == u_axi_mgr.u_fetch.LOAD_RUN),
  .fetch_load_ending(u_axi_mgr.u_fetch.outst_q == '0
                     && (u_axi_mgr.u_fetch.req_left_q == '0 || u_axi_mgr.u_fetch.load_err_q)),
  .fetch_load_error(u_axi_mgr.u_fetch.load_err_q),
  .fetch_write_idle(u_axi_mgr.u_fetch.write_idle)
);
