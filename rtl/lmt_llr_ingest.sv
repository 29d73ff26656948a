// Downlink LLR ingest: binds stream packets to queued searches and loads them
//
// The first beat of a packet is held for one cycle while its tag is compared
// with the queued searches that have no packet yet. A bound packet with a valid
// header waits at its first beat until the LLR buffer is free and is then written
// eight LLRs a beat; orphan packets and packets of invalid-header searches are
// accepted and dropped. We also keep the per-search packet state (bound, ended,
// overflow, closed as missing, search cycles), shifted along with the job queue.
module lmt_llr_ingest
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // AXI4-Stream LLR input
  input logic [63:0] s_axis_tdata,
  input logic [TAG_W-1:0] s_axis_tuser,
  input logic s_axis_tlast,
  input logic s_axis_tvalid,
  output logic s_axis_tready,

  // LLR buffer write
  output logic [BUF_BANKS-1:0] ing_buf_wr_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] ing_buf_wr_addr,
  output logic [BUF_BANKS-1:0][LLR_CH_W-1:0] ing_buf_wr_llr,

  // job queue
  input logic [JOBQ_DEPTH-1:0] csr_fe_jobq_valid,
  input logic [JOBQ_DEPTH-1:0][TAG_W-1:0] csr_ing_jobq_tag,
  input logic csr_fe_jobq_push,
  input logic csr_fe_jobq_pop,
  input logic [TIMEOUT_W-1:0] csr_ing_pkt_timeout,
  input logic [JOBQ_DEPTH-1:0] ctrl_ing_hdr_ok,

  // packet state of the head search
  output logic ing_ctrl_bound,
  output logic ing_ctrl_ended,
  output logic ing_ctrl_overflow,
  output logic ing_ctrl_missing,
  output logic ing_ctrl_close,
  output logic [LOADED_W-1:0] ing_ctrl_loaded,
  output logic [SEARCH_CYC_W-1:0] ing_ctrl_cycles,
  input logic ctrl_ing_buf_release,

  // events
  output logic ing_csr_orphan,
  output logic ing_csr_overflow,
  output logic ing_csr_missing,
  output logic ing_csr_pkt_active
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WAIT,
    ST_LOAD,
    ST_DROP
  } lmt_ingest_state_e;

  localparam logic [LOADED_W-1:0] LLRS_PER_BEAT = LOADED_W'(BUF_BANKS);

  lmt_ingest_state_e state_q;
  logic active_q;
  logic buf_busy_q;
  logic [LOADED_W-1:0] loaded_q;
  logic [BEAT_CNT_W-1:0] beat_cnt_q;
  logic pkt_bound_q;
  logic pkt_entry_q;
  logic [TIMEOUT_CNT_W-1:0] timeout_cnt_q;

  // per-search packet state, entry 0 is the head
  logic [JOBQ_DEPTH-1:0] bound_q;
  logic [JOBQ_DEPTH-1:0] ended_q;
  logic [JOBQ_DEPTH-1:0] overflow_q;
  logic [JOBQ_DEPTH-1:0] missing_q;
  logic [JOBQ_DEPTH-1:0][SEARCH_CYC_W-1:0] cycles_q;

  logic [JOBQ_DEPTH-1:0] waiting;
  logic [JOBQ_DEPTH-1:0] match;
  logic bind_any;
  logic bind_entry;
  logic [JOBQ_DEPTH-1:0] close_on_bind;
  logic decide;
  logic beat_fire;
  logic first_beat;
  logic beat_in_range;
  logic load_beat;
  logic overflow_event;
  logic timeout_target_any;
  logic timeout_target;
  logic timeout_count;
  logic [TIMEOUT_CNT_W-1:0] timeout_limit;
  logic timeout_fire;
  logic push_slot;

  function automatic logic [LLR_CH_W-1:0] sat_channel(input logic signed [7:0] value);
    if (value > 8'(LLR_CH_MAX)) begin
      return LLR_CH_MAX;
    end else if (value < -8'(LLR_CH_MAX)) begin
      return -LLR_CH_MAX;
    end
    return value[LLR_CH_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // binding of a first beat
  assign waiting = csr_fe_jobq_valid & ~bound_q & ~missing_q;
  for (genvar entry = 0; entry < JOBQ_DEPTH; entry++) begin : g_match
    assign match[entry] = waiting[entry] && (csr_ing_jobq_tag[entry] == s_axis_tuser);
  end
  assign decide = active_q && (state_q == ST_IDLE) && s_axis_tvalid;
  assign bind_any = decide && (match != '0);
  assign bind_entry = !match[0];
  assign close_on_bind = (bind_any && bind_entry) ? (waiting & 2'b01) : '0;

  // beats
  assign s_axis_tready = active_q && ((state_q == ST_LOAD) || (state_q == ST_DROP));
  assign beat_fire = s_axis_tvalid && s_axis_tready;
  assign first_beat = beat_fire && (beat_cnt_q == '0);
  assign beat_in_range = (beat_cnt_q < BEAT_CNT_W'(PKT_BEATS_MAX));
  assign load_beat = beat_fire && (state_q == ST_LOAD) && beat_in_range;
  assign overflow_event = beat_fire && pkt_bound_q && !beat_in_range && !overflow_q[pkt_entry_q];

  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_write
    assign ing_buf_wr_en[bank]   = load_beat;
    assign ing_buf_wr_addr[bank] = beat_cnt_q;
    assign ing_buf_wr_llr[bank]  = sat_channel(s_axis_tdata[8*bank+:8]);
  end

  // packet state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      pkt_bound_q <= 1'b0;
      pkt_entry_q <= 1'b0;
      beat_cnt_q <= '0;
      buf_busy_q <= 1'b0;
      loaded_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (decide) begin
            pkt_bound_q <= bind_any;
            pkt_entry_q <= bind_entry && !csr_fe_jobq_pop;
            beat_cnt_q  <= '0;
            if (!bind_any || !ctrl_ing_hdr_ok[bind_entry]) begin
              state_q <= ST_DROP;
            end else if (buf_busy_q) begin
              state_q <= ST_WAIT;
            end else begin
              state_q <= ST_LOAD;
            end
          end
        end
        ST_WAIT: begin
          if (!buf_busy_q) begin
            state_q <= ST_LOAD;
          end
        end
        default: begin
          if (beat_fire && s_axis_tlast) begin
            state_q <= ST_IDLE;
          end
        end
      endcase

      if (state_q != ST_IDLE && csr_fe_jobq_pop) begin
        pkt_entry_q <= 1'b0;
      end
      if (beat_fire && beat_in_range) begin
        beat_cnt_q <= beat_cnt_q + 1'b1;
      end

      // the buffer is taken by a load and given back by the controller
      if ((state_q == ST_IDLE && decide && bind_any && ctrl_ing_hdr_ok[bind_entry] && !buf_busy_q)
          || (state_q == ST_WAIT && !buf_busy_q)) begin
        buf_busy_q <= 1'b1;
      end else if (ctrl_ing_buf_release) begin
        buf_busy_q <= 1'b0;
      end
      if (ctrl_ing_buf_release) begin
        loaded_q <= '0;
      end else if (load_beat) begin
        loaded_q <= loaded_q + LLRS_PER_BEAT;
      end
    end
  end

  // packet timeout of the oldest search without a packet
  assign timeout_target_any = (waiting != '0);
  assign timeout_target = !waiting[0];
  assign timeout_count = timeout_target_any && active_q && !buf_busy_q && (state_q == ST_IDLE) &&
      !s_axis_tvalid;
  assign timeout_limit = {csr_ing_pkt_timeout, 8'hFF};

  // Fire at or past the limit, not only on it. PKT_TIMEOUT can be lowered below
  // the count already reached, and an equal compare would then wait for a wrap.
  assign timeout_fire = timeout_count && (timeout_cnt_q >= timeout_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_cnt_q <= '0;
    end else if (!timeout_target_any || bind_any || timeout_fire) begin
      timeout_cnt_q <= '0;
    end else if (timeout_count) begin
      timeout_cnt_q <= timeout_cnt_q + 1'b1;
    end
  end

  // A submit is refused on a full queue, so a new search lands in entry 0 or 1.
  assign push_slot = csr_fe_jobq_valid[0] && !csr_fe_jobq_pop;

  // per-search state: events first, then the queue shift and the new entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= '0;
      ended_q <= '0;
      overflow_q <= '0;
      missing_q <= '0;
      cycles_q <= '0;
    end else begin
      logic [JOBQ_DEPTH-1:0] bound;
      logic [JOBQ_DEPTH-1:0] ended;
      logic [JOBQ_DEPTH-1:0] overflow;
      logic [JOBQ_DEPTH-1:0] missing;
      logic [JOBQ_DEPTH-1:0][SEARCH_CYC_W-1:0] cycles;

      bound = bound_q;
      ended = ended_q;
      overflow = overflow_q;
      missing = missing_q;
      for (int entry = 0; entry < JOBQ_DEPTH; entry++) begin
        cycles[entry] = cycles_q[entry] + 1'b1;
      end

      if (bind_any) begin
        bound[bind_entry] = 1'b1;
      end
      missing |= close_on_bind;
      if (timeout_fire) begin
        missing[timeout_target] = 1'b1;
      end
      // The count is the difference to the submit or the first beat, so it
      // restarts at 1 in the cycle after either of them.
      if (pkt_bound_q && first_beat) begin
        cycles[pkt_entry_q] = SEARCH_CYC_W'(1);
      end
      if (pkt_bound_q && beat_fire && s_axis_tlast) begin
        ended[pkt_entry_q] = 1'b1;
      end
      if (overflow_event) begin
        overflow[pkt_entry_q] = 1'b1;
      end

      if (csr_fe_jobq_pop) begin
        for (int entry = 0; entry < JOBQ_DEPTH - 1; entry++) begin
          bound[entry] = bound[entry+1];
          ended[entry] = ended[entry+1];
          overflow[entry] = overflow[entry+1];
          missing[entry] = missing[entry+1];
          cycles[entry] = cycles[entry+1];
        end
        bound[JOBQ_DEPTH-1] = 1'b0;
        ended[JOBQ_DEPTH-1] = 1'b0;
        overflow[JOBQ_DEPTH-1] = 1'b0;
        missing[JOBQ_DEPTH-1] = 1'b0;
      end
      if (csr_fe_jobq_push) begin
        bound[push_slot] = 1'b0;
        ended[push_slot] = 1'b0;
        overflow[push_slot] = 1'b0;
        missing[push_slot] = 1'b0;
        cycles[push_slot] = SEARCH_CYC_W'(1);
      end

      bound_q <= bound;
      ended_q <= ended;
      overflow_q <= overflow;
      missing_q <= missing;
      cycles_q <= cycles;
    end
  end

  assign ing_ctrl_bound = bound_q[0];
  assign ing_ctrl_ended = ended_q[0];
  assign ing_ctrl_overflow = overflow_q[0];
  assign ing_ctrl_missing = missing_q[0];
  assign ing_ctrl_close = close_on_bind[0] || (timeout_fire && !timeout_target);
  assign ing_ctrl_loaded = loaded_q;
  assign ing_ctrl_cycles = cycles_q[0];

  assign ing_csr_orphan = decide && !bind_any;
  assign ing_csr_overflow = overflow_event;
  assign ing_csr_missing = (close_on_bind != '0) || timeout_fire;
  assign ing_csr_pkt_active = (state_q != ST_IDLE);

endmodule
