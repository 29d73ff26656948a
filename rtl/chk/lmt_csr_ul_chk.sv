// AXI4-Lite subordinate checks of the uplink registers
module lmt_csr_ul_chk (
  input logic clk,
  input logic rst_n,

  input logic s_axil_awvalid,
  input logic s_axil_awready,
  input logic s_axil_wvalid,
  input logic s_axil_wready,
  input logic [1:0] s_axil_bresp,
  input logic s_axil_bvalid,
  input logic s_axil_bready,
  input logic s_axil_arvalid,
  input logic s_axil_arready,
  input logic [31:0] s_axil_rdata,
  input logic [1:0] s_axil_rresp,
  input logic s_axil_rvalid,
  input logic s_axil_rready,

  input logic mgr_csr_done,
  input logic mgr_csr_busy
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic aw_open_q;
  logic w_open_q;

  // accepted addresses and data still waiting for their response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= 1'b0;
      w_open_q  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_open_q <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        aw_open_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_open_q <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        w_open_q <= 1'b0;
      end
    end
  end

  // Nothing is accepted or answered in reset, sampled on the falling edge
  // after the first rising edge in reset, as in the AXI4 manager checks.
  assert property (@(negedge clk) !rst_n && reset_seen |-> !s_axil_awready && !s_axil_wready);
  assert property (@(negedge clk) !rst_n && reset_seen |-> !s_axil_arready);
  assert property (@(negedge clk) !rst_n && reset_seen |-> !s_axil_bvalid && !s_axil_rvalid);

  // responses held until taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // one write and one read at a time
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_axil_awready |-> !aw_open_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_axil_wready |-> !w_open_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_axil_arready |-> !s_axil_rvalid);

  // a response only for an accepted request
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_axil_bvalid |-> aw_open_q && w_open_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      s_axil_rvalid
  ) |-> $past(
      s_axil_arvalid && s_axil_arready
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10);

  // the consumer index moves only while a job is in flight
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mgr_csr_done |-> mgr_csr_busy);

endmodule

bind lmt_csr_ul lmt_csr_ul_chk u_lmt_csr_ul_chk (
  .clk(clk),
  .rst_n(rst_n),
  .s_axil_awvalid(s_axil_awvalid),
  .s_axil_awready(s_axil_awready),
  .s_axil_wvalid(s_axil_wvalid),
  .s_axil_wready(s_axil_wready),
  .s_axil_bresp(s_axil_bresp),
  .s_axil_bvalid(s_axil_bvalid),
  .s_axil_bready(s_axil_bready),
  .s_axil_arvalid(s_axil_arvalid),
  .s_axil_arready(s_axil_arready),
  .s_axil_rdata(s_axil_rdata),
  .s_axil_rresp(s_axil_rresp),
  .s_axil_rvalid(s_axil_rvalid),
  .s_axil_rready(s_axil_rready),
  .mgr_csr_done(mgr_csr_done),
  .mgr_csr_busy(mgr_csr_busy)
);
