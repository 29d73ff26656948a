// Code construction
//
// Each job token gets its mother code length and rate-matching mode, which go
// to rate recovery at once, then its tables are built into one half of the
// double-buffered table store: the information walk and the CRC columns run
// together, then the scan writes the frozen map, its all-frozen word summary
// and the payload-bit map. A job whose code and CRC match the
// previous job's shares that job's half. Every half keeps a count of the jobs
// that use it and is rebuilt only once the count is back to zero.
module lmt_code_ctor
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024
) (
  input logic clk,
  input logic rst_n,

  // job tokens
  input logic fe_ctor_job_valid,
  output logic ctor_fe_job_ready,
  input lmt_job_t fe_ctor_job,

  // prepared code to rate recovery and to the schedule builder
  output logic ctor_rr_prep_valid,
  input logic rr_ctor_prep_ready,
  output lmt_prep_t ctor_rr_prep,
  output logic ctor_seq_prep_valid,
  input logic seq_ctor_prep_ready,
  output lmt_prep_t ctor_seq_prep,

  // frozen map, 64 positions a word, 1 = frozen
  input logic seq_ctor_frz_rd_en,
  input logic seq_ctor_frz_half,
  input logic [N_LOG_W-1:0] seq_ctor_frz_addr,
  output logic [63:0] ctor_seq_frz_data,
  output logic [1:0][N_MAX/64-1:0] ctor_seq_frz_full,

  // syndrome columns, eight consecutive information bits a read
  input logic crc_ctor_col_rd_en,
  input logic crc_ctor_col_half,
  input logic [K_W-1:0] crc_ctor_col_addr,
  output lmt_crc_col_t [LANES-1:0] ctor_crc_col,

  // payload-bit map, eight consecutive payload bits a read
  input logic rw_ctor_map_rd_en,
  input logic rw_ctor_map_half,
  input logic [K_W-1:0] rw_ctor_map_addr,
  output logic [LANES-1:0][POS_W-1:0] ctor_rw_map_pos,

  // table half released by the last reader of a job
  input logic rw_ctor_tbl_release,
  input logic rw_ctor_tbl_release_half
);

  localparam int FRZ_WORDS = N_MAX / 64;
  localparam int FRZ_ADDR_W = $clog2(FRZ_WORDS);
  localparam int BANK_DEPTH = N_MAX / LANES;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int COL_W = $bits(lmt_crc_col_t);
  localparam int USER_W = 3;
  localparam logic [USER_W-1:0] USER_MAX = '1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PARAM,
    ST_WAIT,
    ST_BUILD,
    ST_EMIT
  } state_e;

  state_e state_q;
  lmt_job_t job_q;
  lmt_prep_t prep_q;
  logic rr_pend_q;
  logic seq_pend_q;
  logic [1:0][USER_W-1:0] users_q;
  logic [1:0] user_add;
  logic [1:0] user_remove;
  logic last_half_q;
  logic build_half_q;
  logic prev_valid_q;
  logic [K_W-1:0] prev_k_q;
  logic [E_W-1:0] prev_e_q;
  lmt_crc_e prev_crc_q;
  logic prev_ilv_q;
  logic [CRC_MAX-1:0] prev_init_q;
  logic walk_done_q;
  logic scan_busy_q;
  logic scan_done_q;

  logic build_start;
  logic scan_start;
  logic build_end;
  logic reuse_match;
  logic reuse;
  lmt_code_t code_new;

  logic walk_done;
  logic [N_MAX-1:0] info_map;
  logic scan_done;
  logic cols_done;
  logic [CRC_MAX-1:0] cols_init;
  logic [3:0] scan_cap;
  logic [K_W-1:0] scan_slot;
  logic [LANES-1:0] scan_pos_valid;
  logic [LANES-1:0][POS_W-1:0] scan_pos;
  logic scan_frz_we;
  logic [FRZ_ADDR_W-1:0] scan_frz_addr;
  logic [63:0] scan_frz_data;
  logic [LANES-1:0] col_valid;
  logic [LANES-1:0][K_W-1:0] col_slot;
  lmt_crc_col_t [LANES-1:0] col_data;
  logic [LANES-1:0][K_W-1:0] pay_index;
  logic [K_W-1:0] pay_count;

  // code parameters
  logic [CNT_W-1:0] code_prefix;

  lmt_code_params #(
    .N_MAX(N_MAX)
  ) u_params (
    .job_k(job_q.k),
    .job_e(job_q.e),
    .code_n_log2(code_new.n_log2),
    .code_mode(code_new.mode),
    .code_fill(code_new.fill),
    .code_prefix(code_prefix)
  );

  always_comb begin
    unique case (job_q.crc)
      CRC_6:   code_new.a_len = job_q.k - K_W'(6);
      CRC_11:  code_new.a_len = job_q.k - K_W'(11);
      default: code_new.a_len = job_q.k - K_W'(24);
    endcase
    code_new.crc_init = '0;
    code_new.crc_mask = job_q.crc_ilv ? CRC_MAX'(job_q.rnti) : '0;
  end

  // reuse of the previous job's half
  assign reuse_match = prev_valid_q && (job_q.k == prev_k_q) && (job_q.e == prev_e_q)
      && (job_q.crc == prev_crc_q) && (job_q.crc_ilv == prev_ilv_q);
  assign reuse = (state_q == ST_PARAM) && reuse_match && (users_q[last_half_q] != USER_MAX);

  // control
  assign build_start = (state_q == ST_WAIT) && (users_q[build_half_q] == '0);
  assign scan_start = (state_q == ST_BUILD) && walk_done_q && !scan_busy_q && !scan_done_q;
  assign build_end = (state_q == ST_BUILD) && scan_done_q && cols_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (fe_ctor_job_valid) begin
            state_q <= ST_PARAM;
          end
        end
        ST_PARAM: begin
          if (reuse) begin
            state_q <= ST_EMIT;
          end else if (!reuse_match) begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (build_start) begin
            state_q <= ST_BUILD;
          end
        end
        ST_BUILD: begin
          if (build_end) begin
            state_q <= ST_EMIT;
          end
        end
        default: begin
          if (!rr_pend_q && !seq_pend_q) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign ctor_fe_job_ready = state_q == ST_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
    end else if (fe_ctor_job_valid && ctor_fe_job_ready) begin
      job_q <= fe_ctor_job;
    end
  end

  // build sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_done_q  <= 1'b0;
      scan_busy_q  <= 1'b0;
      scan_done_q  <= 1'b0;
      build_half_q <= 1'b0;
    end else begin
      if (state_q == ST_PARAM) begin
        build_half_q <= !last_half_q;
      end
      if (build_start) begin
        walk_done_q <= 1'b0;
        scan_busy_q <= 1'b0;
        scan_done_q <= 1'b0;
      end else begin
        if (walk_done) begin
          walk_done_q <= 1'b1;
        end
        if (scan_start) begin
          scan_busy_q <= 1'b1;
        end
        if (scan_done) begin
          scan_busy_q <= 1'b0;
          scan_done_q <= 1'b1;
        end
      end
    end
  end

  // previous job, for reuse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_k_q <= '0;
      prev_e_q <= '0;
      prev_crc_q <= CRC_6;
      prev_ilv_q <= 1'b0;
      prev_init_q <= '0;
      last_half_q <= 1'b0;
    end else if (build_end) begin
      prev_valid_q <= 1'b1;
      prev_k_q <= job_q.k;
      prev_e_q <= job_q.e;
      prev_crc_q <= job_q.crc;
      prev_ilv_q <= job_q.crc_ilv;
      prev_init_q <= cols_init;
      last_half_q <= build_half_q;
    end
  end

  // Prepared tokens. Rate recovery needs only N and the mode, so it gets its
  // token as soon as the parameters are known; its CRC start value is not
  // valid. The sequencer's token follows once the tables are built.
  lmt_prep_t prep_param;
  lmt_prep_t rr_prep_q;
  logic leave_param;

  assign leave_param = (state_q == ST_PARAM) && (reuse || !reuse_match);

  always_comb begin
    prep_param = '0;
    prep_param.job = job_q;
    prep_param.code = code_new;
    prep_param.code.crc_init = prev_init_q;
    prep_param.tbl_half = reuse ? last_half_q : !last_half_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_q <= '0;
    end else if (state_q == ST_PARAM) begin
      prep_q <= prep_param;
    end else if (build_end) begin
      prep_q.code.crc_init <= cols_init;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_prep_q <= '0;
    end else if (leave_param) begin
      rr_prep_q <= prep_param;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_pend_q  <= 1'b0;
      seq_pend_q <= 1'b0;
    end else begin
      if (leave_param) begin
        rr_pend_q <= 1'b1;
      end else if (rr_ctor_prep_ready) begin
        rr_pend_q <= 1'b0;
      end
      if (reuse || build_end) begin
        seq_pend_q <= 1'b1;
      end else if (seq_ctor_prep_ready) begin
        seq_pend_q <= 1'b0;
      end
    end
  end

  assign ctor_rr_prep_valid = rr_pend_q;
  assign ctor_rr_prep = rr_prep_q;
  assign ctor_seq_prep_valid = seq_pend_q;
  assign ctor_seq_prep = prep_q;

  // users per half
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      user_add[h] = (reuse && (last_half_q == 1'(h))) || (build_end && (build_half_q == 1'(h)));
      user_remove[h] = rw_ctor_tbl_release && (rw_ctor_tbl_release_half == 1'(h));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      users_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (user_add[h] != user_remove[h]) begin
          users_q[h] <= user_add[h] ? users_q[h] + USER_W'(1) : users_q[h] - USER_W'(1);
        end
      end
    end
  end

  // information walk and scan
  lmt_info_walk #(
    .N_MAX(N_MAX)
  ) u_walk (
    .clk(clk),
    .rst_n(rst_n),
    .ctor_walk_start(build_start),
    .ctor_walk_n_log2(prep_q.code.n_log2),
    .ctor_walk_mode(prep_q.code.mode),
    .ctor_walk_fill(prep_q.code.fill),
    .ctor_walk_prefix(code_prefix),
    .ctor_walk_k(job_q.k),
    .walk_ctor_done(walk_done),
    .walk_scan_info(info_map)
  );

  lmt_info_scan #(
    .N_MAX(N_MAX)
  ) u_scan (
    .clk(clk),
    .rst_n(rst_n),
    .ctor_scan_start(scan_start),
    .ctor_scan_n_log2(prep_q.code.n_log2),
    .scan_ctor_done(scan_done),
    .walk_scan_info(info_map),
    .scan_ctor_frz_we(scan_frz_we),
    .scan_ctor_frz_addr(scan_frz_addr),
    .scan_ctor_frz_data(scan_frz_data),
    .ctor_scan_cap(scan_cap),
    .scan_ctor_slot(scan_slot),
    .scan_ctor_pos_valid(scan_pos_valid),
    .scan_ctor_pos(scan_pos)
  );

  // CRC columns
  lmt_crc_cols u_cols (
    .clk(clk),
    .rst_n(rst_n),
    .ctor_cols_start(build_start),
    .ctor_cols_k(job_q.k),
    .ctor_cols_crc(job_q.crc),
    .ctor_cols_ilv(job_q.crc_ilv),
    .cols_ctor_done(cols_done),
    .cols_ctor_init(cols_init),
    .cols_ctor_col_valid(col_valid),
    .cols_ctor_col_slot(col_slot),
    .cols_ctor_col(col_data),
    .ctor_cols_pay_slot(scan_slot),
    .cols_ctor_pay(pay_index),
    .cols_ctor_pay_count(pay_count)
  );

  // Interleaved payload bits land in banks by payload index, so the scan
  // stops at the first lane whose bank an earlier lane already writes. While
  // the interleaver walk still runs, the scan also stays behind its slots.
  always_comb begin
    logic [K_W-1:0] ahead;
    ahead = pay_count - scan_slot;
    scan_cap = 4'd8;
    if (job_q.crc_ilv) begin
      for (int l = LANES - 1; l > 0; l--) begin
        for (int j = 0; j < l; j++) begin
          if (pay_index[j][2:0] == pay_index[l][2:0]) begin
            scan_cap = 4'(l);
          end
        end
      end
      if (!cols_done && (ahead < K_W'(scan_cap))) begin
        scan_cap = 4'(ahead);
      end
    end
  end

  // table writes, decoded per bank
  logic [LANES-1:0][K_W-1:0] map_index;
  logic [LANES-1:0] col_bank_we;
  logic [LANES-1:0][BANK_ADDR_W-1:0] col_bank_addr;
  lmt_crc_col_t [LANES-1:0] col_bank_data;
  logic [LANES-1:0] map_bank_we;
  logic [LANES-1:0][BANK_ADDR_W-1:0] map_bank_addr;
  logic [LANES-1:0][POS_W-1:0] map_bank_data;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      map_index[l] = job_q.crc_ilv ? pay_index[l] : scan_slot + K_W'(l);
    end
    for (int b = 0; b < LANES; b++) begin
      col_bank_we[b]   = 1'b0;
      col_bank_addr[b] = '0;
      col_bank_data[b] = '0;
      map_bank_we[b]   = 1'b0;
      map_bank_addr[b] = '0;
      map_bank_data[b] = '0;
      for (int l = 0; l < LANES; l++) begin
        if (col_valid[l] && (col_slot[l][2:0] == 3'(b))) begin
          col_bank_we[b]   = 1'b1;
          col_bank_addr[b] = col_bank_addr[b] | BANK_ADDR_W'(col_slot[l] >> 3);
          col_bank_data[b] = col_bank_data[b] | col_data[l];
        end
        if (scan_pos_valid[l] && (map_index[l][2:0] == 3'(b))) begin
          map_bank_we[b]   = 1'b1;
          map_bank_addr[b] = map_bank_addr[b] | BANK_ADDR_W'(map_index[l] >> 3);
          map_bank_data[b] = map_bank_data[b] | scan_pos[l];
        end
      end
    end
  end

  // The map write is registered to keep the payload-index lookup, the scan and the bank
  // decode out of the RAM's address path. The last write lands in the cycle that build_end
  // can first assert, so a half is complete before any reader holds it.
  logic [LANES-1:0] map_wr_we_q;
  logic map_wr_half_q;
  logic [LANES-1:0][BANK_ADDR_W-1:0] map_wr_addr_q;
  logic [LANES-1:0][POS_W-1:0] map_wr_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_wr_we_q <= '0;
    end else begin
      map_wr_we_q <= (state_q == ST_BUILD) ? map_bank_we : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (|map_bank_we) begin
      map_wr_half_q <= build_half_q;
      map_wr_addr_q <= map_bank_addr;
      map_wr_data_q <= map_bank_data;
    end
  end

  // frozen map halves
  logic [1:0][63:0] frz_rdata;
  logic frz_half_q;

  for (genvar h = 0; h < 2; h++) begin : g_frz
    logic we;
    logic rd;
    assign we = scan_frz_we && (build_half_q == 1'(h));
    assign rd = seq_ctor_frz_rd_en && (seq_ctor_frz_half == 1'(h));

    lmt_ram_1p #(
      .DEPTH(FRZ_WORDS),
      .WIDTH(64)
    ) u_ram (
      .clk(clk),
      .req(we || rd),
      .we(we),
      .addr(we ? scan_frz_addr : seq_ctor_frz_addr[FRZ_ADDR_W-1:0]),
      .wmask('1),
      .wdata(scan_frz_data),
      .rdata(frz_rdata[h])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frz_half_q <= 1'b0;
    end else if (seq_ctor_frz_rd_en) begin
      frz_half_q <= seq_ctor_frz_half;
    end
  end

  assign ctor_seq_frz_data = frz_rdata[frz_half_q];

  // all-frozen summary per word, for rate-0 leaves of 64 bits and more
  logic [1:0][FRZ_WORDS-1:0] frz_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frz_full_q <= '0;
    end else if (scan_frz_we) begin
      frz_full_q[build_half_q][scan_frz_addr] <= &scan_frz_data;
    end
  end

  assign ctor_seq_frz_full = frz_full_q;

  // upper address bits are zero below N_MAX = 1024
  logic unused_frz_addr;
  assign unused_frz_addr = ^seq_ctor_frz_addr;

  // column and map banks; a read of eight from slot a takes bank b at (a + (b - a) mod 8) / 8
  logic [1:0][LANES-1:0][COL_W-1:0] col_rdata;
  logic [1:0][LANES-1:0][POS_W-1:0] map_rdata;
  logic col_half_q;
  logic [2:0] col_rot_q;
  logic map_half_q;
  logic [2:0] map_rot_q;

  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar b = 0; b < LANES; b++) begin : g_bank
      logic col_we;
      logic col_rd;
      logic [2:0] col_rd_skew;
      logic [K_W-1:0] col_rd_slot;
      logic map_we;
      logic map_rd;
      logic [2:0] map_rd_skew;
      logic [K_W-1:0] map_rd_slot;

      assign col_we = col_bank_we[b] && (build_half_q == 1'(h)) && (state_q == ST_BUILD);
      assign col_rd = crc_ctor_col_rd_en && (crc_ctor_col_half == 1'(h));
      assign col_rd_skew = 3'(b) - crc_ctor_col_addr[2:0];
      assign col_rd_slot = crc_ctor_col_addr + K_W'(col_rd_skew);
      assign map_we = map_wr_we_q[b] && (map_wr_half_q == 1'(h));
      assign map_rd = rw_ctor_map_rd_en && (rw_ctor_map_half == 1'(h));
      assign map_rd_skew = 3'(b) - rw_ctor_map_addr[2:0];
      assign map_rd_slot = rw_ctor_map_addr + K_W'(map_rd_skew);

      lmt_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(COL_W)
      ) u_col_ram (
        .clk(clk),
        .req(col_we || col_rd),
        .we(col_we),
        .addr(col_we ? col_bank_addr[b] : BANK_ADDR_W'(col_rd_slot >> 3)),
        .wmask('1),
        .wdata(col_bank_data[b]),
        .rdata(col_rdata[h][b])
      );

      lmt_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(POS_W)
      ) u_map_ram (
        .clk(clk),
        .req(map_we || map_rd),
        .we(map_we),
        .addr(map_we ? map_wr_addr_q[b] : BANK_ADDR_W'(map_rd_slot >> 3)),
        .wmask('1),
        .wdata(map_wr_data_q[b]),
        .rdata(map_rdata[h][b])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_half_q <= 1'b0;
      col_rot_q  <= '0;
    end else if (crc_ctor_col_rd_en) begin
      col_half_q <= crc_ctor_col_half;
      col_rot_q  <= crc_ctor_col_addr[2:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_half_q <= 1'b0;
      map_rot_q  <= '0;
    end else if (rw_ctor_map_rd_en) begin
      map_half_q <= rw_ctor_map_half;
      map_rot_q  <= rw_ctor_map_addr[2:0];
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ctor_crc_col[l] = col_rdata[col_half_q][3'(col_rot_q+3'(l))];
      ctor_rw_map_pos[l] = map_rdata[map_half_q][3'(map_rot_q+3'(l))];
    end
  end

endmodule
