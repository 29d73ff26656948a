// Code construction
//
// Each job token gets its mother code length and rate-matching mode, which go
// to rate recovery at once, then the information walk and the scan build its
// frozen map and all-frozen word summary into one half of a double-buffered
// store. A job whose code and CRC match the previous job's shares that job's
// half. Every half keeps a count of the jobs that use it and is rebuilt only
// once the count is back to zero. With the interleaved CRC every job also
// requests the column table of its K while its half is built, and its
// sequencer token carries the initial syndrome of the grant.
module lmt_code_ctor
  import lmt_pkg::*;
#(
  parameter int N_MAX   = 1024,
  parameter bit CRC_ILV = 1'b0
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

  // frozen map read by the result writer
  input logic rw_ctor_frz_rd_en,
  input logic rw_ctor_frz_half,
  input logic [N_LOG_W-1:0] rw_ctor_frz_addr,
  output logic [63:0] ctor_rw_frz_data,

  // column table of the job's K
  output logic ctor_cols_req_valid,
  input logic cols_ctor_req_ready,
  output logic [K_W-1:0] ctor_cols_k,
  input logic [CRC_MAX-1:0] cols_ctor_init,

  // table half released by the last reader of a job
  input logic rw_ctor_tbl_release,
  input logic rw_ctor_tbl_release_half
);

  localparam int FRZ_WORDS = N_MAX / 64;
  localparam int FRZ_ADDR_W = $clog2(FRZ_WORDS);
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
  logic scan_frz_we;
  logic [FRZ_ADDR_W-1:0] scan_frz_addr;
  logic [63:0] scan_frz_data;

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
    code_new.crc_mask = CRC_ILV ? CRC_MAX'(job_q.rnti) : '0;
  end

  // reuse of the previous job's half
  assign reuse_match = prev_valid_q && (job_q.k == prev_k_q) && (job_q.e == prev_e_q)
      && (job_q.crc == prev_crc_q);
  assign reuse = (state_q == ST_PARAM) && reuse_match && (users_q[last_half_q] != USER_MAX);

  // control
  assign build_start = (state_q == ST_WAIT) && (users_q[build_half_q] == '0);
  assign scan_start = (state_q == ST_BUILD) && walk_done_q && !scan_busy_q && !scan_done_q;
  assign build_end = (state_q == ST_BUILD) && scan_done_q;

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
      last_half_q <= 1'b0;
    end else if (build_end) begin
      prev_valid_q <= 1'b1;
      prev_k_q <= job_q.k;
      prev_e_q <= job_q.e;
      prev_crc_q <= job_q.crc;
      last_half_q <= build_half_q;
    end
  end

  // Column table request, raised with the job's parameters and held until
  // granted. A K change waits there for the last user of the old table.
  logic cols_pend_q;
  logic cols_held_q;
  logic cols_grant;

  assign cols_grant = cols_pend_q && cols_ctor_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cols_pend_q <= 1'b0;
      cols_held_q <= !CRC_ILV;
    end else if (fe_ctor_job_valid && ctor_fe_job_ready) begin
      cols_pend_q <= CRC_ILV;
      cols_held_q <= !CRC_ILV;
    end else if (cols_grant) begin
      cols_pend_q <= 1'b0;
      cols_held_q <= 1'b1;
    end
  end

  assign ctor_cols_req_valid = cols_pend_q;
  assign ctor_cols_k = job_q.k;

  // Prepared tokens. Rate recovery needs only N and the mode, so it gets its
  // token as soon as the parameters are known; its CRC start value is not
  // valid. The sequencer's token follows once the frozen map is built and the
  // column table granted.
  lmt_prep_t prep_param;
  lmt_prep_t rr_prep_q;
  logic leave_param;

  assign leave_param = (state_q == ST_PARAM) && (reuse || !reuse_match);

  always_comb begin
    prep_param = '0;
    prep_param.job = job_q;
    prep_param.code = code_new;
    prep_param.tbl_half = reuse ? last_half_q : !last_half_q;
  end

  // a grant can come in the parameter cycle, so its syndrome is written last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_q <= '0;
    end else begin
      if (state_q == ST_PARAM) begin
        prep_q <= prep_param;
      end
      if (cols_grant) begin
        prep_q.code.crc_init <= cols_ctor_init;
      end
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
      end else if (ctor_seq_prep_valid && seq_ctor_prep_ready) begin
        seq_pend_q <= 1'b0;
      end
    end
  end

  assign ctor_rr_prep_valid = rr_pend_q;
  assign ctor_rr_prep = rr_prep_q;
  assign ctor_seq_prep_valid = seq_pend_q && cols_held_q;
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
    .scan_ctor_frz_data(scan_frz_data)
  );

  // Frozen map halves, one copy for the sequencer and one for the result
  // writer, so that both can read any half in the same cycle. Both copies
  // are written by the scan.
  logic [1:0][63:0] frz_seq_rdata;
  logic [1:0][63:0] frz_rw_rdata;
  logic frz_seq_half_q;
  logic frz_rw_half_q;

  for (genvar h = 0; h < 2; h++) begin : g_frz
    logic we;
    logic seq_rd;
    logic rw_rd;
    assign we = scan_frz_we && (build_half_q == 1'(h));
    assign seq_rd = seq_ctor_frz_rd_en && (seq_ctor_frz_half == 1'(h));
    assign rw_rd = rw_ctor_frz_rd_en && (rw_ctor_frz_half == 1'(h));

    lmt_ram_1p #(
      .DEPTH(FRZ_WORDS),
      .WIDTH(64)
    ) u_seq_ram (
      .clk(clk),
      .req(we || seq_rd),
      .we(we),
      .addr(we ? scan_frz_addr : seq_ctor_frz_addr[FRZ_ADDR_W-1:0]),
      .wmask('1),
      .wdata(scan_frz_data),
      .rdata(frz_seq_rdata[h])
    );

    lmt_ram_1p #(
      .DEPTH(FRZ_WORDS),
      .WIDTH(64)
    ) u_rw_ram (
      .clk(clk),
      .req(we || rw_rd),
      .we(we),
      .addr(we ? scan_frz_addr : rw_ctor_frz_addr[FRZ_ADDR_W-1:0]),
      .wmask('1),
      .wdata(scan_frz_data),
      .rdata(frz_rw_rdata[h])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frz_seq_half_q <= 1'b0;
    end else if (seq_ctor_frz_rd_en) begin
      frz_seq_half_q <= seq_ctor_frz_half;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frz_rw_half_q <= 1'b0;
    end else if (rw_ctor_frz_rd_en) begin
      frz_rw_half_q <= rw_ctor_frz_half;
    end
  end

  assign ctor_seq_frz_data = frz_seq_rdata[frz_seq_half_q];
  assign ctor_rw_frz_data  = frz_rw_rdata[frz_rw_half_q];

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
  assign unused_frz_addr = ^{seq_ctor_frz_addr, rw_ctor_frz_addr};

endmodule
