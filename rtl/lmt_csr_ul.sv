// Uplink control and status registers behind an AXI4-Lite subordinate
//
// Write address and write data are captured separately, in either order, and
// the write is performed in the cycle after both are held, with its response
// registered. Reads are answered from the register values at the cycle the
// address is accepted, so a read accepted with a write sees the old value.
// The ring indices, the halt state and the busy flag come from lmt_axi_mgr.
module lmt_csr_ul
  import lmt_ul_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // AXI4-Lite subordinate
  input logic [11:0] s_axil_awaddr,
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
  input logic s_axil_arvalid,
  output logic s_axil_arready,
  output logic [31:0] s_axil_rdata,
  output logic [1:0] s_axil_rresp,
  output logic s_axil_rvalid,
  input logic s_axil_rready,

  // engine control
  output logic csr_mgr_enable,
  output logic csr_mgr_restart,
  output logic csr_mgr_ring_reset,
  output logic [31:5] csr_mgr_ring_base,
  output logic [IDX_W-1:0] csr_mgr_ring_size,
  output logic [IDX_W-1:0] csr_mgr_prod_idx,
  output logic [IDX_W-1:0] csr_mgr_cons_idx,

  // engine status
  input logic mgr_csr_done,
  input logic mgr_csr_halt,
  input logic mgr_csr_halted,
  input logic [CAUSE_W-1:0] mgr_csr_halt_cause,
  input logic [IDX_W-1:0] mgr_csr_halt_idx,
  input logic mgr_csr_busy,

  output logic irq
);

  localparam logic [31:0] ID_VALUE = 32'h4C4D5455;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;
  // one decoder core in CAPS[11:9], up to eight retries in [15:12]
  localparam logic [31:0] CAPS_VALUE = 32'h0000_838A;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int REG_IDX_W = 10;

  typedef enum logic [REG_IDX_W-1:0] {
    REG_ID = 10'h000,
    REG_VERSION = 10'h001,
    REG_CAPS = 10'h002,
    REG_STATUS = 10'h003,
    REG_ERR = 10'h004,
    REG_IRQ_STATUS = 10'h005,
    REG_IRQ_ENABLE = 10'h006,
    REG_CTRL = 10'h007,
    REG_RING_BASE = 10'h008,
    REG_RING_SIZE = 10'h009,
    REG_PROD_IDX = 10'h00A,
    REG_CONS_IDX = 10'h00B
  } lmt_ul_reg_e;

  localparam int ERR_HALT = 0;
  localparam int ERR_UNMAPPED = 1;
  localparam int ERR_REG_BUSY = 2;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_HALT = 1;

  // registers
  logic live_q;
  logic [2:0] err_q;
  logic [1:0] irq_status_q;
  logic [1:0] irq_enable_q;
  logic enable_q;
  logic [31:5] ring_base_q;
  logic [IDX_W-1:0] ring_size_q;
  logic [IDX_W-1:0] prod_idx_q;
  logic [IDX_W-1:0] cons_idx_q;

  // write channel state
  logic aw_held_q;
  logic [REG_IDX_W-1:0] aw_reg_q;
  logic w_held_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;

  // read channel state
  logic r_valid_q;
  logic [31:0] r_data_q;
  logic [1:0] r_resp_q;

  // ports leave reset one cycle after the synchronized reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign s_axil_awready = live_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready  = live_q && !w_held_q && !b_valid_q;
  assign s_axil_arready = live_q && !r_valid_q;
  assign s_axil_bvalid  = b_valid_q;
  assign s_axil_bresp   = b_resp_q;
  assign s_axil_rvalid  = r_valid_q;
  assign s_axil_rdata   = r_data_q;
  assign s_axil_rresp   = r_resp_q;

  logic aw_accept;
  logic w_accept;
  logic ar_accept;
  logic wr_do;

  assign aw_accept = s_axil_awvalid && s_axil_awready;
  assign w_accept = s_axil_wvalid && s_axil_wready;
  assign ar_accept = s_axil_arvalid && s_axil_arready;
  assign wr_do = aw_held_q && w_held_q;

  // write capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      if (aw_accept) begin
        aw_held_q <= 1'b1;
      end else if (wr_do) begin
        aw_held_q <= 1'b0;
      end
      if (w_accept) begin
        w_held_q <= 1'b1;
      end else if (wr_do) begin
        w_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_accept) begin
      aw_reg_q <= s_axil_awaddr[11:2];
    end
    if (w_accept) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // write decode
  logic [31:0] byte_mask;
  logic wr_mapped;
  logic wr_err;
  logic wr_ring_busy;
  logic wr_prod_range;
  logic [31:0] ring_base_merged;
  logic [31:0] ring_size_merged;
  logic [31:0] prod_idx_merged;
  logic [31:0] w1c_bits;
  logic wr_irq_enable;
  logic wr_ctrl;
  logic wr_ring_base;
  logic wr_ring_size;
  logic wr_prod_idx;
  logic wr_err_clear;
  logic wr_irq_clear;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{w_strb_q[b]}};
    end
  end

  assign ring_base_merged = ({ring_base_q, 5'd0} & ~byte_mask) | (w_data_q & byte_mask);
  assign ring_size_merged = ({16'd0, ring_size_q} & ~byte_mask) | (w_data_q & byte_mask);
  assign prod_idx_merged = ({16'd0, prod_idx_q} & ~byte_mask) | (w_data_q & byte_mask);
  assign w1c_bits = w_data_q & byte_mask;

  assign wr_mapped = (aw_reg_q <= REG_CONS_IDX);
  assign wr_ring_busy = (aw_reg_q == REG_RING_BASE || aw_reg_q == REG_RING_SIZE)
      && (enable_q || mgr_csr_busy);
  assign wr_prod_range = (aw_reg_q == REG_PROD_IDX) && (prod_idx_merged[IDX_W-1:0] >= ring_size_q);
  assign wr_err = !wr_mapped || wr_ring_busy || wr_prod_range;

  assign wr_irq_enable = wr_do && aw_reg_q == REG_IRQ_ENABLE;
  assign wr_ctrl = wr_do && aw_reg_q == REG_CTRL;
  assign wr_ring_base = wr_do && aw_reg_q == REG_RING_BASE && !wr_ring_busy;
  assign wr_ring_size = wr_do && aw_reg_q == REG_RING_SIZE && !wr_ring_busy;
  assign wr_prod_idx = wr_do && aw_reg_q == REG_PROD_IDX && !wr_prod_range;
  assign wr_err_clear = wr_do && aw_reg_q == REG_ERR;
  assign wr_irq_clear = wr_do && aw_reg_q == REG_IRQ_STATUS;

  // RESTART sits in byte 0 of CTRL and acts only when that byte is written
  assign csr_mgr_restart = wr_ctrl && w_strb_q[0] && w_data_q[1];
  assign csr_mgr_ring_reset = wr_ring_base || wr_ring_size;

  // write response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (wr_do) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_err ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
      enable_q <= 1'b0;
      ring_base_q <= '0;
      ring_size_q <= '0;
    end else begin
      if (wr_irq_enable && w_strb_q[0]) begin
        irq_enable_q <= w_data_q[1:0];
      end
      if (wr_ctrl && w_strb_q[0]) begin
        enable_q <= w_data_q[0];
      end
      if (wr_ring_base) begin
        ring_base_q <= ring_base_merged[31:5];
      end
      if (wr_ring_size) begin
        ring_size_q <= ring_size_merged[IDX_W-1:0];
      end
    end
  end

  // ring indices
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_idx_q <= '0;
      cons_idx_q <= '0;
    end else begin
      if (csr_mgr_ring_reset) begin
        prod_idx_q <= '0;
        cons_idx_q <= '0;
      end else begin
        if (wr_prod_idx) begin
          prod_idx_q <= prod_idx_merged[IDX_W-1:0];
        end
        if (mgr_csr_done) begin
          cons_idx_q <= (cons_idx_q + 1'b1 == ring_size_q) ? '0 : cons_idx_q + 1'b1;
        end
      end
    end
  end

  // sticky errors and interrupt events, a new event wins over a clear
  logic rd_unmapped;
  logic [2:0] err_set;
  logic [1:0] irq_set;

  assign rd_unmapped = ar_accept && (s_axil_araddr[11:2] > REG_CONS_IDX);
  assign err_set[ERR_HALT] = mgr_csr_halt;
  assign err_set[ERR_UNMAPPED] = rd_unmapped || (wr_do && !wr_mapped);
  assign err_set[ERR_REG_BUSY] = wr_do && (wr_ring_busy || wr_prod_range);
  assign irq_set[IRQ_DONE] = mgr_csr_done;
  assign irq_set[IRQ_HALT] = mgr_csr_halt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
      irq_status_q <= '0;
    end else begin
      err_q <= (err_q & ~(wr_err_clear ? w1c_bits[2:0] : 3'd0)) | err_set;
      irq_status_q <= (irq_status_q & ~(wr_irq_clear ? w1c_bits[1:0] : 2'd0)) | irq_set;
    end
  end

  // read mux
  logic [31:0] rd_value;
  logic [31:0] status_value;

  assign status_value = {
    mgr_csr_halt_idx, 8'd0, mgr_csr_halt_cause, 1'b0, mgr_csr_halted, mgr_csr_busy, enable_q
  };

  always_comb begin
    case (s_axil_araddr[11:2])
      REG_ID: rd_value = ID_VALUE;
      REG_VERSION: rd_value = VERSION_VALUE;
      REG_CAPS: rd_value = CAPS_VALUE;
      REG_STATUS: rd_value = status_value;
      REG_ERR: rd_value = {29'd0, err_q};
      REG_IRQ_STATUS: rd_value = {30'd0, irq_status_q};
      REG_IRQ_ENABLE: rd_value = {30'd0, irq_enable_q};
      REG_CTRL: rd_value = {31'd0, enable_q};
      REG_RING_BASE: rd_value = {ring_base_q, 5'd0};
      REG_RING_SIZE: rd_value = {16'd0, ring_size_q};
      REG_PROD_IDX: rd_value = {16'd0, prod_idx_q};
      REG_CONS_IDX: rd_value = {16'd0, cons_idx_q};
      default: rd_value = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (ar_accept) begin
        r_valid_q <= 1'b1;
        r_data_q  <= rd_value;
        r_resp_q  <= rd_unmapped ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign csr_mgr_enable = enable_q;
  assign csr_mgr_ring_base = ring_base_q;
  assign csr_mgr_ring_size = ring_size_q;
  assign csr_mgr_prod_idx = prod_idx_q;
  assign csr_mgr_cons_idx = cons_idx_q;

  assign irq = |(irq_status_q & irq_enable_q);

  logic unused_bits;
  assign unused_bits = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0], ring_base_merged[4:0],
                         ring_size_merged[31:16], prod_idx_merged[31:16], w1c_bits[31:3]};

endmodule
