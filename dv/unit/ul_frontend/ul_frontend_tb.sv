// Uplink front end without the decoder core, whose ports the testbench drives
module ul_frontend_tb
  import lmt_pkg::*;
#(
    parameter bit IHP_MACRO  = 1'b0,
    parameter int AXI_ADDR_W = 32,
    parameter int AXI_ID_W   = 4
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

    // AXI4 manager, read address
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,

    // read data
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [63:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    // write address
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,

    // write data
    output logic [63:0] m_axi_wdata,
    output logic [7:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,

    // write response
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,

    output logic irq,

    // core side, driven by the testbench
    output logic fe_core_job_valid,
    input logic core_fe_job_ready,
    output lmt_job_t fe_core_job,
    input logic [BUF_BANKS-1:0] core_buf_rd_en,
    input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] core_buf_rd_addr,
    output logic [BUF_BANKS-1:0][LLR_CH_W-1:0] buf_core_rd_llr,
    input logic core_fe_llr_done,
    input logic [JOB_ID_W-1:0] core_fe_llr_done_id,
    output logic [E_W-1:0] fe_core_llr_loaded,
    input logic core_fe_res_valid,
    output logic fe_core_res_ready,
    input lmt_res_hdr_t core_fe_res_hdr,
    input logic [RES_DATA_W-1:0] core_fe_res_data,
    input logic core_fe_res_last
);

  logic rst_sync_n;

  logic csr_mgr_enable;
  logic csr_mgr_restart;
  logic csr_mgr_ring_reset;
  logic [31:5] csr_mgr_ring_base;
  logic [lmt_ul_pkg::IDX_W-1:0] csr_mgr_ring_size;
  logic [lmt_ul_pkg::IDX_W-1:0] csr_mgr_prod_idx;
  logic [lmt_ul_pkg::IDX_W-1:0] csr_mgr_cons_idx;
  logic mgr_csr_done;
  logic mgr_csr_halt;
  logic mgr_csr_halted;
  logic [lmt_ul_pkg::CAUSE_W-1:0] mgr_csr_halt_cause;
  logic [lmt_ul_pkg::IDX_W-1:0] mgr_csr_halt_idx;
  logic mgr_csr_busy;

  logic [BUF_BANKS-1:0] fe_buf_wr_en;
  logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] fe_buf_wr_addr;
  logic [BUF_BANKS-1:0][LLR_CH_W-1:0] fe_buf_wr_llr;


  lmt_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  lmt_csr_ul u_csr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .s_axil_awaddr(s_axil_awaddr),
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
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .csr_mgr_enable(csr_mgr_enable),
      .csr_mgr_restart(csr_mgr_restart),
      .csr_mgr_ring_reset(csr_mgr_ring_reset),
      .csr_mgr_ring_base(csr_mgr_ring_base),
      .csr_mgr_ring_size(csr_mgr_ring_size),
      .csr_mgr_prod_idx(csr_mgr_prod_idx),
      .csr_mgr_cons_idx(csr_mgr_cons_idx),
      .mgr_csr_done(mgr_csr_done),
      .mgr_csr_halt(mgr_csr_halt),
      .mgr_csr_halted(mgr_csr_halted),
      .mgr_csr_halt_cause(mgr_csr_halt_cause),
      .mgr_csr_halt_idx(mgr_csr_halt_idx),
      .mgr_csr_busy(mgr_csr_busy),
      .irq(irq)
  );

  lmt_axi_mgr #(
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_ID_W  (AXI_ID_W)
  ) u_axi_mgr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .csr_mgr_enable(csr_mgr_enable),
      .csr_mgr_restart(csr_mgr_restart),
      .csr_mgr_ring_reset(csr_mgr_ring_reset),
      .csr_mgr_ring_base(csr_mgr_ring_base),
      .csr_mgr_ring_size(csr_mgr_ring_size),
      .csr_mgr_prod_idx(csr_mgr_prod_idx),
      .csr_mgr_cons_idx(csr_mgr_cons_idx),
      .mgr_csr_done(mgr_csr_done),
      .mgr_csr_halt(mgr_csr_halt),
      .mgr_csr_halted(mgr_csr_halted),
      .mgr_csr_halt_cause(mgr_csr_halt_cause),
      .mgr_csr_halt_idx(mgr_csr_halt_idx),
      .mgr_csr_busy(mgr_csr_busy),
      .fe_buf_wr_en(fe_buf_wr_en),
      .fe_buf_wr_addr(fe_buf_wr_addr),
      .fe_buf_wr_llr(fe_buf_wr_llr),
      .fe_core_job_valid(fe_core_job_valid),
      .core_fe_job_ready(core_fe_job_ready),
      .fe_core_job(fe_core_job),
      .core_fe_llr_done(core_fe_llr_done),
      .core_fe_llr_done_id(core_fe_llr_done_id),
      .fe_core_llr_loaded(fe_core_llr_loaded),
      .core_fe_res_valid(core_fe_res_valid),
      .fe_core_res_ready(fe_core_res_ready),
      .core_fe_res_hdr(core_fe_res_hdr),
      .core_fe_res_data(core_fe_res_data),
      .core_fe_res_last(core_fe_res_last)
  );

  lmt_llr_buffer #(
      .DEPTH(BUF_DEPTH_UL),
      .IHP_MACRO(IHP_MACRO)
  ) u_llr_buffer (
      .clk(clk),
      .wr_en(fe_buf_wr_en),
      .wr_addr(fe_buf_wr_addr),
      .wr_llr(fe_buf_wr_llr),
      .rd_en(core_buf_rd_en),
      .rd_addr(core_buf_rd_addr),
      .rd_llr(buf_core_rd_llr),
      .rd_a_en('0),
      .rd_a_addr('0),
      .rd_a_llr()
  );

endmodule
