// Read-port ownership: one owner, held to the end of its span, oldest first
module lmt_llr_port_chk
  import lmt_pkg::*;
#(
  parameter  int CORES = 2,
  localparam int CORE_W = (CORES > 1) ? $clog2(CORES) : 1
) (
  input logic clk,
  input logic rst_n,
  input logic [JOB_ID_W-1:0] disp_port_head_id,
  input logic [CORES-1:0] core_port_req,
  input logic [CORES-1:0][JOB_ID_W-1:0] core_port_req_id,
  input logic [CORES-1:0][BUF_BANKS-1:0] core_port_rd_en,
  input logic owner_valid_q,
  input logic [CORE_W-1:0] owner_q,
  input logic port_free,
  input logic grant_valid,
  input logic [CORE_W-1:0] grant_core
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // A waiting core sits out at most one span of the other core (E_LIMIT LLRs
  // at one word per bank a cycle, and the owner never stalls), the grant cycle
  // and the cycle in which the owner drops its request.
  localparam int SPAN_CYCLES_MAX = E_LIMIT / BUF_BANKS;
  localparam int WAIT_MAX = SPAN_CYCLES_MAX + 2;
  localparam int WAIT_W = $clog2(WAIT_MAX + 1);

  logic [CORES-1:0] port_wait;
  logic [CORES-1:0][WAIT_W-1:0] wait_cycles_q;

  for (genvar c = 0; c < CORES; c++) begin : g_core
    // wait for the port
    assign port_wait[c] = core_port_req[c] && !(owner_valid_q && owner_q == CORE_W'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_cycles_q[c] <= '0;
      end else if (!port_wait[c]) begin
        wait_cycles_q[c] <= '0;
      end else if (wait_cycles_q[c] != '1) begin
        wait_cycles_q[c] <= wait_cycles_q[c] + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      port_wait[c] |-> wait_cycles_q[c] < WAIT_W'(WAIT_MAX));

    // only the owner reads the banks
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_port_rd_en[c] != '0 |-> owner_valid_q && owner_q == CORE_W'(c));

    // the owner keeps the port until its span's last read
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      owner_valid_q && owner_q == CORE_W'(c) && core_port_req[c]
      |=> owner_valid_q && owner_q == CORE_W'(c));

    // a waiting core is never passed over by a younger token
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      port_free && grant_valid && core_port_req[c] |->
        JOB_ID_W'(core_port_req_id[grant_core] - disp_port_head_id)
          <= JOB_ID_W'(core_port_req_id[c] - disp_port_head_id));

    // A request covers one span, so its token stays the same while it is
    // raised. Ages would otherwise change under an owner.
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_port_req[c] && $past(core_port_req[c]) |-> $stable(core_port_req_id[c]));

    // two cores never wait with the same token
    for (genvar o = c + 1; o < CORES; o++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        core_port_req[c] && core_port_req[o] |-> core_port_req_id[c] != core_port_req_id[o]);
    end
  end

endmodule

bind lmt_llr_port lmt_llr_port_chk #(
  .CORES(CORES)
) u_lmt_llr_port_chk (
  .clk(clk),
  .rst_n(rst_n),
  .disp_port_head_id(disp_port_head_id),
  .core_port_req(core_port_req),
  .core_port_req_id(core_port_req_id),
  .core_port_rd_en(core_port_rd_en),
  .owner_valid_q(owner_valid_q),
  .owner_q(owner_q),
  .port_free(port_free),
  .grant_valid(grant_valid),
  .grant_core(grant_core)
);
