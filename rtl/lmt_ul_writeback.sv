// Uplink writeback: result records, status words and the halt state
//
// Jobs leave the writeback queue in ring order. A decoded job's record is word
// 0 from the core's result header followed by its payload beats, written in
// one or two bursts so that no burst crosses 4 KB; a rejected job writes word
// 0 alone. The status word follows only after every burst of the record was
// answered OKAY, and its own OKAY advances the consumer index. Any error
// response halts the engine at the job's ring index, and everything still in
// flight behind it is drained and discarded until the pipeline is empty.
module lmt_ul_writeback
  import lmt_pkg::*;
  import lmt_ul_pkg::*;
#(
  parameter int AXI_ADDR_W = 32
) (
  input logic clk,
  input logic rst_n,

  // writeback queue
  input logic fetch_wb_valid,
  output logic wb_fetch_ready,
  input lmt_wb_entry_t fetch_wb_entry,

  // core results
  input logic core_fe_res_valid,
  output logic fe_core_res_ready,
  input lmt_res_hdr_t core_fe_res_hdr,
  input logic [RES_DATA_W-1:0] core_fe_res_data,
  input logic core_fe_res_last,

  // AXI4 write address
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
  output logic [7:0] m_axi_awlen,
  output logic m_axi_awvalid,
  input logic m_axi_awready,

  // AXI4 write data
  output logic [63:0] m_axi_wdata,
  output logic m_axi_wlast,
  output logic m_axi_wvalid,
  input logic m_axi_wready,

  // AXI4 write response
  input logic [1:0] m_axi_bresp,
  input logic m_axi_bvalid,
  output logic m_axi_bready,

  // engine control
  input  logic csr_wb_restart,
  input  logic ctl_wb_drained,
  output logic wb_ctl_fetch_restart,
  output logic wb_ctl_flush,
  output logic wb_ctl_busy,

  // status
  output logic wb_csr_done,
  output logic wb_csr_halt,
  output logic wb_csr_halted,
  output logic [CAUSE_W-1:0] wb_csr_halt_cause,
  output logic [IDX_W-1:0] wb_csr_halt_idx
);

  localparam int WORD_CNT_W = 5;

  typedef enum logic [1:0] {
    WB_IDLE = 2'd0,
    WB_RECORD = 2'd1,
    WB_STATUS = 2'd2,
    WB_DISCARD = 2'd3
  } wb_state_e;

  wb_state_e state_q;
  lmt_wb_entry_t entry_q;

  logic live_q;
  logic flush_q;
  logic halted_q;
  logic [CAUSE_W-1:0] cause_q;
  logic [IDX_W-1:0] halt_idx_q;

  logic [WORD_CNT_W-1:0] words_q;
  logic [WORD_CNT_W-1:0] first_len_q;
  logic [WORD_CNT_W-1:0] word_idx_q;
  logic [1:0] b_left_q;
  logic b_err_q;
  logic aw_first_q;
  logic aw_second_q;
  logic [1:0] aw_done_q;
  logic status_sent_q;
  logic [CODE_W-1:0] code_q;
  logic [WORD_CNT_W-1:0] discard_beats_q;
  logic record_after_q;

  logic aw_valid_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [7:0] aw_len_q;
  logic w_valid_q;
  logic [63:0] w_data_q;
  logic w_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign m_axi_bready = live_q;

  // record geometry of the queue head
  logic [WORD_CNT_W-1:0] head_words;
  logic [9:0] head_to_4k;
  logic [WORD_CNT_W-1:0] head_first_len;
  logic [WORD_CNT_W-1:0] head_core_beats;
  logic head_from_core;

  assign head_words = (fetch_wb_entry.kind == WB_DECODED)
      ? WORD_CNT_W'((({1'b0, fetch_wb_entry.a_len} + 11'd63) >> 6) + 1'b1) : WORD_CNT_W'(1);
  // a job with an LLR read error was decoded all the same, and its result is dropped
  assign head_from_core = fetch_wb_entry.kind == WB_DECODED || fetch_wb_entry.kind == WB_LLR_ERROR;
  assign head_core_beats = WORD_CNT_W'(({1'b0, fetch_wb_entry.a_len} + 11'd63) >> 6);
  assign head_to_4k = 10'd512 - {1'b0, fetch_wb_entry.res_addr[8:0]};
  always_comb begin
    head_first_len = head_words;
    if (head_first_len > WORD_CNT_W'(BURST_MAX)) begin
      head_first_len = WORD_CNT_W'(BURST_MAX);
    end
    if (10'(head_first_len) > head_to_4k) begin
      head_first_len = WORD_CNT_W'(head_to_4k);
    end
  end

  // handshakes
  logic pop;
  logic aw_free;
  logic w_free;
  logic b_beat;
  logic b_error;
  logic record_end;
  logic status_end;
  logic w_load;
  logic w_from_core;
  logic [WORD_CNT_W-1:0] core_beats;
  logic discard_beat;
  logic aw_first_load;
  logic aw_second_load;

  assign wb_fetch_ready = state_q == WB_IDLE;
  assign pop = fetch_wb_valid && wb_fetch_ready;
  assign aw_free = !aw_valid_q || m_axi_awready;
  assign w_free = !w_valid_q || m_axi_wready;
  assign b_beat = m_axi_bvalid && m_axi_bready;
  assign b_error = m_axi_bresp[1];
  assign record_end = state_q == WB_RECORD && b_beat && b_left_q == 2'd1;
  assign status_end = state_q == WB_STATUS && b_beat;
  assign core_beats = words_q - 1'b1;

  // Data of a burst follows its accepted address, so that no interconnect
  // has to hold write data for an address it has not seen.
  logic w_burst_open;
  logic status_load;

  assign w_burst_open = (word_idx_q < first_len_q) ? aw_done_q != 2'd0 : aw_done_q == 2'd2;

  // word 0 waits for the core's header, payload words come straight from it
  assign w_from_core = entry_q.kind == WB_DECODED;
  assign w_load = state_q == WB_RECORD && word_idx_q != words_q && w_free && w_burst_open
      && (!w_from_core || core_fe_res_valid);
  assign status_load = state_q == WB_STATUS && !status_sent_q && aw_done_q != 2'd0 && w_free;
  assign discard_beat = state_q == WB_DISCARD && core_fe_res_valid;

  // A decoded record's addresses wait for the core's data, so that the write
  // address channel is never held through a decode. The second burst starts
  // at word first_len_q, which the core presents once the first burst is out.
  assign aw_first_load = state_q == WB_RECORD && aw_first_q && aw_free
      && (!w_from_core || core_fe_res_valid);
  assign aw_second_load = state_q == WB_RECORD && aw_second_q && !aw_first_q && aw_free
      && word_idx_q == first_len_q && core_fe_res_valid;
  assign fe_core_res_ready = (w_load && w_from_core && word_idx_q != '0) || discard_beat;

  // halt decisions
  logic halt_desc;
  logic halt_result;
  logic halt_status;
  logic halt_now;

  assign halt_desc = pop && !flush_q && fetch_wb_entry.kind == WB_DESC_ERROR;
  assign halt_result = record_end && (b_err_q || b_error);
  assign halt_status = status_end && b_error;
  assign halt_now = halt_desc || halt_result || halt_status;

  // sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WB_IDLE;
      word_idx_q <= '0;
      b_left_q <= '0;
      b_err_q <= 1'b0;
      aw_first_q <= 1'b0;
      aw_second_q <= 1'b0;
      aw_done_q <= '0;
      status_sent_q <= 1'b0;
      record_after_q <= 1'b0;
    end else begin
      if (pop || record_end) begin
        aw_done_q <= '0;
      end else if (m_axi_awvalid && m_axi_awready) begin
        aw_done_q <= aw_done_q + 1'b1;
      end
      if (record_end) begin
        status_sent_q <= 1'b0;
      end else if (status_load) begin
        status_sent_q <= 1'b1;
      end

      case (state_q)
        WB_IDLE: begin
          if (pop) begin
            word_idx_q <= '0;
            b_err_q <= 1'b0;
            record_after_q <= 1'b0;
            if (flush_q) begin
              state_q <= head_from_core ? WB_DISCARD : WB_IDLE;
            end else if (fetch_wb_entry.kind != WB_DESC_ERROR) begin
              state_q <= WB_RECORD;
              if (fetch_wb_entry.kind == WB_LLR_ERROR) begin
                state_q <= WB_DISCARD;
                record_after_q <= 1'b1;
              end
              b_left_q <= (head_first_len == head_words) ? 2'd1 : 2'd2;
              aw_first_q <= 1'b1;
              aw_second_q <= head_first_len != head_words;
            end
          end
        end
        WB_RECORD: begin
          if (w_load) begin
            word_idx_q <= word_idx_q + 1'b1;
          end
          if (aw_first_load) begin
            aw_first_q <= 1'b0;
          end
          if (aw_second_load) begin
            aw_second_q <= 1'b0;
          end
          if (b_beat) begin
            b_left_q <= b_left_q - 1'b1;
            b_err_q  <= b_err_q || b_error;
          end
          if (record_end) begin
            state_q <= (b_err_q || b_error) ? WB_IDLE : WB_STATUS;
          end
        end
        WB_STATUS: begin
          if (status_end) begin
            state_q <= WB_IDLE;
          end
        end
        WB_DISCARD: begin
          if (discard_beat) begin
            word_idx_q <= word_idx_q + 1'b1;
            if (word_idx_q + 1'b1 == discard_beats_q) begin
              word_idx_q <= '0;
              state_q <= record_after_q ? WB_RECORD : WB_IDLE;
            end
          end
        end
        default: state_q <= WB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      entry_q <= fetch_wb_entry;
      words_q <= head_words;
      first_len_q <= head_first_len;
      code_q <= fetch_wb_entry.code;
      discard_beats_q <= head_core_beats;
    end else if (w_load && word_idx_q == '0 && w_from_core) begin
      code_q <= (core_fe_res_hdr.status == RES_CRC_OK) ? ST_CRC_OK : ST_CRC_FAIL;
    end
  end

  // write address
  logic [WORD_CNT_W-1:0] second_len;

  assign second_len = words_q - first_len_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else begin
      if (aw_first_load) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= {entry_q.res_addr, 3'd0};
        aw_len_q   <= 8'(first_len_q - 1'b1);
      end else if (aw_second_load) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= {entry_q.res_addr + WORD_ADDR_W'(first_len_q), 3'd0};
        aw_len_q   <= 8'(second_len);
      end else if (record_end && !(b_err_q || b_error)) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= {entry_q.status_addr, 3'd0};
        aw_len_q   <= '0;
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  // write data
  logic [63:0] word0;
  logic [63:0] status_word;
  logic [63:0] payload_mask;
  logic [CODE_W-1:0] word0_code;
  logic [PM_W-1:0] word0_pm_gap;
  logic [CYC_W-1:0] word0_cycles;

  always_comb begin
    if (w_from_core) begin
      word0_code   = (core_fe_res_hdr.status == RES_CRC_OK) ? ST_CRC_OK : ST_CRC_FAIL;
      word0_pm_gap = core_fe_res_hdr.pm_gap;
      word0_cycles = core_fe_res_hdr.cycles;
    end else begin
      word0_code   = entry_q.code;
      word0_pm_gap = '0;
      word0_cycles = '0;
    end
  end

  assign word0 = {
    6'd0, w_from_core ? entry_q.a_len : K_W'(0), word0_cycles, 6'd0, word0_pm_gap, 8'd0, word0_code
  };
  assign status_word = {entry_q.user_tag, 16'd0, entry_q.ring_idx, code_q, 7'd0, 1'b1};

  // payload bits past A are cleared on the last word
  always_comb begin
    payload_mask = '1;
    if (word_idx_q == core_beats && entry_q.a_len[5:0] != 6'd0) begin
      payload_mask = ~(64'hFFFF_FFFF_FFFF_FFFF << entry_q.a_len[5:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_data_q  <= '0;
      w_last_q  <= 1'b0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_data_q  <= (word_idx_q == '0) ? word0 : (core_fe_res_data & payload_mask);
        w_last_q  <= word_idx_q + 1'b1 == first_len_q || word_idx_q + 1'b1 == words_q;
      end else if (status_load) begin
        w_valid_q <= 1'b1;
        w_data_q  <= status_word;
        w_last_q  <= 1'b1;
      end else if (m_axi_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awlen   = aw_len_q;
  assign m_axi_wvalid  = w_valid_q;
  assign m_axi_wdata   = w_data_q;
  assign m_axi_wlast   = w_last_q;

  // halt state, cleared by a restart, and the drain behind a halt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
      cause_q <= CAUSE_NONE;
      halt_idx_q <= '0;
      flush_q <= 1'b0;
    end else begin
      if (halt_now) begin
        halted_q <= 1'b1;
        cause_q <= halt_desc ? CAUSE_DESC_READ
            : (halt_result ? CAUSE_RESULT_WRITE : CAUSE_STATUS_WRITE);
        halt_idx_q <= halt_desc ? fetch_wb_entry.ring_idx : entry_q.ring_idx;
      end else if (halted_q && csr_wb_restart) begin
        halted_q <= 1'b0;
        cause_q <= CAUSE_NONE;
        halt_idx_q <= '0;
      end

      if (halt_now) begin
        flush_q <= 1'b1;
      end else if (ctl_wb_drained && state_q == WB_IDLE && !fetch_wb_valid) begin
        flush_q <= 1'b0;
      end
    end
  end

  assign wb_ctl_fetch_restart = halted_q && csr_wb_restart;
  assign wb_ctl_flush = flush_q;
  assign wb_ctl_busy = state_q != WB_IDLE || flush_q;

  assign wb_csr_done = status_end && !b_error;
  assign wb_csr_halt = halt_now;
  assign wb_csr_halted = halted_q;
  assign wb_csr_halt_cause = cause_q;
  assign wb_csr_halt_idx = halt_idx_q;

  logic unused_res;
  assign unused_res = ^{m_axi_bresp[0], core_fe_res_last, core_fe_res_hdr.id, core_fe_res_hdr.tag,
                        core_fe_res_hdr.cand, core_fe_res_hdr.k, core_fe_res_hdr.a_len};

endmodule
