// Uplink writeback ordering checks
module lmt_ul_writeback_chk (
  input logic clk,
  input logic rst_n,

  input logic [1:0] rec_state_q,
  input logic [1:0] owner_q,
  input logic m_axi_awvalid,
  input logic m_axi_awready,
  input logic m_axi_bresp_err,
  input logic m_axi_bvalid,
  input logic m_axi_bready,
  input logic core_fe_res_valid,
  input logic fe_core_res_ready,
  input logic core_fe_res_last,
  input logic w_from_core,
  input logic [4:0] word_idx_q,
  input logic [4:0] words_q,
  input logic head_record_ok,
  input logic status_in_flight_q,
  input logic [2:0] pend_count_q,
  input logic wb_csr_done,
  input logic wb_csr_halt
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam logic [1:0] REC_RECORD = 2'd1;
  localparam logic [1:0] CHAN_RECORD = 2'd1;
  localparam logic [1:0] CHAN_STATUS = 2'd2;

  logic aw_fire;
  assign aw_fire = m_axi_awvalid && m_axi_awready;

  // a status word goes out only after every burst of its record was answered OKAY
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    aw_fire && owner_q == CHAN_STATUS |-> head_record_ok);

  // one status word in flight at a time, so they complete in ring order
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    aw_fire && owner_q == CHAN_STATUS |-> !status_in_flight_q);

  // a decoded record's write address waits for the core's data
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      m_axi_awvalid
  ) && owner_q == CHAN_RECORD && w_from_core |-> $past(
      core_fe_res_valid
  ));

  // the consumer index advances only after an OKAY status write
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    wb_csr_done |-> m_axi_bvalid && m_axi_bready && !m_axi_bresp_err && status_in_flight_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(wb_csr_done && wb_csr_halt));

  // the core's last payload beat is the last word of the record
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    core_fe_res_valid && fe_core_res_ready |-> core_fe_res_last == (word_idx_q + 1'b1 == words_q)
                                               || rec_state_q != REC_RECORD);

  // pending table bound
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pend_count_q <= 3'd4);

endmodule

bind lmt_ul_writeback lmt_ul_writeback_chk u_lmt_ul_writeback_chk (
  .clk(clk),
  .rst_n(rst_n),
  .rec_state_q(rec_state_q),
  .owner_q(owner_q),
  .m_axi_awvalid(m_axi_awvalid),
  .m_axi_awready(m_axi_awready),
  .m_axi_bresp_err(m_axi_bresp[1]),
  .m_axi_bvalid(m_axi_bvalid),
  .m_axi_bready(m_axi_bready),
  .core_fe_res_valid(core_fe_res_valid),
  .fe_core_res_ready(fe_core_res_ready),
  .core_fe_res_last(core_fe_res_last),
  .w_from_core(w_from_core),
  .word_idx_q(word_idx_q),
  .words_q(words_q),
  .head_record_ok(head_pend.bursts_left == '0 && !head_pend.err),
  .status_in_flight_q(status_in_flight_q),
  .pend_count_q(pend_count_q),
  .wb_csr_done(wb_csr_done),
  .wb_csr_halt(wb_csr_halt)
);
