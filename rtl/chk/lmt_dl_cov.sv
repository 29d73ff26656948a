// Cover points of lmt_dl: queues, outcomes, duplicates, errors, column table and two cores
module lmt_dl_cov
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
#(
  parameter int CORES = 2
) (
  input logic clk,
  input logic rst_sync_n,
  input logic [JOBQ_DEPTH-1:0] csr_fe_jobq_valid,
  input logic csr_fe_jobq_push,
  input logic submit_full,
  input logic [RESQ_CNT_W-1:0] resq_count,
  input logic ctrl_csr_rec_valid,
  input logic csr_ctrl_rec_ready,
  input logic [1:0][31:0] rec_head,
  input logic dup_check,
  input logic dup_found,
  input logic search_run,
  input logic ing_csr_pkt_active,
  input logic ing_csr_orphan,
  input logic ing_csr_overflow,
  input logic ing_csr_missing,
  input logic s_axil_bvalid,
  input logic s_axil_bready,
  input logic [1:0] s_axil_bresp,
  input logic s_axil_rvalid,
  input logic s_axil_rready,
  input logic [1:0] s_axil_rresp,
  input logic [CORES-1:0] disp_core_job_valid,
  input logic [CORES-1:0] core_disp_job_ready,
  input lmt_job_t [CORES-1:0] disp_core_job,
  input logic [CORES-1:0] core_port_req,
  input logic [CORES-1:0][E_W-1:0] port_core_llr_loaded,
  input logic [CORES-1:0] core_disp_res_valid,
  input logic [CORES-1:0] disp_core_res_ready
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

  // job queue
  c_jobq_full :
  cover property (csr_fe_jobq_valid == '1);
  c_submit_full :
  cover property (submit_full);
  c_submit_mid_search :
  cover property (csr_fe_jobq_push && csr_fe_jobq_valid[0]);

  // result queue full with a record waiting, which stalls the decoder
  c_resq_full :
  cover property (resq_count == RESQ_CNT_W'(RESQ_DEPTH) && ctrl_csr_rec_valid && !csr_ctrl_rec_ready);

  // per-core signals
  logic [CORES_MAX-1:0] drop_abort;
  logic [CORES_MAX-1:0] drop_ready;
  logic [CORES_MAX-1:0] drop_at_bound;
  logic [CORES_MAX-1:0] cols_req_valid;
  logic [CORES_MAX-1:0] cols_req_ready;
  logic [CORES_MAX-1:0] cols_k_match;
  logic [CORES_MAX-1:0] cols_build_start;
  logic [CORES_MAX-1:0] cols_in_use;
  logic [CORES_MAX-1:0] share_take;
  logic [CORES_MAX-1:0] port_owner;
  logic [CORES_MAX-1:0] port_wait;
  logic [CORES_MAX-1:0] res_valid;
  logic [CORES_MAX-1:0] res_ready;
  logic [CORES_MAX-1:0] decoding;

  // The second core and the router exist only with CORES = 2, which the bind
  // port list cannot test, so we reach them by name from inside a generate.
  // A one-core build ties the core 1 covers off, and its zero counts add nothing.
  for (genvar c = 0; c < CORES_MAX; c++) begin : g_core_state
    if (c < CORES) begin : g_built
      assign drop_abort[c] = g_core[c].u_core.seq_dp_abort;
      assign drop_ready[c] = g_core[c].u_core.u_tree_seq.u_lmt_tree_seq_chk.drop_ready;
      assign drop_at_bound[c] = g_core[c].u_core.u_tree_seq.u_lmt_tree_seq_chk.drop_at_bound;
      assign cols_req_valid[c] = g_core[c].u_core.ctor_cols_req_valid;
      assign cols_req_ready[c] = g_core[c].u_core.cols_ctor_req_ready;
      assign cols_k_match[c] = g_core[c].u_core.g_cols.u_crc_cols.u_ctrl.k_match;
      assign cols_build_start[c] = g_core[c].u_core.g_cols.u_crc_cols.u_ctrl.build_start;
      assign cols_in_use[c] = g_core[c].u_core.g_cols.u_crc_cols.u_ctrl.users_q != '0;
      assign share_take[c] = disp_core_job_valid[c] && core_disp_job_ready[c]
          && disp_core_job[c].share_llr;
      assign port_owner[c] = port_core_llr_loaded[c] != '0;
      assign port_wait[c] = core_port_req[c] && !port_owner[c];
      assign res_valid[c] = core_disp_res_valid[c];
      assign res_ready[c] = disp_core_res_ready[c];
      assign decoding[c] = g_core[c].u_core.u_tree_seq.run_state_q != '0;
    end else begin : g_absent
      assign drop_abort[c] = 1'b0;
      assign drop_ready[c] = 1'b0;
      assign drop_at_bound[c] = 1'b0;
      assign cols_req_valid[c] = 1'b0;
      assign cols_req_ready[c] = 1'b0;
      assign cols_k_match[c] = 1'b0;
      assign cols_build_start[c] = 1'b0;
      assign cols_in_use[c] = 1'b0;
      assign share_take[c] = 1'b0;
      assign port_owner[c] = 1'b0;
      assign port_wait[c] = 1'b0;
      assign res_valid[c] = 1'b0;
      assign res_ready[c] = 1'b0;
      assign decoding[c] = 1'b0;
    end
  end

  // Early drops while the result queue is full, with the next candidate
  // prepared, and that candidate's first step at the bound. Each core drops
  // on its own, so each core has its own pair.
  logic resq_full;
  logic [CORES_MAX-1:0] drop_resq_full_q;

  assign resq_full = (resq_count == RESQ_CNT_W'(RESQ_DEPTH));

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      drop_resq_full_q <= '0;
    end else begin
      for (int c = 0; c < CORES_MAX; c++) begin
        if (drop_abort[c]) begin
          drop_resq_full_q[c] <= resq_full;
        end
      end
    end
  end

  c_early_drop_resq_full :
  cover property (drop_abort[0] && drop_ready[0] && resq_full);
  c_early_drop_resq_full_at_bound :
  cover property (drop_at_bound[0] && drop_resq_full_q[0]);
  c_early_drop_resq_full_core1 :
  cover property (drop_abort[1] && drop_ready[1] && resq_full);
  c_early_drop_resq_full_at_bound_core1 :
  cover property (drop_at_bound[1] && drop_resq_full_q[1]);

  // records
  logic rec_fire;
  logic rec_summary;

  assign rec_fire = ctrl_csr_rec_valid && csr_ctrl_rec_ready;
  assign rec_summary = rec_head[0][REC_SUMMARY_BIT];

  c_same_dci :
  cover property (dup_check && dup_found);
  c_dup_flagged :
  cover property (rec_fire && !rec_summary && rec_head[0][REC_DUP_BIT]);
  c_dup_unchecked :
  cover property (rec_fire && !rec_summary && rec_head[0][REC_UNCHECKED_BIT]);
  c_summary_header_invalid :
  cover property (rec_fire && rec_summary && rec_head[0][1]);
  c_summary_overflow :
  cover property (rec_fire && rec_summary && rec_head[0][2]);
  c_summary_missing :
  cover property (rec_fire && rec_summary && rec_head[0][3]);
  c_summary_invalid_candidate :
  cover property (rec_fire && rec_summary && rec_head[1][22:16] != '0);
  c_summary_span_error :
  cover property (rec_fire && rec_summary && rec_head[1][30:24] != '0);

  // packet errors
  c_orphan_packet :
  cover property (ing_csr_orphan);
  c_overflow_packet :
  cover property (ing_csr_overflow);
  c_missing_packet :
  cover property (ing_csr_missing);

  // register port errors
  c_axil_write_error :
  cover property (s_axil_bvalid && s_axil_bready && s_axil_bresp == RESP_SLVERR);
  c_axil_read_error :
  cover property (s_axil_rvalid && s_axil_rready && s_axil_rresp == RESP_SLVERR);

  // column table, one per core
  logic [CORES_MAX-1:0] cols_waited_q;

  // set while a request for another K waits for the users of the old table
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      cols_waited_q <= '0;
    end else begin
      for (int c = 0; c < CORES_MAX; c++) begin
        if (cols_build_start[c]) begin
          cols_waited_q[c] <= 1'b0;
        end else if (cols_req_valid[c] && !cols_k_match[c] && cols_in_use[c]) begin
          cols_waited_q[c] <= 1'b1;
        end
      end
    end
  end

  c_cols_same_k_grant :
  cover property (cols_req_valid[0] && cols_req_ready[0] && cols_in_use[0]);
  c_cols_same_k_grant_core1 :
  cover property (cols_req_valid[1] && cols_req_ready[1] && cols_in_use[1]);
  c_cols_rebuild_waited :
  cover property (|(cols_build_start & cols_waited_q));

  // two cores
  logic [CORES_MAX-1:0] port_waited_q;
  logic route_full;

  if (CORES > 1) begin : g_route
    assign route_full = !g_two_cores.u_dispatch.route_in_ready;
  end else begin : g_no_route
    assign route_full = 1'b0;
  end

  // a core asked for the read port while the other core held it
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      port_waited_q <= '0;
    end else begin
      port_waited_q <= port_wait & {port_owner[0], port_owner[1]};
    end
  end

  c_cores_both_decoding :
  cover property (&decoding);
  c_port_handover_waiting :
  cover property (|(port_owner & port_waited_q));
  c_early_drop_other_owns_port :
  cover property (drop_abort[0] && port_owner[1]);
  c_early_drop_other_owns_port_core1 :
  cover property (drop_abort[1] && port_owner[0]);
  c_share_llr_core1 :
  cover property (share_take[1]);
  c_result_wait_core1 :
  cover property (res_valid[1] && !res_ready[1] && res_valid[0] && res_ready[0]);
  c_route_full :
  cover property (route_full);

  // reuse on core 0 is a core cover point
  logic unused_share_core0;
  assign unused_share_core0 = share_take[0];

  // resets of the front-end units
  c_reset_csr_busy :
  cover property (disable iff (1'b0) released && rst_sync_n && csr_fe_jobq_valid != '0 ##1 !rst_sync_n);
  c_reset_search_ctrl_busy :
  cover property (disable iff (1'b0) released && rst_sync_n && search_run ##1 !rst_sync_n);
  c_reset_ingest_busy :
  cover property (disable iff (1'b0) released && rst_sync_n && ing_csr_pkt_active ##1 !rst_sync_n);

endmodule

bind lmt_dl lmt_dl_cov #(
  .CORES(CORES)
) u_dl_cov (
  .clk(clk),
  .rst_sync_n(rst_sync_n),
  .csr_fe_jobq_valid(csr_fe_jobq_valid),
  .csr_fe_jobq_push(csr_fe_jobq_push),
  .submit_full(u_csr.submit_full),
  .resq_count(u_csr.resq_count_q),
  .ctrl_csr_rec_valid(ctrl_csr_rec_valid),
  .csr_ctrl_rec_ready(csr_ctrl_rec_ready),
  .rec_head(ctrl_csr_rec[1:0]),
  .dup_check(u_search_ctrl.u_rec.check_q),
  .dup_found(u_search_ctrl.u_dup.dup_found),
  .search_run(u_search_ctrl.u_rec.run_q),
  .ing_csr_pkt_active(ing_csr_pkt_active),
  .ing_csr_orphan(ing_csr_orphan),
  .ing_csr_overflow(ing_csr_overflow),
  .ing_csr_missing(ing_csr_missing),
  .s_axil_bvalid(s_axil_bvalid),
  .s_axil_bready(s_axil_bready),
  .s_axil_bresp(s_axil_bresp),
  .s_axil_rvalid(s_axil_rvalid),
  .s_axil_rready(s_axil_rready),
  .s_axil_rresp(s_axil_rresp),
  .disp_core_job_valid(disp_core_job_valid),
  .core_disp_job_ready(core_disp_job_ready),
  .disp_core_job(disp_core_job),
  .core_port_req(core_port_req),
  .port_core_llr_loaded(port_core_llr_loaded),
  .core_disp_res_valid(core_disp_res_valid),
  .disp_core_res_ready(disp_core_res_ready)
);
