// Downlink polar decoder with blind search
//
// The register block, the LLR ingest and buffer and the search controller are
// single. With two cores, a router commits each job token to one core and a
// route FIFO keeps the dispatch order, in which the merge returns the results,
// while the cores take turns at the buffer's read port. One core is wired
// straight to the search controller.
module lmt_dl
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
#(
  parameter bit IHP_MACRO = 1'b0,
  parameter int CORES = 2
) (
  input logic clk,
  input logic rst_n,

  // AXI4-Lite subordinate
  input logic [11:0] s_axil_awaddr,
  input logic [2:0] s_axil_awprot,
  input logic s_axil_awvalid,
  output logic s_axil_awready,
  input logic [31:0] s_axil_wdata,
  input logic [3:0] s_axil_wstrb,
  input logic s_axil_wvalid,
  output logic s_axil_wready,
  output logic [1:0] s_axil_bresp,
  output logic s_axil_bvalid,
  input logic s_axil_bready,
  input logic [11:0] s_axil_araddr,
  input logic [2:0] s_axil_arprot,
  input logic s_axil_arvalid,
  output logic s_axil_arready,
  output logic [31:0] s_axil_rdata,
  output logic [1:0] s_axil_rresp,
  output logic s_axil_rvalid,
  input logic s_axil_rready,

  // AXI4-Stream LLR input
  input logic [63:0] s_axis_tdata,
  input logic [TAG_W-1:0] s_axis_tuser,
  input logic s_axis_tlast,
  input logic s_axis_tvalid,
  output logic s_axis_tready,

  output logic irq
);

  // Tokens that both cores can hold from intake to result, six each, so that
  // the route FIFO never fills while a core could take one. A router slot is
  // loaded only when its core's code construction is idle, so the slot adds
  // nothing to a core's six.
  localparam int ROUTE_DEPTH = 12;

  logic rst_sync_n;

  // job queue
  logic [JOBQ_DEPTH-1:0] csr_fe_jobq_valid;
  lmt_search_t [JOBQ_DEPTH-1:0] csr_fe_jobq_search;
  logic [JOBQ_DEPTH-1:0][TAG_W-1:0] csr_ing_jobq_tag;
  lmt_cand_t [CAND_MAX-1:0] csr_ctrl_head_cand;
  logic csr_fe_jobq_push;
  logic csr_fe_jobq_pop;
  logic [TIMEOUT_W-1:0] csr_ing_pkt_timeout;
  logic [JOBQ_DEPTH-1:0] ctrl_ing_hdr_ok;

  // ingest
  logic ing_csr_orphan;
  logic ing_csr_overflow;
  logic ing_csr_missing;
  logic ing_csr_pkt_active;
  logic ing_ctrl_bound;
  logic ing_ctrl_ended;
  logic ing_ctrl_overflow;
  logic ing_ctrl_missing;
  logic ing_ctrl_close;
  logic [LOADED_W-1:0] ing_ctrl_loaded;
  logic [SEARCH_CYC_W-1:0] ing_ctrl_cycles;
  logic ctrl_ing_buf_release;
  logic [BUF_BANKS-1:0] ing_buf_wr_en;
  logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] ing_buf_wr_addr;
  logic [BUF_BANKS-1:0][LLR_CH_W-1:0] ing_buf_wr_llr;

  // records
  logic ctrl_csr_rec_valid;
  logic csr_ctrl_rec_ready;
  lmt_record_t ctrl_csr_rec;

  // search controller to the cores
  logic ctrl_disp_search_start;
  logic fe_core_job_valid;
  logic core_fe_job_ready;
  lmt_job_t fe_core_job;
  logic [CORES_MAX-1:0] core_fe_llr_done;
  logic core_fe_res_valid;
  logic fe_core_res_ready;
  lmt_res_hdr_t core_fe_res_hdr;
  logic [RES_DATA_W-1:0] core_fe_res_data;
  logic core_fe_res_last;
  logic core_csr_idle;

  // buffer read port
  logic [BUF_BANKS-1:0] port_buf_rd_en;
  logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] port_buf_rd_addr;
  logic [BUF_BANKS-1:0][LLR_CH_W-1:0] buf_core_rd_llr;

  // port A reads, unused by the downlink
  logic [BUF_BANKS-1:0][LLR_CH_W-1:0] buf_rd_a_llr;
  logic [CORES-1:0][BUF_BANKS-1:0] core_buf_rd_a_en;
  logic [CORES-1:0][BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] core_buf_rd_a_addr;

  // per core
  logic [CORES-1:0] disp_core_job_valid;
  logic [CORES-1:0] core_disp_job_ready;
  lmt_job_t [CORES-1:0] disp_core_job;
  logic [CORES-1:0][E_W-1:0] port_core_llr_loaded;
  logic [CORES-1:0][BUF_BANKS-1:0] core_port_rd_en;
  logic [CORES-1:0][BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] core_port_rd_addr;
  logic [CORES-1:0] core_port_req;
  logic [CORES-1:0][JOB_ID_W-1:0] core_port_req_id;
  logic [CORES-1:0] core_llr_done;
  logic [CORES-1:0][JOB_ID_W-1:0] core_llr_done_id;
  logic [CORES-1:0] core_disp_res_valid;
  logic [CORES-1:0] disp_core_res_ready;
  lmt_res_hdr_t [CORES-1:0] core_disp_res_hdr;
  logic [CORES-1:0][RES_DATA_W-1:0] core_disp_res_data;
  logic [CORES-1:0] core_disp_res_last;
  logic [CORES-1:0] core_idle;

  initial begin
    if (CORES < 1 || CORES > CORES_MAX) begin
      $fatal(1, "lmt_dl: CORES must be 1 or 2");
    end
  end

  lmt_reset_sync u_reset_sync (
    .clk(clk),
    .rst_n(rst_n),
    .rst_sync_n(rst_sync_n)
  );

  lmt_csr_dl #(
    .IHP_MACRO(IHP_MACRO),
    .CORES(CORES)
  ) u_csr (
    .clk(clk),
    .rst_n(rst_sync_n),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(s_axil_awprot),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arprot(s_axil_arprot),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .irq(irq),
    .csr_fe_jobq_valid(csr_fe_jobq_valid),
    .csr_fe_jobq_search(csr_fe_jobq_search),
    .csr_ctrl_head_cand(csr_ctrl_head_cand),
    .csr_fe_jobq_push(csr_fe_jobq_push),
    .csr_fe_jobq_pop(csr_fe_jobq_pop),
    .csr_ing_pkt_timeout(csr_ing_pkt_timeout),
    .ing_csr_orphan(ing_csr_orphan),
    .ing_csr_overflow(ing_csr_overflow),
    .ing_csr_missing(ing_csr_missing),
    .ing_csr_pkt_active(ing_csr_pkt_active),
    .ctrl_csr_rec_valid(ctrl_csr_rec_valid),
    .csr_ctrl_rec_ready(csr_ctrl_rec_ready),
    .ctrl_csr_rec(ctrl_csr_rec),
    .core_csr_idle(core_csr_idle)
  );

  for (genvar entry = 0; entry < JOBQ_DEPTH; entry++) begin : g_tag
    assign csr_ing_jobq_tag[entry] = csr_fe_jobq_search[entry].tag;
  end

  lmt_llr_ingest u_ingest (
    .clk(clk),
    .rst_n(rst_sync_n),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tuser(s_axis_tuser),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .ing_buf_wr_en(ing_buf_wr_en),
    .ing_buf_wr_addr(ing_buf_wr_addr),
    .ing_buf_wr_llr(ing_buf_wr_llr),
    .csr_fe_jobq_valid(csr_fe_jobq_valid),
    .csr_ing_jobq_tag(csr_ing_jobq_tag),
    .csr_fe_jobq_push(csr_fe_jobq_push),
    .csr_fe_jobq_pop(csr_fe_jobq_pop),
    .csr_ing_pkt_timeout(csr_ing_pkt_timeout),
    .ctrl_ing_hdr_ok(ctrl_ing_hdr_ok),
    .ing_ctrl_bound(ing_ctrl_bound),
    .ing_ctrl_ended(ing_ctrl_ended),
    .ing_ctrl_overflow(ing_ctrl_overflow),
    .ing_ctrl_missing(ing_ctrl_missing),
    .ing_ctrl_close(ing_ctrl_close),
    .ing_ctrl_loaded(ing_ctrl_loaded),
    .ing_ctrl_cycles(ing_ctrl_cycles),
    .ctrl_ing_buf_release(ctrl_ing_buf_release),
    .ing_csr_orphan(ing_csr_orphan),
    .ing_csr_overflow(ing_csr_overflow),
    .ing_csr_missing(ing_csr_missing),
    .ing_csr_pkt_active(ing_csr_pkt_active)
  );

  lmt_llr_buffer #(
    .DEPTH(BUF_DEPTH_DL),
    .IHP_MACRO(IHP_MACRO),
    .READ_A(1'b0)
  ) u_llr_buffer (
    .clk(clk),
    .wr_en(ing_buf_wr_en),
    .wr_addr(ing_buf_wr_addr),
    .wr_llr(ing_buf_wr_llr),
    .rd_en(port_buf_rd_en),
    .rd_addr(port_buf_rd_addr),
    .rd_llr(buf_core_rd_llr),
    .rd_a_en('0),
    .rd_a_addr('0),
    .rd_a_llr(buf_rd_a_llr)
  );

  lmt_search_ctrl u_search_ctrl (
    .clk(clk),
    .rst_n(rst_sync_n),
    .csr_ctrl_head_valid(csr_fe_jobq_valid[0]),
    .csr_fe_jobq_search(csr_fe_jobq_search),
    .csr_ctrl_head_cand(csr_ctrl_head_cand),
    .ctrl_ing_hdr_ok(ctrl_ing_hdr_ok),
    .ing_ctrl_bound(ing_ctrl_bound),
    .ing_ctrl_ended(ing_ctrl_ended),
    .ing_ctrl_overflow(ing_ctrl_overflow),
    .ing_ctrl_missing(ing_ctrl_missing),
    .ing_ctrl_close(ing_ctrl_close),
    .ing_ctrl_loaded(ing_ctrl_loaded),
    .ing_ctrl_cycles(ing_ctrl_cycles),
    .ctrl_ing_buf_release(ctrl_ing_buf_release),
    .fe_core_job_valid(fe_core_job_valid),
    .core_fe_job_ready(core_fe_job_ready),
    .fe_core_job(fe_core_job),
    .ctrl_disp_search_start(ctrl_disp_search_start),
    .core_fe_llr_done(core_fe_llr_done),
    .core_fe_res_valid(core_fe_res_valid),
    .fe_core_res_ready(fe_core_res_ready),
    .core_fe_res_hdr(core_fe_res_hdr),
    .core_fe_res_data(core_fe_res_data),
    .core_fe_res_last(core_fe_res_last),
    .ctrl_csr_rec_valid(ctrl_csr_rec_valid),
    .csr_ctrl_rec_ready(csr_ctrl_rec_ready),
    .ctrl_csr_rec(ctrl_csr_rec)
  );

  assign core_fe_llr_done = CORES_MAX'(core_llr_done);
  assign core_csr_idle = &core_idle;

  if (CORES == 1) begin : g_one_core
    // candidates are dispatched only once their span is loaded
    assign disp_core_job_valid = fe_core_job_valid;
    assign core_fe_job_ready = core_disp_job_ready[0];
    assign disp_core_job = fe_core_job;
    assign port_core_llr_loaded = '1;
    assign port_buf_rd_en = core_port_rd_en[0];
    assign port_buf_rd_addr = core_port_rd_addr[0];
    assign core_fe_res_valid = core_disp_res_valid[0];
    assign disp_core_res_ready = fe_core_res_ready;
    assign core_fe_res_hdr = core_disp_res_hdr[0];
    assign core_fe_res_data = core_disp_res_data[0];
    assign core_fe_res_last = core_disp_res_last[0];

    logic unused_one_core;
    assign unused_one_core = ^{ctrl_disp_search_start, core_port_req, core_port_req_id};
  end else begin : g_two_cores
    logic [JOB_ID_W-1:0] disp_port_head_id;

    lmt_core_dispatch #(
      .CORES(CORES),
      .ROUTE_DEPTH(ROUTE_DEPTH)
    ) u_dispatch (
      .clk(clk),
      .rst_n(rst_sync_n),
      .fe_disp_search_start(ctrl_disp_search_start),
      .fe_disp_job_valid(fe_core_job_valid),
      .disp_fe_job_ready(core_fe_job_ready),
      .fe_disp_job(fe_core_job),
      .disp_core_job_valid(disp_core_job_valid),
      .core_disp_job_ready(core_disp_job_ready),
      .disp_core_job(disp_core_job),
      .core_disp_res_valid(core_disp_res_valid),
      .disp_core_res_ready(disp_core_res_ready),
      .core_disp_res_hdr(core_disp_res_hdr),
      .core_disp_res_data(core_disp_res_data),
      .core_disp_res_last(core_disp_res_last),
      .disp_fe_res_valid(core_fe_res_valid),
      .fe_disp_res_ready(fe_core_res_ready),
      .disp_fe_res_hdr(core_fe_res_hdr),
      .disp_fe_res_data(core_fe_res_data),
      .disp_fe_res_last(core_fe_res_last),
      .disp_port_head_id(disp_port_head_id)
    );

    lmt_llr_port #(
      .CORES(CORES)
    ) u_llr_port (
      .clk(clk),
      .rst_n(rst_sync_n),
      .disp_port_head_id(disp_port_head_id),
      .core_port_req(core_port_req),
      .core_port_req_id(core_port_req_id),
      .port_core_llr_loaded(port_core_llr_loaded),
      .core_port_rd_en(core_port_rd_en),
      .core_port_rd_addr(core_port_rd_addr),
      .port_buf_rd_en(port_buf_rd_en),
      .port_buf_rd_addr(port_buf_rd_addr)
    );
  end

  // Every core sees the buffer's read data, and only the one that read it
  // takes it.
  for (genvar core = 0; core < CORES; core++) begin : g_core
    lmt_core #(
      .N_MAX(512),
      .IHP_MACRO(IHP_MACRO),
      .CRC_ILV(1'b1),
      .GATHER_WIDE(1'b0)
    ) u_core (
      .clk(clk),
      .rst_n(rst_sync_n),
      .fe_core_job_valid(disp_core_job_valid[core]),
      .core_fe_job_ready(core_disp_job_ready[core]),
      .fe_core_job(disp_core_job[core]),
      .fe_core_llr_loaded(port_core_llr_loaded[core]),
      .core_buf_rd_en(core_port_rd_en[core]),
      .core_buf_rd_addr(core_port_rd_addr[core]),
      .buf_core_rd_llr(buf_core_rd_llr),
      .core_buf_rd_a_en(core_buf_rd_a_en[core]),
      .core_buf_rd_a_addr(core_buf_rd_a_addr[core]),
      .buf_core_rd_a_llr('0),
      .core_fe_llr_req(core_port_req[core]),
      .core_fe_llr_req_id(core_port_req_id[core]),
      .core_fe_llr_done(core_llr_done[core]),
      .core_fe_llr_done_id(core_llr_done_id[core]),
      .core_fe_res_valid(core_disp_res_valid[core]),
      .fe_core_res_ready(disp_core_res_ready[core]),
      .core_fe_res_hdr(core_disp_res_hdr[core]),
      .core_fe_res_data(core_disp_res_data[core]),
      .core_fe_res_last(core_disp_res_last[core]),
      .core_fe_idle(core_idle[core])
    );
  end

  logic unused_llr_done_id;
  assign unused_llr_done_id = ^core_llr_done_id;

  logic unused_rd_a;
  assign unused_rd_a = ^{buf_rd_a_llr, core_buf_rd_a_en, core_buf_rd_a_addr};

endmodule
