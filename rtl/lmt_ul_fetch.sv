// Uplink fetch: descriptors in ring order, validation and LLR loading
//
// One descriptor read (ID 0, four beats) is in flight at a time. A fetched
// descriptor waits in the descriptor stage until the load stage is free. A
// valid job hands its token to the core at once, so code construction runs
// while the load stage streams the job's E LLRs into the LLR buffer with up to
// four bursts outstanding (ID 1), and the core follows the loaded count. Every
// job then enters the writeback queue, whose order is the ring order.
module lmt_ul_fetch
  import lmt_pkg::*;
  import lmt_ul_pkg::*;
  import lmt_ilv_pkg::*;
#(
  parameter int AXI_ADDR_W = 32,
  parameter int AXI_ID_W   = 4
) (
  input logic clk,
  input logic rst_n,

  // ring control
  input logic ctl_fetch_allow,
  input logic ctl_fetch_restart,
  input logic ctl_fetch_discard,
  input logic csr_fetch_ring_reset,
  input logic [31:5] csr_fetch_ring_base,
  input logic [IDX_W-1:0] csr_fetch_ring_size,
  input logic [IDX_W-1:0] csr_fetch_prod_idx,
  input logic [IDX_W-1:0] csr_fetch_cons_idx,
  output logic fetch_ctl_busy,

  // AXI4 read address
  output logic [AXI_ID_W-1:0] m_axi_arid,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr,
  output logic [7:0] m_axi_arlen,
  output logic m_axi_arvalid,
  input logic m_axi_arready,

  // AXI4 read data
  input logic [AXI_ID_W-1:0] m_axi_rid,
  input logic [63:0] m_axi_rdata,
  input logic [1:0] m_axi_rresp,
  input logic m_axi_rlast,
  input logic m_axi_rvalid,
  output logic m_axi_rready,

  // LLR buffer write
  output logic [BUF_BANKS-1:0] fetch_buf_wr_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] fetch_buf_wr_addr,
  output logic [BUF_BANKS-1:0][LLR_CH_W-1:0] fetch_buf_wr_llr,

  // core
  output logic fe_core_job_valid,
  input logic core_fe_job_ready,
  output lmt_job_t fe_core_job,
  input logic core_fe_llr_done,
  input logic [JOB_ID_W-1:0] core_fe_llr_done_id,
  output logic [E_W-1:0] fe_core_llr_loaded,

  // writeback queue
  output logic fetch_wb_valid,
  input logic wb_fetch_ready,
  output lmt_wb_entry_t fetch_wb_entry
);

  localparam logic [AXI_ID_W-1:0] ID_DESC = AXI_ID_W'(0);
  localparam logic [AXI_ID_W-1:0] ID_LLR = AXI_ID_W'(1);
  localparam logic [7:0] DESC_LEN = 8'd3;
  localparam int BEAT_CNT_W = 11;
  localparam int OUTST_W = 3;

  typedef enum logic [1:0] {
    DESC_IDLE = 2'd0,
    DESC_READ = 2'd1,
    DESC_FULL = 2'd2
  } desc_state_e;

  typedef enum logic [1:0] {
    LOAD_EMPTY = 2'd0,
    LOAD_WAIT  = 2'd1,
    LOAD_RUN   = 2'd2,
    LOAD_DONE  = 2'd3
  } load_state_e;

  desc_state_e desc_state_q;
  load_state_e load_state_q;

  logic live_q;
  logic tok_valid_q;
  logic ar_valid_q;
  logic [AXI_ID_W-1:0] ar_id_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [7:0] ar_len_q;
  logic ar_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end



  logic desc_beat;
  logic llr_beat;

  assign desc_beat = m_axi_rvalid && m_axi_rready && m_axi_rid == ID_DESC;
  assign llr_beat  = m_axi_rvalid && m_axi_rready && m_axi_rid == ID_LLR;

  // ---------------------------------------------------------------------
  // descriptor stage

  logic [IDX_W-1:0] fetch_idx_q;
  logic desc_stop_q;
  logic desc_issue;
  logic desc_take;
  logic [1:0] desc_beat_q;
  logic desc_err_q;
  logic [IDX_W-1:0] desc_idx_q;
  logic [63:0] desc_word0_q;
  logic [31:0] desc_llr_addr_q;
  logic [WORD_ADDR_W-1:0] desc_res_addr_q;
  logic [WORD_ADDR_W-1:0] desc_status_addr_q;

  assign desc_issue = ctl_fetch_allow && !desc_stop_q && desc_state_q == DESC_IDLE
      && fetch_idx_q != csr_fetch_prod_idx && ar_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_state_q <= DESC_IDLE;
      fetch_idx_q  <= '0;
      desc_stop_q  <= 1'b0;
      desc_beat_q  <= '0;
      desc_err_q   <= 1'b0;
    end else begin
      if (csr_fetch_ring_reset) begin
        fetch_idx_q <= '0;
      end else if (ctl_fetch_restart) begin
        fetch_idx_q <= csr_fetch_cons_idx;
      end else if (desc_issue) begin
        fetch_idx_q <= (fetch_idx_q + 1'b1 == csr_fetch_ring_size) ? '0 : fetch_idx_q + 1'b1;
      end

      // A read that ends in the drain behind a halt belongs to a discarded job,
      // and a restart may already have cleared the stop, so its error is ignored.
      if (ctl_fetch_restart) begin
        desc_stop_q <= 1'b0;
      end else if (desc_beat && m_axi_rlast && (desc_err_q || m_axi_rresp[1])
          && !ctl_fetch_discard) begin
        desc_stop_q <= 1'b1;
      end

      case (desc_state_q)
        DESC_IDLE: begin
          if (desc_issue) begin
            desc_state_q <= DESC_READ;
            desc_beat_q  <= '0;
            desc_err_q   <= 1'b0;
          end
        end
        DESC_READ: begin
          if (desc_beat) begin
            desc_beat_q <= desc_beat_q + 1'b1;
            desc_err_q  <= desc_err_q || m_axi_rresp[1];
            if (m_axi_rlast) begin
              desc_state_q <= DESC_FULL;
            end
          end
        end
        DESC_FULL: begin
          if (desc_take) begin
            desc_state_q <= DESC_IDLE;
          end
        end
        default: desc_state_q <= DESC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (desc_issue) begin
      desc_idx_q <= fetch_idx_q;
    end
    if (desc_beat) begin
      case (desc_beat_q)
        2'd0: desc_word0_q <= m_axi_rdata;
        2'd1: desc_llr_addr_q <= m_axi_rdata[31:0];
        2'd2: desc_res_addr_q <= m_axi_rdata[31:3];
        default: desc_status_addr_q <= m_axi_rdata[31:3];
      endcase
    end
  end

  // descriptor fields and checks
  logic [K_W:0] desc_k_field;
  logic [K_W-1:0] desc_k;
  logic [E_W-1:0] desc_e;
  logic [3:0] desc_crc_len;
  logic desc_ilv;
  logic [LIST_LOG_W-1:0] desc_list_log2;
  logic [FLIPS_W-1:0] desc_flips;
  logic [USER_TAG_W-1:0] desc_user_tag;
  logic [K_W:0] desc_a_len;
  logic desc_crc6;
  logic desc_crc11;
  logic desc_valid;
  logic desc_segmented;
  logic [CODE_W-1:0] desc_code;
  logic desc_decode;

  // K is 11 bits wide so that A = 1013 with CRC-11 can be named and rejected
  assign desc_k_field = desc_word0_q[10:0];
  assign desc_k = desc_k_field[K_W-1:0];
  assign desc_e = desc_word0_q[29:16];
  assign desc_crc_len = desc_word0_q[35:32];
  assign desc_ilv = desc_word0_q[36];
  assign desc_list_log2 = desc_word0_q[41:40];
  assign desc_flips = desc_word0_q[47:44];
  assign desc_user_tag = desc_word0_q[63:48];

  assign desc_crc6 = desc_crc_len == 4'd6;
  assign desc_crc11 = desc_crc_len == 4'd11;
  assign desc_a_len = desc_k_field - (K_W + 1)'(desc_crc_len);

  // K bounds stand for 12 <= A <= 19 and 20 <= A <= 1012
  assign desc_valid = ((desc_crc6 && desc_k_field >= (K_W + 1)'(18)
      && desc_k_field <= (K_W + 1)'(25))
      || (desc_crc11 && desc_k_field >= (K_W + 1)'(31)))
      && E_W'(desc_k_field) <= desc_e && desc_e <= E_W'(E_LIMIT)
      && desc_flips <= FLIPS_W'(FLIPS_MAX) && desc_llr_addr_q[2:0] == 3'd0;
  assign desc_segmented = desc_a_len >= (K_W + 1)'(1013)
      || (desc_a_len >= (K_W + 1)'(360) && desc_e >= E_W'(1088));

  always_comb begin
    if (!desc_valid) begin
      desc_code = ST_INVALID;
    end else if (desc_segmented) begin
      desc_code = ST_SEGMENTED;
    end else begin
      desc_code = ST_CRC_OK;
    end
  end

  // the previous token must be taken before the next job enters
  assign desc_take   = desc_state_q == DESC_FULL && load_state_q == LOAD_EMPTY && !tok_valid_q;
  assign desc_decode = !desc_err_q && desc_code == ST_CRC_OK;

  // ---------------------------------------------------------------------
  // load stage

  lmt_wb_entry_t load_entry_q;
  logic buf_busy_q;
  logic [JOB_ID_W-1:0] buf_job_id_q;
  logic [JOB_ID_W-1:0] job_id_q;
  logic [JOB_ID_W-1:0] load_id_q;
  logic [E_W-1:0] llr_loaded_q;
  logic beat_written;
  logic write_idle;
  logic [AXI_ADDR_W-1:0] req_addr_q;
  logic [BEAT_CNT_W-1:0] req_left_q;
  logic [BEAT_CNT_W-1:0] rx_beat_q;
  logic [BEAT_CNT_W-1:0] last_beat_q;
  logic [2:0] last_bytes_q;
  logic [OUTST_W-1:0] outst_q;
  logic load_err_q;
  lmt_job_t tok_job_q;

  // The LLR address has to outlive the descriptor stage, which refills while
  // the load stage waits for the buffer.
  logic [AXI_ADDR_W-1:0] load_llr_addr_q;

  logic load_start;
  logic req_issue;
  logic load_finish;
  logic load_push;
  logic buf_release;
  logic [BEAT_CNT_W-1:0] desc_beats;
  logic [9:0] beats_to_4k;
  logic [BEAT_CNT_W-1:0] req_len;

  assign desc_beats  = BEAT_CNT_W'((desc_e + E_W'(7)) >> 3);

  // longest burst: 16 beats, the beats left, and the beats to the 4 KB line
  assign beats_to_4k = 10'd512 - {1'b0, req_addr_q[11:3]};
  always_comb begin
    req_len = BEAT_CNT_W'(BURST_MAX);
    if (req_left_q < req_len) begin
      req_len = req_left_q;
    end
    if (BEAT_CNT_W'(beats_to_4k) < req_len) begin
      req_len = BEAT_CNT_W'(beats_to_4k);
    end
  end

  assign buf_release = core_fe_llr_done && core_fe_llr_done_id == buf_job_id_q;
  assign load_start = load_state_q == LOAD_WAIT && (!buf_busy_q || buf_release);
  assign req_issue = load_state_q == LOAD_RUN && !load_err_q && req_left_q != '0
      && outst_q != OUTST_W'(LLR_BURSTS_MAX) && ar_free && !desc_issue;
  assign load_finish = load_state_q == LOAD_RUN && outst_q == '0
      && (req_left_q == '0 || load_err_q) && write_idle;
  assign load_push = load_state_q == LOAD_DONE && wb_fetch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q <= LOAD_EMPTY;
      outst_q <= '0;
      load_err_q <= 1'b0;
      req_left_q <= '0;
      rx_beat_q <= '0;
    end else begin
      case (load_state_q)
        LOAD_EMPTY: begin
          if (desc_take) begin
            load_state_q <= desc_decode ? LOAD_WAIT : LOAD_DONE;
          end
        end
        LOAD_WAIT: begin
          if (load_start) begin
            load_state_q <= LOAD_RUN;
          end
        end
        LOAD_RUN: begin
          if (load_finish) begin
            load_state_q <= LOAD_DONE;
          end
        end
        LOAD_DONE: begin
          if (load_push) begin
            load_state_q <= LOAD_EMPTY;
          end
        end
        default: load_state_q <= LOAD_EMPTY;
      endcase

      if (desc_take) begin
        load_err_q <= 1'b0;
        req_left_q <= desc_beats;
        rx_beat_q  <= '0;
      end else begin
        if (llr_beat) begin
          rx_beat_q <= rx_beat_q + 1'b1;
          if (m_axi_rresp[1]) begin
            load_err_q <= 1'b1;
          end
        end
        if (req_issue) begin
          req_left_q <= req_left_q - req_len;
        end
      end

      // bursts requested and not yet ended by rlast
      if (req_issue && !(llr_beat && m_axi_rlast)) begin
        outst_q <= outst_q + 1'b1;
      end else if (!req_issue && llr_beat && m_axi_rlast) begin
        outst_q <= outst_q - 1'b1;
      end
    end
  end

  // job record of the load stage
  always_ff @(posedge clk) begin
    if (desc_take) begin
      load_entry_q.kind <= desc_err_q ? WB_DESC_ERROR : (desc_decode ? WB_DECODED : WB_REJECTED);
      load_entry_q.code <= desc_code;
      load_entry_q.ring_idx <= desc_idx_q;
      load_entry_q.user_tag <= desc_user_tag;
      load_entry_q.a_len <= desc_a_len[K_W-1:0];
      load_entry_q.res_addr <= desc_res_addr_q;
      load_entry_q.status_addr <= desc_status_addr_q;
      last_beat_q <= desc_beats - 1'b1;
      last_bytes_q <= desc_e[2:0];
      load_llr_addr_q <= desc_llr_addr_q;
    end
    if (load_start) begin
      req_addr_q <= load_llr_addr_q;
    end else if (req_issue) begin
      req_addr_q <= req_addr_q + AXI_ADDR_W'({req_len, 3'd0});
    end
    if (load_finish && load_err_q) begin
      load_entry_q.kind <= WB_LLR_ERROR;
      load_entry_q.code <= ST_LLR_ERROR;
    end
  end

  // The token has gone to the core before the LLRs, so a job with a read
  // error is still decoded. We release it to the core as fully loaded and the
  // writeback discards its result. The buffer stays owned until the core has
  // read the span, as for any other job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_busy_q <= 1'b0;
      buf_job_id_q <= '0;
      job_id_q <= '0;
      load_id_q <= '0;
      tok_valid_q <= 1'b0;
      llr_loaded_q <= '0;
    end else begin
      if (load_start) begin
        buf_busy_q   <= 1'b1;
        buf_job_id_q <= load_id_q;
      end else if (buf_release) begin
        buf_busy_q <= 1'b0;
      end

      if (desc_take && desc_decode) begin
        tok_valid_q <= 1'b1;
        job_id_q <= job_id_q + 1'b1;
        load_id_q <= job_id_q;
      end else if (tok_valid_q && core_fe_job_ready) begin
        tok_valid_q <= 1'b0;
      end

      // loaded count of the job that owns the buffer
      if (load_start || buf_release) begin
        llr_loaded_q <= '0;
      end else if (load_finish && load_err_q) begin
        llr_loaded_q <= '1;
      end else if (beat_written) begin
        llr_loaded_q <= llr_loaded_q + E_W'(BUF_BANKS);
      end
    end
  end

  assign fe_core_llr_loaded = llr_loaded_q;

  always_ff @(posedge clk) begin
    if (desc_take) begin
      tok_job_q <= '0;
      tok_job_q.id <= job_id_q;
      tok_job_q.k <= desc_k;
      tok_job_q.e <= desc_e;
      tok_job_q.crc <= desc_crc6 ? CRC_6 : CRC_11;
      tok_job_q.list_log2 <= desc_list_log2;
      tok_job_q.bit_ilv <= desc_ilv;
      tok_job_q.flips <= desc_flips;
    end
  end

  assign fe_core_job_valid = tok_valid_q;
  assign fe_core_job = tok_job_q;

  assign fetch_wb_valid = load_state_q == LOAD_DONE;
  assign fetch_wb_entry = load_entry_q;

  // ---------------------------------------------------------------------
  // read address register, descriptor reads first

  assign ar_free = !ar_valid_q || m_axi_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
    end else begin
      if (desc_issue) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= ID_DESC;
        ar_addr_q <= {csr_fetch_ring_base, 5'd0} + {11'd0, fetch_idx_q, 5'd0};
        ar_len_q <= DESC_LEN;
      end else if (req_issue) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= ID_LLR;
        ar_addr_q <= req_addr_q;
        ar_len_q <= 8'(req_len - 1'b1);
      end else if (m_axi_arready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = ar_id_q;
  assign m_axi_araddr = ar_addr_q;
  assign m_axi_arlen = ar_len_q;

  // ---------------------------------------------------------------------
  // LLR buffer write
  //
  // A beat is placed in stage 1 and written from stage 2. With ilv = 1 its
  // LLRs go to triangle coordinates, where up to four of them can meet in one
  // bank, so stage 2 writes the first pending LLR of each bank per cycle and R
  // waits until the beat is out.

  localparam int LANE_W = $clog2(BUF_BANKS);
  localparam int SPAN = 4;
  localparam int SPAN_W = $clog2(SPAN);
  localparam int PLACE_W = TRI_W + 1;

  logic [BUF_BANKS-1:0] beat_mask;

  // bytes past E in the last beat are not written
  always_comb begin
    beat_mask = '1;
    if (rx_beat_q == last_beat_q && last_bytes_q != 3'd0) begin
      for (int i = 0; i < BUF_BANKS; i++) begin
        beat_mask[i] = 3'(i) < last_bytes_q;
      end
    end
  end

  // triangle of the loading job
  logic load_ilv_q;
  logic geom_start;
  logic geom_done;
  lmt_ilv_geom_t geom;

  assign geom_start = desc_take && desc_decode && desc_ilv;

  lmt_ilv_geom u_geom (
    .clk(clk),
    .rst_n(rst_n),
    .start(geom_start),
    .e_size(desc_e),
    .done(geom_done),
    .geom(geom)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ilv_q <= 1'b0;
    end else if (desc_take) begin
      load_ilv_q <= desc_decode && desc_ilv;
    end
  end

  // placement of the next beat from the column cursor
  logic [COL_W-1:0] cur_col_q;
  logic [ROW_W-1:0] cur_row_q;
  logic [SPAN-2:0][TRI_W-1:0] span_len;
  logic [SPAN-2:0][PLACE_W-1:0] span_end;
  logic [BUF_BANKS:0][SPAN_W-1:0] place_off;
  logic [BUF_BANKS:0][ROW_W-1:0] place_row;

  // the last column of a span needs no length, the beat ends inside it
  always_comb begin
    logic [PLACE_W-1:0] total;
    total = '0;
    for (int j = 0; j < SPAN - 1; j++) begin
      span_len[j] = column_len(geom.t_size, geom.row_last, geom.col_last, cur_col_q + COL_W'(j));
      total = (j == 0) ? PLACE_W'(span_len[j]) - PLACE_W'(cur_row_q) : total + PLACE_W'(span_len[j]);
      span_end[j] = total;
    end
  end

  // lane BUF_BANKS is the first LLR of the next beat
  always_comb begin
    for (int i = 0; i <= BUF_BANKS; i++) begin
      if (PLACE_W'(i) < span_end[0]) begin
        place_off[i] = SPAN_W'(0);
        place_row[i] = cur_row_q + ROW_W'(i);
      end else if (PLACE_W'(i) < span_end[1]) begin
        place_off[i] = SPAN_W'(1);
        place_row[i] = ROW_W'(PLACE_W'(i) - span_end[0]);
      end else if (PLACE_W'(i) < span_end[2]) begin
        place_off[i] = SPAN_W'(2);
        place_row[i] = ROW_W'(PLACE_W'(i) - span_end[1]);
      end else begin
        place_off[i] = SPAN_W'(3);
        place_row[i] = ROW_W'(PLACE_W'(i) - span_end[2]);
      end
    end
  end

  // stage 1
  logic s1_valid_q;
  logic s1_ilv_q;
  logic [BUF_BANKS-1:0] s1_mask_q;
  logic [BUF_BANK_ADDR_W-1:0] s1_beat_q;
  logic [COL_W-1:0] s1_col_q;
  logic [BUF_BANKS-1:0][SPAN_W-1:0] s1_off_q;
  logic [BUF_BANKS-1:0][ROW_W-1:0] s1_row_q;
  logic [BUF_BANKS-1:0][LLR_CH_W-1:0] s1_llr_q;
  logic s1_move;

  // stage 2
  logic [BUF_BANKS-1:0] s2_pend_q;
  logic [BUF_BANKS-1:0][LANE_W-1:0] s2_bank_q;
  logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] s2_addr_q;
  logic [BUF_BANKS-1:0][LLR_CH_W-1:0] s2_llr_q;
  logic [BUF_BANKS-1:0] s2_write;
  logic s2_last_cycle;

  assign write_idle = !s1_valid_q && s2_pend_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_col_q <= '0;
      cur_row_q <= '0;
    end else if (load_start) begin
      cur_col_q <= '0;
      cur_row_q <= '0;
    end else if (llr_beat && load_ilv_q) begin
      cur_col_q <= cur_col_q + COL_W'(place_off[BUF_BANKS]);
      cur_row_q <= place_row[BUF_BANKS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (llr_beat) begin
      s1_valid_q <= 1'b1;
    end else if (s1_move) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (llr_beat) begin
      s1_ilv_q  <= load_ilv_q;
      s1_mask_q <= beat_mask;
      s1_beat_q <= rx_beat_q;
      s1_col_q  <= cur_col_q;
      for (int i = 0; i < BUF_BANKS; i++) begin
        s1_off_q[i] <= place_off[i];
        s1_row_q[i] <= place_row[i];
        s1_llr_q[i] <= saturate_llr(m_axi_rdata[8*i+:8]);
      end
    end
  end

  // bank and address of each LLR
  logic [SPAN-1:0][TRI_ADDR_W-1:0] span_base;
  logic [BUF_BANKS-1:0][LANE_W-1:0] lane_bank;
  logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] lane_addr;

  always_comb begin
    for (int j = 0; j < SPAN; j++) begin
      span_base[j] = column_base(geom, s1_col_q + COL_W'(j));
    end
    for (int i = 0; i < BUF_BANKS; i++) begin
      if (s1_ilv_q) begin
        lane_bank[i] = LANE_W'(s1_row_q[i]) + LANE_W'(s1_col_q) + LANE_W'(s1_off_q[i]);
        lane_addr[i] = BUF_BANK_ADDR_W'(span_base[s1_off_q[i]])
            + BUF_BANK_ADDR_W'(s1_row_q[i] >> LANE_W);
      end else begin
        lane_bank[i] = LANE_W'(i);
        lane_addr[i] = s1_beat_q;
      end
    end
  end

  // the first pending LLR of each bank is written
  always_comb begin
    for (int i = 0; i < BUF_BANKS; i++) begin
      s2_write[i] = s2_pend_q[i];
      for (int j = 0; j < i; j++) begin
        if (s2_pend_q[j] && s2_bank_q[j] == s2_bank_q[i]) begin
          s2_write[i] = 1'b0;
        end
      end
    end
  end

  assign s2_last_cycle = s2_pend_q != '0 && (s2_pend_q & ~s2_write) == '0;
  assign s1_move = s1_valid_q && (s2_pend_q == '0 || s2_last_cycle);
  assign beat_written = s2_last_cycle;

  // Read beats wait only while stage 1 of the buffer write is held, or while
  // the triangle of an ilv job is still being sized, never on the decoder.
  assign m_axi_rready = live_q && (!s1_valid_q || s1_move) && (!load_ilv_q || geom_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_pend_q <= '0;
    end else if (s1_move) begin
      s2_pend_q <= s1_mask_q;
    end else begin
      s2_pend_q <= s2_pend_q & ~s2_write;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_move) begin
      s2_bank_q <= lane_bank;
      s2_addr_q <= lane_addr;
      s2_llr_q  <= s1_llr_q;
    end
  end

  always_comb begin
    fetch_buf_wr_en   = '0;
    fetch_buf_wr_addr = '0;
    fetch_buf_wr_llr  = '0;
    for (int i = 0; i < BUF_BANKS; i++) begin
      if (s2_write[i]) begin
        fetch_buf_wr_en[s2_bank_q[i]]   = 1'b1;
        fetch_buf_wr_addr[s2_bank_q[i]] = s2_addr_q[i];
        fetch_buf_wr_llr[s2_bank_q[i]]  = s2_llr_q[i];
      end
    end
  end

  function automatic logic [LLR_CH_W-1:0] saturate_llr(input logic signed [7:0] value);
    if (value > 8'sd31) begin
      return LLR_CH_MAX;
    end else if (value < -8'sd31) begin
      return -LLR_CH_MAX;
    end
    return value[LLR_CH_W-1:0];
  endfunction

  logic unused_fields;
  assign unused_fields = ^{m_axi_rresp[0], desc_word0_q[43:42], desc_word0_q[39:37],
                           desc_word0_q[31:30], desc_word0_q[15:10]};

  assign fetch_ctl_busy = desc_state_q != DESC_IDLE || load_state_q != LOAD_EMPTY || tok_valid_q;

endmodule
