// AXI4 manager checks of the uplink front end
module lmt_axi_mgr_chk
  import lmt_pkg::*;
  import lmt_ul_pkg::*;
#(
  parameter int AXI_ADDR_W = 32,
  parameter int AXI_ID_W   = 4
) (
  input logic clk,
  input logic rst_n,

  input logic [AXI_ID_W-1:0] m_axi_arid,
  input logic [AXI_ADDR_W-1:0] m_axi_araddr,
  input logic [7:0] m_axi_arlen,
  input logic [2:0] m_axi_arsize,
  input logic [1:0] m_axi_arburst,
  input logic [3:0] m_axi_arcache,
  input logic [2:0] m_axi_arprot,
  input logic m_axi_arvalid,
  input logic m_axi_arready,
  input logic [AXI_ID_W-1:0] m_axi_rid,
  input logic m_axi_rresp_err,
  input logic m_axi_rlast,
  input logic m_axi_rvalid,
  input logic m_axi_rready,
  input logic [AXI_ID_W-1:0] m_axi_awid,
  input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
  input logic [7:0] m_axi_awlen,
  input logic [2:0] m_axi_awsize,
  input logic [1:0] m_axi_awburst,
  input logic [3:0] m_axi_awcache,
  input logic [2:0] m_axi_awprot,
  input logic m_axi_awvalid,
  input logic m_axi_awready,
  input logic [63:0] m_axi_wdata,
  input logic [7:0] m_axi_wstrb,
  input logic m_axi_wlast,
  input logic m_axi_wvalid,
  input logic m_axi_wready,
  input logic m_axi_bresp_err,
  input logic m_axi_bvalid,
  input logic m_axi_bready,

  input logic fe_core_job_valid,
  input logic core_fe_job_ready,
  input lmt_job_t fe_core_job,
  input logic [BUF_BANKS-1:0] fe_buf_wr_en,
  input logic beat_written,
  input logic desc_take,
  input logic [1:0] wb_owner,

  input logic csr_mgr_enable,
  input logic csr_mgr_restart,
  input logic [IDX_W-1:0] csr_mgr_prod_idx,
  input logic [IDX_W-1:0] csr_mgr_cons_idx,
  input logic mgr_csr_halted,
  input logic mgr_csr_busy,
  input logic wb_flush
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int LEN_QUEUE = 4;

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // reads in flight per ID
  logic [3:0] llr_bursts_q;
  logic [3:0] desc_bursts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_bursts_q  <= '0;
      desc_bursts_q <= '0;
    end else begin
      llr_bursts_q <= llr_bursts_q + 4'(ar_fire && m_axi_arid == AXI_ID_W'(1))
          - 4'(r_fire && m_axi_rlast && m_axi_rid == AXI_ID_W'(1));
      desc_bursts_q <= desc_bursts_q + 4'(ar_fire && m_axi_arid == AXI_ID_W'(0))
          - 4'(r_fire && m_axi_rlast && m_axi_rid == AXI_ID_W'(0));
    end
  end

  // write burst lengths in address order, for wlast
  logic [7:0] len_queue_q[LEN_QUEUE];
  logic [1:0] len_wr_q;
  logic [1:0] len_rd_q;
  logic [2:0] len_count_q;
  logic [7:0] w_beat_q;
  logic [3:0] writes_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_wr_q <= '0;
      len_rd_q <= '0;
      len_count_q <= '0;
      w_beat_q <= '0;
      writes_open_q <= '0;
    end else begin
      if (aw_fire) begin
        len_wr_q <= len_wr_q + 1'b1;
      end
      if (w_fire && m_axi_wlast) begin
        len_rd_q <= len_rd_q + 1'b1;
      end
      len_count_q <= len_count_q + 3'(aw_fire) - 3'(w_fire && m_axi_wlast);
      if (w_fire) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
      end
      writes_open_q <= writes_open_q + 4'(aw_fire) - 4'(b_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      len_queue_q[len_wr_q] <= m_axi_awlen;
    end
  end

  // Nothing is presented in reset. The outputs are sampled on the falling
  // edge, after the first rising edge in reset has cleared every flop: a reset
  // net that starts low gives the flops no edge before it in a two-state
  // simulation, and a reset that falls just before a rising edge may not have
  // cleared them yet in silicon either. A falling edge can also come first,
  // in the first evaluation of a random initial state, so the checks wait
  // for reset_seen.
  assert property (@(negedge clk) !rst_n && reset_seen |-> !m_axi_arvalid && !m_axi_awvalid);
  assert property (@(negedge clk) !rst_n && reset_seen |-> !m_axi_wvalid);
  assert property (@(negedge clk) !rst_n && reset_seen |-> !m_axi_rready && !m_axi_bready);

  // valid held with a stable payload until ready
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fe_core_job_valid && !core_fe_job_ready |=> fe_core_job_valid && $stable(
      fe_core_job
  ));

  // a descriptor with more retries than a core runs never reaches it
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fe_core_job_valid |-> fe_core_job.flips <= FLIPS_W'(FLIPS_MAX));

  // burst shape
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_arvalid |-> m_axi_arlen <= 8'd15 && m_axi_arsize == 3'd3 && m_axi_arburst == 2'b01
                      && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0
                      && m_axi_araddr[2:0] == 3'd0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_awvalid |-> m_axi_awlen <= 8'd15 && m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01
                      && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0
                      && m_axi_awid == '0 && m_axi_awaddr[2:0] == 3'd0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_axi_wvalid |-> m_axi_wstrb == 8'hFF);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_arvalid |-> m_axi_arid == AXI_ID_W'(1)
                      || (m_axi_arid == '0 && m_axi_arlen == 8'd3 && m_axi_araddr[4:0] == 5'd0));

  // no burst crosses a 4 KB boundary
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_arvalid |-> {1'b0, m_axi_araddr[11:0]} + {2'b0, m_axi_arlen + 1'b1, 3'd0}
                      <= 14'd4096);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + {2'b0, m_axi_awlen + 1'b1, 3'd0}
                      <= 14'd4096);

  // read limits
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) llr_bursts_q <= 4'd4);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) desc_bursts_q <= 4'd1);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_rvalid |-> m_axi_rid == '0 || m_axi_rid == AXI_ID_W'(1));

  // write data only after its address, wlast exactly on the last beat
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) w_fire |-> len_count_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    w_fire && len_count_q != '0 |-> m_axi_wlast == (w_beat_q == len_queue_q[len_rd_q]));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) len_count_q <= 3'(LEN_QUEUE));
  // Records are written without waiting for earlier responses, so up to four
  // pending jobs of two bursts each and one status word can be open.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) writes_open_q <= 4'd9);

  // buffer writes come only from LLR beats, at most two of them in the write pipeline
  logic [1:0] beats_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_held_q <= '0;
    end else begin
      beats_held_q <= beats_held_q + 2'(r_fire && m_axi_rid == AXI_ID_W'(1)) - 2'(beat_written);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fe_buf_wr_en != '0 |-> beats_held_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_written |-> beats_held_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beats_held_q <= 2'd2);

  // An idle engine that may fetch and has descriptors pending reads the next
  // one at once. This also holds after a restart, once the drain has ended.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    csr_mgr_enable && !mgr_csr_halted && !wb_flush && !mgr_csr_busy
    && csr_mgr_prod_idx != csr_mgr_cons_idx |=> m_axi_arvalid && m_axi_arid == '0);

  // -------------------------------------------------------------------
  // halt and drain

  localparam logic [1:0] CHAN_RECORD = 2'd1;
  localparam logic [1:0] CHAN_STATUS = 2'd2;
  localparam int KIND_QUEUE = 16;
  localparam int KIND_PTR_W = $clog2(KIND_QUEUE);

  // new addresses, not the cycles in which one waits for ready
  logic ar_held_q;
  logic aw_held_q;
  logic desc_start;
  logic llr_start;
  logic aw_start;
  logic status_aw;
  logic record_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      aw_held_q <= 1'b0;
    end else begin
      ar_held_q <= m_axi_arvalid && !m_axi_arready;
      aw_held_q <= m_axi_awvalid && !m_axi_awready;
    end
  end

  assign desc_start = m_axi_arvalid && !ar_held_q && m_axi_arid == '0;
  assign llr_start = m_axi_arvalid && !ar_held_q && m_axi_arid == AXI_ID_W'(1);
  assign aw_start = m_axi_awvalid && !aw_held_q;
  assign status_aw = m_axi_awvalid && wb_owner == CHAN_STATUS;
  assign record_start = aw_start && wb_owner == CHAN_RECORD;

  // The halt cycle is the first one with halted set. The engine stays
  // stopped until a restart has cleared the halt and the drain has ended.
  logic stopped;
  logic stopped_q;
  logic flush_q;
  logic restart;

  assign stopped = mgr_csr_halted || wb_flush;
  assign restart = csr_mgr_restart && mgr_csr_halted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
      flush_q   <= 1'b0;
    end else begin
      stopped_q <= stopped;
      flush_q   <= wb_flush;
    end
  end

  // A descriptor read error outside a drain stops the fetch at that
  // descriptor. Once the failed descriptor has left the descriptor stage,
  // the job ahead of it has finished its LLR reads.
  logic desc_err_q;
  logic desc_failed_q;
  logic failed_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_err_q <= 1'b0;
      desc_failed_q <= 1'b0;
      failed_taken_q <= 1'b0;
    end else begin
      if (r_fire && m_axi_rid == '0) begin
        desc_err_q <= !m_axi_rlast && (desc_err_q || m_axi_rresp_err);
      end

      if (restart) begin
        desc_failed_q  <= 1'b0;
        failed_taken_q <= 1'b0;
      end else begin
        if (r_fire && m_axi_rid == '0 && m_axi_rlast && (desc_err_q || m_axi_rresp_err) && !wb_flush) begin
          desc_failed_q <= 1'b1;
        end
        if (desc_take && desc_failed_q) begin
          failed_taken_q <= 1'b1;
        end
      end
    end
  end

  // write kinds in address order, to pair each with its response
  logic [KIND_QUEUE-1:0] kind_status_q;
  logic [KIND_PTR_W-1:0] kind_wr_q;
  logic [KIND_PTR_W-1:0] kind_rd_q;
  logic [1:0] status_open_q;
  logic status_okay;

  assign status_okay = b_fire && kind_status_q[kind_rd_q] && !m_axi_bresp_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_wr_q <= '0;
      kind_rd_q <= '0;
      status_open_q <= '0;
    end else begin
      if (aw_fire) begin
        kind_wr_q <= kind_wr_q + 1'b1;
      end
      if (b_fire) begin
        kind_rd_q <= kind_rd_q + 1'b1;
      end
      status_open_q <= status_open_q + 2'(aw_fire && wb_owner == CHAN_STATUS)
          - 2'(b_fire && kind_status_q[kind_rd_q]);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      kind_status_q[kind_wr_q] <= wb_owner == CHAN_STATUS;
    end
  end

  // record bursts since the record side took the write channels
  logic [1:0] record_bursts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_bursts_q <= '0;
    end else if (wb_owner != CHAN_RECORD) begin
      record_bursts_q <= '0;
    end else if (record_start) begin
      record_bursts_q <= record_bursts_q + 1'b1;
    end
  end

  // Jobs from their descriptor read to the OKAY response of their status
  // word. The jobs left when a drain ends have been dropped.
  logic [3:0] jobs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q <= '0;
    end else begin
      jobs_q <= ((flush_q && !wb_flush) ? '0 : jobs_q) + 4'(desc_start) - 4'(status_okay);
    end
  end

  // no descriptor read after the halt cycle
  desc_after_halt :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) desc_start |-> !(stopped && stopped_q));

  // nothing behind a failed descriptor read
  desc_after_desc_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) desc_start |-> !desc_failed_q);
  llr_after_desc_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) llr_start |-> !failed_taken_q);

  // no status word in a halt or its drain
  status_after_halt :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) status_aw |-> !stopped);

  // one status word at a time, the next address only after the last response
  status_one_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) status_aw |-> status_open_q == '0);

  // after the halt cycle only the second burst of a record already started
  record_after_halt :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    record_start && record_bursts_q == '0 |-> !(stopped && stopped_q));
  record_two_bursts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) record_start |-> record_bursts_q <= 2'd1);

  // the halted job and at most nine jobs of its drain
  jobs_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) jobs_q <= 4'd10);

endmodule

bind lmt_axi_mgr lmt_axi_mgr_chk #(
  .AXI_ADDR_W(AXI_ADDR_W),
  .AXI_ID_W  (AXI_ID_W)
) u_lmt_axi_mgr_chk (
  .clk(clk),
  .rst_n(rst_n),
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
  .m_axi_rresp_err(m_axi_rresp[1]),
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
  .m_axi_bresp_err(m_axi_bresp[1]),
  .m_axi_bvalid(m_axi_bvalid),
  .m_axi_bready(m_axi_bready),
  .fe_core_job_valid(fe_core_job_valid),
  .core_fe_job_ready(core_fe_job_ready),
  .fe_core_job(fe_core_job),
  .fe_buf_wr_en(fe_buf_wr_en),
  .beat_written(u_fetch.beat_written),
  .desc_take(u_fetch.desc_take),
  .wb_owner(u_writeback.owner_q),
  .csr_mgr_enable(csr_mgr_enable),
  .csr_mgr_restart(csr_mgr_restart),
  .csr_mgr_prod_idx(csr_mgr_prod_idx),
  .csr_mgr_cons_idx(csr_mgr_cons_idx),
  .mgr_csr_halted(mgr_csr_halted),
  .mgr_csr_busy(mgr_csr_busy),
  .wb_flush(wb_flush)
);
