// Uplink writeback: result records, status words and the halt state
//
// Jobs leave the writeback queue in ring order. The record side writes each
// job's result record as soon as its data is there: word 0 from the core's
// result header followed by the payload beats, in one or two bursts so that
// no burst crosses 4 KB, or word 0 alone for a job that was not decoded. The
// job then waits in a small pending table, and the status side writes status
// words in ring order, one at a time, each once every burst of its record was
// answered OKAY. So the status write of one job overlaps the record of the
// next. An error response halts the engine at the job's ring index once the
// jobs ahead of it are complete, and everything behind it is drained and
// discarded until the pipeline is empty.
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
  localparam int PEND_DEPTH = 4;
  localparam int PEND_W = $clog2(PEND_DEPTH);
  localparam int BURSTS_OUT_W = 4;

  typedef enum logic [1:0] {
    REC_IDLE = 2'd0,
    REC_RECORD = 2'd1,
    REC_DISCARD = 2'd2
  } rec_state_e;

  // owner of the write address and data channels
  typedef enum logic [1:0] {
    CHAN_FREE   = 2'd0,
    CHAN_RECORD = 2'd1,
    CHAN_STATUS = 2'd2
  } chan_owner_e;

  // one job between its record and its status word
  typedef struct packed {
    lmt_wb_kind_e kind;
    logic [CODE_W-1:0] code;
    logic [IDX_W-1:0] ring_idx;
    logic [USER_TAG_W-1:0] user_tag;
    logic [WORD_ADDR_W-1:0] status_addr;
    logic [1:0] bursts_left;
    logic err;
  } lmt_wb_pend_t;

  rec_state_e rec_state_q;
  chan_owner_e owner_q;
  lmt_wb_entry_t entry_q;

  logic live_q;
  logic flush_q;
  logic halted_q;
  logic [CAUSE_W-1:0] cause_q;
  logic [IDX_W-1:0] halt_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign m_axi_bready = live_q;

  // ---------------------------------------------------------------------
  // record geometry of the queue head

  logic [WORD_CNT_W-1:0] head_words;
  logic [WORD_CNT_W-1:0] head_core_beats;
  logic [9:0] head_to_4k;
  logic [WORD_CNT_W-1:0] head_first_len;
  logic head_from_core;

  // a job with an LLR read error was decoded all the same, and its result is dropped
  assign head_from_core = fetch_wb_entry.kind == WB_DECODED || fetch_wb_entry.kind == WB_LLR_ERROR;
  assign head_core_beats = WORD_CNT_W'(({1'b0, fetch_wb_entry.a_len} + 11'd63) >> 6);
  assign head_words = (fetch_wb_entry.kind == WB_DECODED) ? head_core_beats + 1'b1 : WORD_CNT_W'(1);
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

  // ---------------------------------------------------------------------
  // pending table, in ring order from its head

  lmt_wb_pend_t [PEND_DEPTH-1:0] pend_q;
  logic [PEND_W-1:0] pend_head_q;
  logic [PEND_W-1:0] pend_tail_q;
  logic [PEND_W:0] pend_count_q;
  lmt_wb_pend_t head_pend;
  logic pend_alloc;
  logic pend_pop;

  assign head_pend = pend_q[pend_head_q];

  // ---------------------------------------------------------------------
  // record side

  logic [WORD_CNT_W-1:0] words_q;
  logic [WORD_CNT_W-1:0] first_len_q;
  logic [WORD_CNT_W-1:0] word_idx_q;
  logic [WORD_CNT_W-1:0] discard_beats_q;
  logic [PEND_W-1:0] rec_slot_q;
  logic record_after_q;
  logic aw_first_q;
  logic aw_second_q;
  logic [1:0] aw_done_q;

  logic aw_valid_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [7:0] aw_len_q;
  logic w_valid_q;
  logic [63:0] w_data_q;
  logic w_last_q;

  logic pop;
  logic aw_free;
  logic w_free;
  logic aw_fire;
  logic b_beat;
  logic b_error;
  logic w_load;
  logic w_from_core;
  logic w_burst_open;
  logic discard_beat;
  logic aw_first_load;
  logic aw_second_load;
  logic record_issued;
  logic status_go;
  logic [WORD_CNT_W-1:0] core_beats;

  assign wb_fetch_ready = rec_state_q == REC_IDLE
      && (flush_q || pend_count_q != (PEND_W + 1)'(PEND_DEPTH));
  assign pop = fetch_wb_valid && wb_fetch_ready;
  assign pend_alloc = pop && !flush_q;
  assign aw_free = !aw_valid_q || m_axi_awready;
  assign w_free = !w_valid_q || m_axi_wready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_beat = m_axi_bvalid && m_axi_bready;
  assign b_error = m_axi_bresp[1];
  assign core_beats = words_q - 1'b1;

  // Data of a burst follows its accepted address, so that no interconnect
  // has to hold write data for an address it has not seen.
  assign w_burst_open = (word_idx_q < first_len_q) ? aw_done_q != 2'd0 : aw_done_q == 2'd2;

  // word 0 waits for the core's header, payload words come straight from it
  assign w_from_core = entry_q.kind == WB_DECODED;
  assign w_load = rec_state_q == REC_RECORD && owner_q == CHAN_RECORD && word_idx_q != words_q
      && w_free && w_burst_open && (!w_from_core || core_fe_res_valid);
  assign discard_beat = rec_state_q == REC_DISCARD && core_fe_res_valid;
  assign record_issued = w_load && word_idx_q + 1'b1 == words_q;

  // A record takes the channels only once the core's data is there, so that
  // the write address channel is never held through a decode, and a waiting
  // status word goes first. The second burst starts at word first_len_q,
  // which the core presents once the first burst is out.
  assign aw_first_load = rec_state_q == REC_RECORD && aw_first_q && owner_q == CHAN_FREE
      && !status_go && !flush_q && aw_free && (!w_from_core || core_fe_res_valid);
  assign aw_second_load = rec_state_q == REC_RECORD && owner_q == CHAN_RECORD && aw_second_q
      && !aw_first_q && aw_free && word_idx_q == first_len_q && core_fe_res_valid;
  assign fe_core_res_ready = (w_load && w_from_core && word_idx_q != '0) || discard_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state_q <= REC_IDLE;
      word_idx_q <= '0;
      aw_first_q <= 1'b0;
      aw_second_q <= 1'b0;
      aw_done_q <= '0;
      record_after_q <= 1'b0;
    end else begin
      if (aw_first_load) begin
        aw_done_q <= '0;
      end else if (aw_fire && owner_q == CHAN_RECORD) begin
        aw_done_q <= aw_done_q + 1'b1;
      end

      unique case (rec_state_q)
        REC_IDLE: begin
          if (pop) begin
            word_idx_q <= '0;
            record_after_q <= 1'b0;
            aw_first_q <= 1'b1;
            aw_second_q <= head_first_len != head_words;
            if (flush_q) begin
              rec_state_q <= head_from_core ? REC_DISCARD : REC_IDLE;
            end else if (fetch_wb_entry.kind == WB_LLR_ERROR) begin
              rec_state_q <= REC_DISCARD;
              record_after_q <= 1'b1;
            end else if (fetch_wb_entry.kind != WB_DESC_ERROR) begin
              rec_state_q <= REC_RECORD;
            end
          end
        end
        REC_RECORD: begin
          // A record not yet started when the engine halts is dropped, so
          // that no result is written after the halt.
          if (flush_q && aw_first_q) begin
            rec_state_q <= w_from_core ? REC_DISCARD : REC_IDLE;
            word_idx_q  <= '0;
          end
          if (w_load) begin
            word_idx_q <= word_idx_q + 1'b1;
          end
          if (aw_first_load) begin
            aw_first_q <= 1'b0;
          end
          if (aw_second_load) begin
            aw_second_q <= 1'b0;
          end
          if (record_issued) begin
            rec_state_q <= REC_IDLE;
          end
        end
        REC_DISCARD: begin
          if (discard_beat) begin
            word_idx_q <= word_idx_q + 1'b1;
            if (word_idx_q + 1'b1 == discard_beats_q) begin
              word_idx_q  <= '0;
              rec_state_q <= (record_after_q && !flush_q) ? REC_RECORD : REC_IDLE;
            end
          end
        end
        default: rec_state_q <= REC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      entry_q <= fetch_wb_entry;
      words_q <= head_words;
      first_len_q <= head_first_len;
      discard_beats_q <= head_core_beats;
      rec_slot_q <= pend_tail_q;
    end
  end

  // ---------------------------------------------------------------------
  // status side and write responses

  logic status_busy_q;
  logic status_aw_done_q;
  logic status_w_sent_q;
  logic status_in_flight_q;
  logic [BURSTS_OUT_W-1:0] rec_out_q;
  logic [BURSTS_OUT_W-1:0] status_before_q;
  logic status_aw_load;
  logic status_w_load;
  logic status_b;
  logic record_b;
  logic head_ready;
  logic halt_desc;
  logic halt_result;
  logic halt_status;
  logic halt_now;

  // B responses come in address order. The status word in flight is the
  // one after the record bursts that were open when its address went out.
  assign status_b = b_beat && status_in_flight_q && status_before_q == '0;
  assign record_b = b_beat && !status_b;

  assign head_ready = pend_count_q != '0 && head_pend.bursts_left == '0 && !status_busy_q;
  assign halt_desc = head_ready && head_pend.kind == WB_DESC_ERROR;
  assign halt_result = head_ready && head_pend.kind != WB_DESC_ERROR && head_pend.err;
  assign halt_status = status_b && b_error;
  assign halt_now = halt_desc || halt_result || halt_status;
  assign status_go = head_ready && head_pend.kind != WB_DESC_ERROR && !head_pend.err
      && owner_q == CHAN_FREE && !flush_q;

  assign status_aw_load = owner_q == CHAN_STATUS && !status_aw_done_q && !aw_valid_q;
  assign status_w_load = owner_q == CHAN_STATUS && status_aw_done_q && !status_w_sent_q && w_free;
  assign pend_pop = halt_desc || halt_result || status_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= CHAN_FREE;
      status_busy_q <= 1'b0;
      status_aw_done_q <= 1'b0;
      status_w_sent_q <= 1'b0;
      status_in_flight_q <= 1'b0;
      rec_out_q <= '0;
      status_before_q <= '0;
    end else begin
      unique case (owner_q)
        CHAN_FREE: begin
          if (status_go) begin
            owner_q <= CHAN_STATUS;
            status_busy_q <= 1'b1;
            status_aw_done_q <= 1'b0;
            status_w_sent_q <= 1'b0;
          end else if (aw_first_load) begin
            owner_q <= CHAN_RECORD;
          end
        end
        CHAN_RECORD: begin
          if (record_issued) begin
            owner_q <= CHAN_FREE;
          end
        end
        CHAN_STATUS: begin
          if (aw_fire) begin
            status_aw_done_q <= 1'b1;
          end
          if (status_w_load) begin
            status_w_sent_q <= 1'b1;
            owner_q <= CHAN_FREE;
          end
        end
        default: owner_q <= CHAN_FREE;
      endcase

      // record bursts answered and outstanding
      if (aw_fire && owner_q == CHAN_STATUS) begin
        status_in_flight_q <= 1'b1;
        status_before_q <= rec_out_q - BURSTS_OUT_W'(record_b);
      end else if (status_b) begin
        status_in_flight_q <= 1'b0;
      end else if (record_b && status_in_flight_q) begin
        status_before_q <= status_before_q - 1'b1;
      end
      if (aw_fire && owner_q == CHAN_RECORD) begin
        rec_out_q <= rec_out_q + 1'b1 - BURSTS_OUT_W'(record_b);
      end else if (record_b) begin
        rec_out_q <= rec_out_q - 1'b1;
      end

      if (status_b) begin
        status_busy_q <= 1'b0;
      end
    end
  end

  // A record response belongs to the oldest job still waiting for one.
  logic [PEND_W-1:0] resp_slot;
  logic resp_found;

  always_comb begin
    resp_slot  = pend_head_q;
    resp_found = 1'b0;
    for (int i = PEND_DEPTH - 1; i >= 0; i--) begin
      logic [PEND_W-1:0] slot;
      slot = pend_head_q + PEND_W'(i);
      if ((PEND_W + 1)'(i) < pend_count_q && pend_q[slot].bursts_left != '0) begin
        resp_slot  = slot;
        resp_found = 1'b1;
      end
    end
  end

  // pending table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_head_q  <= '0;
      pend_tail_q  <= '0;
      pend_count_q <= '0;
    end else if (halt_now) begin
      pend_head_q  <= pend_tail_q + PEND_W'(pend_alloc);
      pend_tail_q  <= pend_tail_q + PEND_W'(pend_alloc);
      pend_count_q <= '0;
    end else begin
      if (pend_alloc) begin
        pend_tail_q <= pend_tail_q + 1'b1;
      end
      if (pend_pop) begin
        pend_head_q <= pend_head_q + 1'b1;
      end
      pend_count_q <= pend_count_q + (PEND_W + 1)'(pend_alloc) - (PEND_W + 1)'(pend_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (record_b && resp_found) begin
      pend_q[resp_slot].bursts_left <= pend_q[resp_slot].bursts_left - 1'b1;
      pend_q[resp_slot].err <= pend_q[resp_slot].err || b_error;
    end
    if (w_load && word_idx_q == '0 && w_from_core) begin
      pend_q[rec_slot_q].code <= (core_fe_res_hdr.status == RES_CRC_OK) ? ST_CRC_OK : ST_CRC_FAIL;
    end
    if (pend_alloc) begin
      pend_q[pend_tail_q].kind <= fetch_wb_entry.kind;
      pend_q[pend_tail_q].code <= fetch_wb_entry.code;
      pend_q[pend_tail_q].ring_idx <= fetch_wb_entry.ring_idx;
      pend_q[pend_tail_q].user_tag <= fetch_wb_entry.user_tag;
      pend_q[pend_tail_q].status_addr <= fetch_wb_entry.status_addr;
      pend_q[pend_tail_q].bursts_left <= (fetch_wb_entry.kind == WB_DESC_ERROR) ? 2'd0
          : ((head_first_len == head_words) ? 2'd1 : 2'd2);
      pend_q[pend_tail_q].err <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // write address and data registers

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
      end else if (status_aw_load) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= {head_pend.status_addr, 3'd0};
        aw_len_q   <= '0;
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  logic [63:0] word0;
  logic [63:0] status_word;
  logic [63:0] payload_mask;
  logic [CODE_W-1:0] word0_code;
  logic [PM_W-1:0] word0_pm_gap;
  logic [CYC_W-1:0] word0_cycles;
  logic [FLIPS_W-1:0] word0_attempt;

  always_comb begin
    if (w_from_core) begin
      word0_code    = (core_fe_res_hdr.status == RES_CRC_OK) ? ST_CRC_OK : ST_CRC_FAIL;
      word0_pm_gap  = core_fe_res_hdr.pm_gap;
      word0_cycles  = core_fe_res_hdr.cycles;
      word0_attempt = core_fe_res_hdr.attempt;
    end else begin
      word0_code    = entry_q.code;
      word0_pm_gap  = '0;
      word0_cycles  = '0;
      word0_attempt = '0;
    end
  end

  assign word0 = {
    word0_attempt,
    2'd0,
    w_from_core ? entry_q.a_len : K_W'(0),
    word0_cycles,
    6'd0,
    word0_pm_gap,
    8'd0,
    word0_code
  };
  assign status_word = {head_pend.user_tag, 16'd0, head_pend.ring_idx, head_pend.code, 7'd0, 1'b1};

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
      end else if (status_w_load) begin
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

  // ---------------------------------------------------------------------
  // halt state, cleared by a restart, and the drain behind a halt

  logic drained;

  assign drained = ctl_wb_drained && !fetch_wb_valid && rec_state_q == REC_IDLE
      && owner_q == CHAN_FREE && !aw_valid_q && !w_valid_q && rec_out_q == '0
      && !status_in_flight_q;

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
        halt_idx_q <= head_pend.ring_idx;
      end else if (halted_q && csr_wb_restart) begin
        halted_q <= 1'b0;
        cause_q <= CAUSE_NONE;
        halt_idx_q <= '0;
      end

      if (halt_now) begin
        flush_q <= 1'b1;
      end else if (drained) begin
        flush_q <= 1'b0;
      end
    end
  end

  assign wb_ctl_fetch_restart = halted_q && csr_wb_restart;
  assign wb_ctl_flush = flush_q;
  assign wb_ctl_busy = rec_state_q != REC_IDLE || pend_count_q != '0 || owner_q != CHAN_FREE
      || rec_out_q != '0 || status_in_flight_q || flush_q;

  assign wb_csr_done = status_b && !b_error;
  assign wb_csr_halt = halt_now;
  assign wb_csr_halted = halted_q;
  assign wb_csr_halt_cause = cause_q;
  assign wb_csr_halt_idx = halt_idx_q;

  // the status side keeps its own copy of the job's ring fields
  logic unused_res;
  assign unused_res = ^{entry_q.ring_idx, entry_q.user_tag, entry_q.status_addr,
                        m_axi_bresp[0], core_fe_res_last, core_fe_res_hdr.id, core_fe_res_hdr.tag,
                        core_fe_res_hdr.cand, core_fe_res_hdr.k, core_fe_res_hdr.a_len};

endmodule
