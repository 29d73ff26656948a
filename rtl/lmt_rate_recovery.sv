// Rate recovery
//
// We walk the rate matcher's circular buffer eight positions a cycle and write each position's
// LLR to its mother-code position J(n) in one channel memory half. A lane either takes a
// received LLR, read from bank p mod 8 at address p div 8 and rotated into lane order, or the
// puncture or shorten fill value. Repetition walks the transmission index instead and lets the
// channel memory accumulate every pass after the first. Each half has a user count, so a half
// is only rewritten once the decoder has released it for every job that used it.
//
// With the coded-bit interleaver (ilv = 1) we first write the fill positions and then gather the
// triangle row by row from the bottom up, each row from its last column to its first, as soon as
// the fetch has loaded the row's last column. That walks the de-interleaved sequence backwards,
// so repetitions are combined from the last copy to the first. Throughout, a walk that needs an
// LLR past the loaded count waits for the fetch.
//
// With GATHER_WIDE set, a gather at N >= 512 takes sixteen columns a cycle once every LLR of the
// job is loaded. Lanes 8 to 15 then read the same banks as lanes 0 to 7 through port A, which the
// fetch leaves alone until we release the buffer. The walk order stays the same.
module lmt_rate_recovery
  import lmt_pkg::*;
  import lmt_tables_pkg::SUBBLOCK_PATTERN;
  import lmt_ilv_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit GATHER_WIDE = 1'b0,
  localparam int CH_WR_LANES = GATHER_WIDE ? WIDE_LANES : LANES
) (
  input logic clk,
  input logic rst_n,

  input  logic      ctor_rr_prep_valid,
  output logic      rr_ctor_prep_ready,
  input  lmt_prep_t ctor_rr_prep,

  // LLRs of the current job in the buffer, all ones when every span is loaded
  input logic [E_W-1:0] fe_rr_llr_loaded,

  // LLR buffer read, one address per bank, one-cycle latency
  output logic [BUF_BANKS-1:0]                      rr_buf_rd_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] rr_buf_rd_addr,
  input  logic [BUF_BANKS-1:0][       LLR_CH_W-1:0] buf_rr_rd_llr,

  // second read of every bank through port A, wide gather only
  output logic [BUF_BANKS-1:0]                      rr_buf_rd_a_en,
  output logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] rr_buf_rd_a_addr,
  input  logic [BUF_BANKS-1:0][       LLR_CH_W-1:0] buf_rr_rd_a_llr,

  // channel memory write, lanes with distinct addresses in at most two rows
  output logic        [CH_WR_LANES-1:0]            rr_ch_wr_en,
  output logic                                     rr_ch_wr_half,
  output logic                                     rr_ch_wr_acc,
  output logic        [CH_WR_LANES-1:0][POS_W-1:0] rr_ch_wr_addr,
  output logic signed [CH_WR_LANES-1:0][LLR_W-1:0] rr_ch_wr_llr,

  // channel LLRs ready for decode
  output logic      rr_seq_prep_valid,
  input  logic      seq_rr_prep_ready,
  output lmt_prep_t rr_seq_prep,

  // channel half released by the decoder
  input logic seq_rr_ch_release,
  input logic seq_rr_ch_release_half,

  // LLR span of a job still to be read, and read completely
  output logic                rr_fe_llr_req,
  output logic [JOB_ID_W-1:0] rr_fe_llr_req_id,
  output logic                rr_fe_llr_done,
  output logic [JOB_ID_W-1:0] rr_fe_llr_done_id
);

  localparam int HALVES = 2;
  localparam int USER_W = 3;
  localparam int PREP_DEPTH = 2;
  localparam int PREP_CNT_W = $clog2(PREP_DEPTH + 1);
  localparam int TX_W = E_W + 2;
  localparam int LANE_W = $clog2(LANES);
  localparam int COUNT_W = $clog2(CH_WR_LANES) + 1;
  localparam int WIDE_N_LOG = 9;
  localparam int SUB_BLOCK_W = $clog2(lmt_tables_pkg::SUBBLOCKS);
  localparam int SUB_SHIFT_W = 3;
  localparam int N_MIN_LOG = 5;
  localparam logic signed [LLR_W-1:0] LLR_ZERO = '0;

  typedef enum logic [1:0] {
    RR_IDLE,
    RR_WAIT,
    RR_RUN
  } rr_state_e;

  // job register
  rr_state_e state_q;
  lmt_prep_t job_q;
  logic job_load;
  logic job_start;
  logic job_last;

  // half bookkeeping
  logic [HALVES-1:0][USER_W-1:0] half_users_q;
  logic last_half_q;
  logic last_half_valid_q;
  logic start_half;
  logic half_free;

  // in-flight jobs, from acceptance to the output handshake
  logic [PREP_CNT_W-1:0] inflight_q;
  logic prep_push;
  logic prep_pop;

  // walk counters of the issue stage
  logic [BUF_ADDR_W-1:0] walk_pos_q;
  logic signed [TX_W-1:0] walk_tx_q;
  logic [POS_W-1:0] walk_circ_q;
  logic walk_acc_q;
  logic walk_share_q;
  logic walk_fill_q;
  logic walk_gather_q;
  logic llr_done_sent_q;

  // job shape
  logic [N_LOG_W-1:0] job_n_log2;
  logic [POS_W:0] job_n;
  logic [POS_W-1:0] job_n_mask;
  logic signed [TX_W-1:0] job_e;
  logic job_repeat;
  logic job_puncture;
  logic job_shorten;
  logic [POS_W:0] job_fill_count;
  logic [SUB_SHIFT_W-1:0] job_sub_shift;

  // per-lane issue results
  logic signed [CH_WR_LANES-1:0][TX_W-1:0] lane_tx;
  logic [CH_WR_LANES-1:0][POS_W-1:0] lane_circ;
  logic [CH_WR_LANES-1:0][POS_W-1:0] lane_target;
  logic [CH_WR_LANES-1:0] lane_read;
  logic [CH_WR_LANES-1:0] lane_write;
  logic [LANE_W-1:0] walk_rot;
  logic walk_read_end;
  logic signed [TX_W-1:0] walk_need;
  logic walk_hold;
  logic walk_go;
  logic walk_end;
  logic fill_end;

  // triangle gather
  logic geom_done;
  lmt_ilv_geom_t geom;
  logic [ROW_W-1:0] gather_row_q;
  logic [COL_W-1:0] gather_col_q;
  logic [E_W-1:0] gather_index_q;
  logic [POS_W-1:0] gather_circ_q;
  logic [NEED_W-1:0] gather_need_q;
  logic [E_W-1:0] gather_first_copy;
  logic gather_wide;
  logic [COUNT_W-1:0] gather_width;
  logic [COUNT_W-1:0] gather_count;
  logic gather_acc;
  logic gather_row_end;
  logic gather_last;
  logic [LANE_W-1:0] gather_rot;
  logic [CH_WR_LANES-1:0][BUF_BANK_ADDR_W-1:0] gather_addr;

  // read stage
  logic s1_valid_q;
  logic s1_last_q;
  logic s1_half_q;
  logic s1_acc_q;
  logic s1_reverse_q;
  logic [LANE_W-1:0] s1_rot_q;
  logic [CH_WR_LANES-1:0] s1_read_q;
  logic [CH_WR_LANES-1:0] s1_write_q;
  logic [CH_WR_LANES-1:0][POS_W-1:0] s1_target_q;
  logic signed [LLR_W-1:0] s1_fill_q;
  logic signed [CH_WR_LANES-1:0][LLR_W-1:0] s1_llr;

  // write stage
  logic s2_last_q;
  lmt_prep_t done_prep_q;

  // output queue
  logic [PREP_CNT_W-1:0] prep_count;
  logic prep_in_ready;
  logic unused_prep_status;

  // job shape from the prep token
  assign job_n_log2 = job_q.code.n_log2;
  assign job_n = (POS_W + 1)'(1) << job_n_log2;
  assign job_n_mask = POS_W'(job_n - 1'b1);
  assign job_e = TX_W'(job_q.job.e);
  assign job_repeat = (job_q.code.mode == RM_REPEAT);
  assign job_puncture = (job_q.code.mode == RM_PUNCTURE);
  assign job_shorten = (job_q.code.mode == RM_SHORTEN);
  assign job_fill_count = job_n - (POS_W + 1)'(job_q.job.e);
  assign job_sub_shift = SUB_SHIFT_W'(job_n_log2 - N_LOG_W'(N_MIN_LOG));

  // acceptance and half choice
  assign rr_ctor_prep_ready = (state_q == RR_IDLE) && (inflight_q < PREP_CNT_W'(PREP_DEPTH));
  assign job_load = ctor_rr_prep_valid && rr_ctor_prep_ready;

  always_comb begin
    start_half = last_half_valid_q ? !last_half_q : 1'b0;
    half_free  = 1'b1;
    if (job_q.job.share_llr) begin
      start_half = last_half_q;
    end else if (half_users_q[start_half] != '0) begin
      start_half = !start_half;
      half_free  = (half_users_q[start_half] == '0);
    end
  end

  assign job_start = (state_q == RR_WAIT) && half_free && (!job_q.job.bit_ilv || geom_done);

  lmt_ilv_geom u_geom (
    .clk(clk),
    .rst_n(rst_n),
    .start(job_load && ctor_rr_prep.job.bit_ilv),
    .e_size(ctor_rr_prep.job.e),
    .done(geom_done),
    .geom(geom)
  );

  // Sixteen columns a cycle only once the whole job is loaded, because until
  // then the fetch writes through port A. Below N = 512 a sub-block is under
  // 16 positions, and sixteen lanes could write three channel memory rows.
  assign gather_wide = GATHER_WIDE && walk_gather_q && (fe_rr_llr_loaded >= job_q.job.e)
      && (job_n_log2 >= N_LOG_W'(WIDE_N_LOG));
  assign gather_width = gather_wide ? COUNT_W'(CH_WR_LANES) : COUNT_W'(LANES);

  // gather group: up to eight or sixteen columns of one row, split where the
  // first copies of a repetition end
  assign gather_first_copy = job_q.job.e - E_W'(job_n);
  assign gather_acc = job_repeat && (gather_index_q < gather_first_copy);
  always_comb begin
    gather_count = (gather_col_q < COL_W'(gather_width)) ? COUNT_W'(gather_col_q + 1'b1)
                                                         : gather_width;
    if (job_repeat && !gather_acc && gather_index_q - gather_first_copy < E_W'(gather_count)) begin
      gather_count = COUNT_W'(gather_index_q - gather_first_copy + 1'b1);
    end
  end
  assign gather_row_end = COL_W'(gather_count) == gather_col_q + 1'b1;
  assign gather_last = gather_row_end && gather_row_q == '0;
  assign gather_rot = LANE_W'(gather_row_q) + LANE_W'(gather_col_q);

  always_comb begin
    for (int lane = 0; lane < CH_WR_LANES; lane++) begin
      gather_addr[lane] = BUF_BANK_ADDR_W'(column_base(geom, gather_col_q - COL_W'(lane))) +
          BUF_BANK_ADDR_W'(gather_row_q >> LANE_W);
    end
  end

  // lane mapping
  assign walk_rot = walk_pos_q[LANE_W-1:0];

  always_comb begin
    for (int lane = 0; lane < CH_WR_LANES; lane++) begin
      logic [SUB_BLOCK_W-1:0] sub_block;
      logic [POS_W-1:0] sub_offset;
      logic lane_in_e;
      lane_tx[lane] = walk_tx_q + TX_W'(lane);
      lane_in_e = ($signed(lane_tx[lane]) >= 0) && ($signed(lane_tx[lane]) < job_e);
      if (walk_gather_q) begin
        lane_circ[lane]  = (gather_circ_q - POS_W'(lane)) & job_n_mask;
        lane_read[lane]  = COUNT_W'(lane) < gather_count;
        lane_write[lane] = lane_read[lane];
      end else if (lane < LANES) begin
        lane_circ[lane] = walk_circ_q | POS_W'(lane);
        lane_read[lane] = !walk_share_q && !walk_fill_q && lane_in_e;
        lane_write[lane] = !walk_share_q
            && (walk_fill_q ? !lane_in_e : (!job_repeat || lane_read[lane]));
      end else begin
        lane_circ[lane]  = '0;
        lane_read[lane]  = 1'b0;
        lane_write[lane] = 1'b0;
      end
      sub_block = SUB_BLOCK_W'(lane_circ[lane] >> job_sub_shift);
      sub_offset = lane_circ[lane] & ((POS_W'(1) << job_sub_shift) - 1'b1);
      lane_target[lane] = (POS_W'(SUBBLOCK_PATTERN[SUB_BLOCK_W*sub_block+:SUB_BLOCK_W])
                           << job_sub_shift) | sub_offset;
      // DL builds drop the top address bit
      lane_target[lane] = lane_target[lane] & POS_W'(N_MAX - 1);
    end
  end

  // Wait for the fetch when a lane reads past the loaded count. A gathered
  // row needs every column up to its last one.
  assign walk_need = walk_tx_q + TX_W'(LANES);
  always_comb begin
    if (walk_gather_q) begin
      walk_hold = NEED_W'(fe_rr_llr_loaded) < gather_need_q;
    end else begin
      walk_hold = (|lane_read) && (fe_rr_llr_loaded < job_q.job.e) &&
          (walk_need > $signed(TX_W'(fe_rr_llr_loaded)));
    end
  end
  assign walk_go = (state_q == RR_RUN) && !walk_hold;

  // Bank addresses of an unaligned window of eight positions, or of a
  // gathered row, whose lane l reads bank (row + column - l) mod 8.
  always_comb begin
    for (int bank = 0; bank < BUF_BANKS; bank++) begin
      logic [LANE_W-1:0] lane;
      logic [BUF_ADDR_W-LANE_W-1:0] row;
      row = walk_pos_q[BUF_ADDR_W-1:LANE_W] + (BUF_ADDR_W - LANE_W)'(LANE_W'(bank) < walk_rot);
      if (walk_gather_q) begin
        lane = gather_rot - LANE_W'(bank);
        rr_buf_rd_addr[bank] = gather_addr[int'(lane)];
      end else begin
        lane = LANE_W'(bank) - walk_rot;
        rr_buf_rd_addr[bank] = BUF_BANK_ADDR_W'(row);
      end
      rr_buf_rd_en[bank] = walk_go && lane_read[int'(lane)];
    end
  end

  // Lane l + 8 reads the bank of lane l through port A.
  if (GATHER_WIDE) begin : g_port_a
    always_comb begin
      for (int bank = 0; bank < BUF_BANKS; bank++) begin
        logic [LANE_W-1:0] lane;
        lane = gather_rot - LANE_W'(bank);
        rr_buf_rd_a_en[bank] = walk_go && lane_read[LANES+int'(lane)];
        rr_buf_rd_a_addr[bank] = gather_addr[LANES+int'(lane)];
      end
    end
  end else begin : g_no_port_a
    assign rr_buf_rd_a_en   = '0;
    assign rr_buf_rd_a_addr = '0;
  end

  assign fill_end = job_puncture ? (walk_tx_q + TX_W'(LANES) >= 0)
                                 : (walk_circ_q == (job_n_mask & ~POS_W'(LANES - 1)));
  always_comb begin
    if (walk_share_q) begin
      walk_end = 1'b1;
    end else if (walk_gather_q) begin
      walk_end = gather_last;
    end else if (walk_fill_q) begin
      walk_end = 1'b0;
    end else begin
      walk_end = walk_tx_q + TX_W'(LANES) >= job_e;
    end
  end

  assign job_last = walk_go && walk_end;
  assign walk_read_end = walk_go && !llr_done_sent_q && (walk_share_q
      || (walk_gather_q ? gather_last : !walk_fill_q && walk_tx_q + TX_W'(LANES) >= job_e));

  // issue stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RR_IDLE;
      walk_share_q <= 1'b0;
      walk_fill_q <= 1'b0;
      walk_gather_q <= 1'b0;
      walk_acc_q <= 1'b0;
      llr_done_sent_q <= 1'b0;
      last_half_q <= 1'b0;
      last_half_valid_q <= 1'b0;
    end else begin
      case (state_q)
        RR_IDLE: begin
          if (job_load) begin
            state_q <= RR_WAIT;
          end
        end
        RR_WAIT: begin
          if (job_start) begin
            state_q <= RR_RUN;
            walk_share_q <= job_q.job.share_llr;
            walk_fill_q <= (job_q.job.bit_ilv && !job_repeat) || job_shorten;
            walk_gather_q <= job_q.job.bit_ilv && job_repeat;
            walk_acc_q <= 1'b0;
            llr_done_sent_q <= 1'b0;
            last_half_q <= start_half;
            last_half_valid_q <= 1'b1;
          end
        end
        RR_RUN: begin
          if (job_last) begin
            state_q <= RR_IDLE;
          end
          if (walk_go && job_repeat && (walk_circ_q == (job_n_mask & ~POS_W'(LANES - 1)))) begin
            walk_acc_q <= 1'b1;
          end
          if (walk_read_end) begin
            llr_done_sent_q <= 1'b1;
          end
          if (walk_go && walk_fill_q && fill_end) begin
            walk_fill_q   <= 1'b0;
            walk_gather_q <= job_q.job.bit_ilv;
          end
        end
        default: begin
          state_q <= RR_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      job_q <= ctor_rr_prep;
    end
    if (job_start) begin
      job_q.ch_half <= start_half;
    end
  end

  // walk counters
  always_ff @(posedge clk) begin
    if (job_start) begin
      walk_circ_q <= '0;
      if (job_puncture) begin
        walk_pos_q <= job_q.job.llr_base - BUF_ADDR_W'(job_fill_count);
        walk_tx_q  <= -TX_W'(job_fill_count);
      end else if (job_shorten) begin
        // A shortened job fills its tail first, so that its reads, which
        // follow the fetch, come last.
        walk_pos_q  <= job_q.job.llr_base;
        walk_circ_q <= POS_W'(job_q.job.e) & ~POS_W'(LANES - 1);
        walk_tx_q   <= {2'b00, job_q.job.e[E_W-1:LANE_W], LANE_W'(0)};
      end else begin
        walk_pos_q <= job_q.job.llr_base;
        walk_tx_q  <= '0;
      end
    end else if (walk_go && walk_fill_q && fill_end) begin
      walk_pos_q  <= job_q.job.llr_base;
      walk_tx_q   <= '0;
      walk_circ_q <= '0;
    end else if (walk_go) begin
      walk_pos_q  <= walk_pos_q + BUF_ADDR_W'(LANES);
      walk_tx_q   <= walk_tx_q + TX_W'(LANES);
      walk_circ_q <= (walk_circ_q + POS_W'(LANES)) & job_n_mask;
    end
  end

  // Gather counters, starting at the last LLR in the bottom row. A job
  // without the interleaver has no triangle, and it starts them at zero,
  // because the upper lanes' enables derive from them and would otherwise stay
  // unknown in a gate-level simulation.
  always_ff @(posedge clk) begin
    if (job_start) begin
      gather_row_q   <= job_q.job.bit_ilv ? geom.row_last : '0;
      gather_col_q   <= job_q.job.bit_ilv ? COL_W'(geom.col_last) : '0;
      gather_index_q <= job_q.job.e - 1'b1;
      gather_circ_q  <= POS_W'(job_q.job.e - 1'b1) + (job_puncture ? POS_W'(job_fill_count) : '0);
      gather_need_q  <= job_q.job.bit_ilv ? geom.first_need : '0;
    end else if (walk_go && walk_gather_q) begin
      gather_index_q <= gather_index_q - E_W'(gather_count);
      gather_circ_q  <= gather_circ_q - POS_W'(gather_count);
      if (gather_row_end) begin
        gather_row_q <= gather_row_q - 1'b1;
        gather_col_q <= COL_W'(geom.t_size) - COL_W'(gather_row_q);
        gather_need_q <= gather_need_q + ((gather_row_q == geom.row_last) ? geom.second_need_add
                                                                            : NEED_W'(gather_row_q));
      end else begin
        gather_col_q <= gather_col_q - COL_W'(gather_count);
      end
    end
  end

  // user counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_users_q <= '0;
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        logic add_user;
        logic drop_user;
        add_user  = job_start && (start_half == 1'(half));
        drop_user = seq_rr_ch_release && (seq_rr_ch_release_half == 1'(half));
        if (add_user && !drop_user) begin
          half_users_q[half] <= half_users_q[half] + 1'b1;
        end else if (drop_user && !add_user) begin
          half_users_q[half] <= half_users_q[half] - 1'b1;
        end
      end
    end
  end

  // A walk asks for the buffer's read port from its first read to its last,
  // so the fill walk of a shortened job and a reuse job leave it free.
  assign rr_fe_llr_req = (state_q == RR_RUN) && !walk_share_q && !walk_fill_q && !llr_done_sent_q;

  // job_q has no reset, and the id leaves for the read port, so it reads 0
  // while no request is raised
  assign rr_fe_llr_req_id = rr_fe_llr_req ? job_q.job.id : '0;

  // buffer span done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_fe_llr_done <= 1'b0;
    end else begin
      rr_fe_llr_done <= walk_read_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_fe_llr_done_id <= '0;
    end else if (walk_read_end) begin
      rr_fe_llr_done_id <= job_q.job.id;
    end
  end

  // read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= walk_go;
      s1_last_q  <= job_last;
    end
  end

  // half and accumulate flags, reset because the channel memory registers them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_half_q <= 1'b0;
      s1_acc_q  <= 1'b0;
    end else if (walk_go) begin
      s1_half_q <= job_q.ch_half;
      s1_acc_q  <= walk_gather_q ? gather_acc : walk_acc_q;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_go) begin
      s1_reverse_q <= walk_gather_q;
      s1_rot_q <= walk_gather_q ? gather_rot : walk_rot;
      s1_read_q <= lane_read;
      s1_write_q <= lane_write;
      s1_target_q <= lane_target;
      s1_fill_q <= (job_q.code.mode == RM_SHORTEN) ? LLR_MAX : LLR_ZERO;
    end
    if (job_last) begin
      done_prep_q <= job_q;
    end
  end

  // rotate bank data into lane order; -32 is clamped to the channel range
  always_comb begin
    for (int lane = 0; lane < CH_WR_LANES; lane++) begin
      logic [LANE_W-1:0] bank;
      logic signed [LLR_CH_W-1:0] llr;
      bank = s1_reverse_q ? s1_rot_q - LANE_W'(lane) : s1_rot_q + LANE_W'(lane);
      llr  = (lane < LANES) ? buf_rr_rd_llr[bank] : buf_rr_rd_a_llr[bank];
      if (llr == {1'b1, {(LLR_CH_W - 1) {1'b0}}}) begin
        llr = -LLR_CH_MAX;
      end
      s1_llr[lane] = s1_read_q[lane] ? LLR_W'(llr) : s1_fill_q;
    end
  end

  // The channel memory registers the lanes as it packs them into rows, so we
  // drive its write port straight from the read stage.
  assign rr_ch_wr_en   = s1_valid_q ? s1_write_q : '0;
  assign rr_ch_wr_half = s1_half_q;
  assign rr_ch_wr_acc  = s1_acc_q;
  assign rr_ch_wr_addr = s1_target_q;
  assign rr_ch_wr_llr  = s1_llr;

  // write stage, inside the channel memory
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_last_q <= 1'b0;
    end else begin
      s2_last_q <= s1_last_q;
    end
  end

  // A job is pushed in the cycle the memory stores its last write, one cycle
  // after the port, so its token is at the queue's output once the write is
  // visible.
  assign prep_push = s2_last_q;
  assign prep_pop  = rr_seq_prep_valid && seq_rr_prep_ready;

  lmt_fifo #(
    .WIDTH($bits(lmt_prep_t)),
    .DEPTH(PREP_DEPTH)
  ) u_prep_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (prep_push),
    .in_ready (prep_in_ready),
    .in_data  (done_prep_q),
    .out_valid(rr_seq_prep_valid),
    .out_ready(seq_rr_prep_ready),
    .out_data (rr_seq_prep),
    .count    (prep_count)
  );

  assign unused_prep_status = ^{prep_in_ready, prep_count};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (job_load && !prep_pop) begin
      inflight_q <= inflight_q + 1'b1;
    end else if (prep_pop && !job_load) begin
      inflight_q <= inflight_q - 1'b1;
    end
  end

endmodule
