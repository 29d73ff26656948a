// Uplink writeback ordering checks
module lmt_ul_writeback_chk (
  input logic clk,
  input logic rst_n,

  input logic [1:0] state_q,
  input logic pop,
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

  localparam logic [1:0] STATE_RECORD = 2'd1;
  localparam logic [1:0] STATE_STATUS = 2'd2;

  logic [2:0] writes_open_q;
  logic record_err_q;

  // write responses of the current job, counted apart from the design
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open_q <= '0;
      record_err_q  <= 1'b0;
    end else begin
      writes_open_q <= writes_open_q + 3'(m_axi_awvalid && m_axi_awready)
          - 3'(m_axi_bvalid && m_axi_bready);
      if (pop) begin
        record_err_q <= 1'b0;
      end else if (m_axi_bvalid && m_axi_bready && m_axi_bresp_err) begin
        record_err_q <= 1'b1;
      end
    end
  end

  // the status word goes out only after every record burst was answered OKAY
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_awvalid && state_q == STATE_STATUS |-> writes_open_q == '0 && !record_err_q);

  // a decoded record's write address waits for the core's data
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      m_axi_awvalid
  ) && state_q == STATE_RECORD && w_from_core |-> $past(
      core_fe_res_valid
  ));

  // the consumer index advances only after an OKAY status write
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    wb_csr_done |-> m_axi_bvalid && m_axi_bready && !m_axi_bresp_err && state_q == STATE_STATUS);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(wb_csr_done && wb_csr_halt));

  // the core's last payload beat is the last word of the record
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    core_fe_res_valid && fe_core_res_ready |-> core_fe_res_last == (word_idx_q + 1'b1 == words_q)
                                               || state_q != STATE_RECORD);

endmodule

bind lmt_ul_writeback lmt_ul_writeback_chk u_lmt_ul_writeback_chk (
  .clk(clk),
  .rst_n(rst_n),
  .state_q(state_q),
  .pop(pop),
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
  .wb_csr_done(wb_csr_done),
  .wb_csr_halt(wb_csr_halt)
);
