// Rate recovery checks
module lmt_rate_recovery_chk
  import lmt_pkg::*;
#(
  parameter  int N_MAX       = 1024,
  parameter  bit GATHER_WIDE = 1'b0,
  parameter  int WIDE_N_LOG  = 9,
  localparam int USER_W      = 3,
  localparam int CH_WR_LANES = GATHER_WIDE ? WIDE_LANES : LANES
) (
  input logic clk,
  input logic rst_n,

  input logic      ctor_rr_prep_valid,
  input logic      rr_ctor_prep_ready,
  input lmt_prep_t ctor_rr_prep,

  input logic [CH_WR_LANES-1:0]            rr_ch_wr_en,
  input logic [CH_WR_LANES-1:0][POS_W-1:0] rr_ch_wr_addr,

  input logic      rr_seq_prep_valid,
  input logic      seq_rr_prep_ready,
  input lmt_prep_t rr_seq_prep,

  input logic seq_rr_ch_release,
  input logic seq_rr_ch_release_half,

  input logic                   job_start,
  input logic                   job_share,
  input logic                   start_half,
  input logic [1:0][USER_W-1:0] half_users_q,
  input logic                   last_half_valid_q,
  input logic                   prep_push,
  input logic                   prep_in_ready,

  input logic             walk_gather,
  input logic             walk_go,
  input logic [  E_W-1:0] fe_rr_llr_loaded,
  input logic [     13:0] gather_need,
  input logic [LANES-1:0] rr_buf_rd_en,

  input logic [BUF_BANKS-1:0] rr_buf_rd_a_en,
  input logic                 gather_wide,
  input logic [      E_W-1:0] job_e,
  input logic [  N_LOG_W-1:0] job_n_log2
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int N_MAX_LOG = $clog2(N_MAX);

  logic [POS_W:0] prep_n;
  assign prep_n = (POS_W + 1)'(1) << ctor_rr_prep.code.n_log2;

  // prep token handshake
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_rr_prep_valid && !rr_ctor_prep_ready |=> ctor_rr_prep_valid && $stable(
      ctor_rr_prep
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rr_seq_prep_valid && !seq_rr_prep_ready |=> rr_seq_prep_valid && $stable(
      rr_seq_prep
  ));

  // accepted job shapes
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_rr_prep_valid && ctor_rr_prep.job.bit_ilv |-> ctor_rr_prep.job.llr_base == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_rr_prep_valid |-> ctor_rr_prep.code.n_log2 >= N_LOG_W'(5)
                           && ctor_rr_prep.code.n_log2 <= N_LOG_W'(N_MAX_LOG));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_rr_prep_valid |-> ctor_rr_prep.job.e != '0 && ctor_rr_prep.job.e <= E_W'(E_LIMIT));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_rr_prep_valid |-> (ctor_rr_prep.code.mode == RM_REPEAT)
                           == (ctor_rr_prep.job.e >= E_W'(prep_n)));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_rr_prep_valid |-> ctor_rr_prep.code.mode != 2'd3);

  // halves
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_start && job_share |-> last_half_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_start && !job_share |-> half_users_q[start_half] == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    job_start |-> half_users_q[start_half] != '1);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_rr_ch_release |-> half_users_q[seq_rr_ch_release_half] != '0);

  // a row is gathered only once its last column is loaded
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    walk_go && walk_gather |-> 14'(fe_rr_llr_loaded) >= gather_need);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rr_buf_rd_en != '0 |-> walk_go);

  // Port A is read only while the fetch leaves it alone, once the whole job is
  // loaded, and only at N >= 512, where sixteen lanes write two channel rows.
  // Lanes 8 to 15 then come on top of eight reads through port B.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rr_buf_rd_a_en != '0 |-> walk_go && gather_wide && rr_buf_rd_en == '1);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    gather_wide |-> walk_gather && fe_rr_llr_loaded >= job_e && job_n_log2 >= N_LOG_W'(WIDE_N_LOG));
  if (GATHER_WIDE) begin : g_wide
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rr_ch_wr_en[CH_WR_LANES-1:LANES] != '0 |-> $past(
        walk_go && gather_wide
    ));
  end else begin : g_narrow
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rr_buf_rd_a_en == '0 && !gather_wide);
  end

  // output queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) prep_push |-> prep_in_ready);

  // lanes of one write hit distinct positions
  for (genvar lane = 0; lane < CH_WR_LANES; lane++) begin : g_lane
    for (genvar other = lane + 1; other < CH_WR_LANES; other++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rr_ch_wr_en[lane] && rr_ch_wr_en[other] |-> rr_ch_wr_addr[lane] != rr_ch_wr_addr[other]);
    end
  end

endmodule

bind lmt_rate_recovery lmt_rate_recovery_chk #(
  .N_MAX      (N_MAX),
  .GATHER_WIDE(GATHER_WIDE),
  .WIDE_N_LOG (WIDE_N_LOG)
) u_lmt_rate_recovery_chk (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .ctor_rr_prep_valid    (ctor_rr_prep_valid),
  .rr_ctor_prep_ready    (rr_ctor_prep_ready),
  .ctor_rr_prep          (ctor_rr_prep),
  .rr_ch_wr_en           (rr_ch_wr_en),
  .rr_ch_wr_addr         (rr_ch_wr_addr),
  .rr_seq_prep_valid     (rr_seq_prep_valid),
  .seq_rr_prep_ready     (seq_rr_prep_ready),
  .rr_seq_prep           (rr_seq_prep),
  .seq_rr_ch_release     (seq_rr_ch_release),
  .seq_rr_ch_release_half(seq_rr_ch_release_half),
  .job_start             (job_start),
  .job_share             (job_q.job.share_llr),
  .start_half            (start_half),
  .half_users_q          (half_users_q),
  .last_half_valid_q     (last_half_valid_q),
  .prep_push             (prep_push),
  .prep_in_ready         (prep_in_ready),
  .walk_gather           (walk_gather_q),
  .walk_go               (walk_go),
  .fe_rr_llr_loaded      (fe_rr_llr_loaded),
  .gather_need           (gather_need_q),
  .rr_buf_rd_en          (rr_buf_rd_en),
  .rr_buf_rd_a_en        (rr_buf_rd_a_en),
  .gather_wide           (gather_wide),
  .job_e                 (job_q.job.e),
  .job_n_log2            (job_q.code.n_log2)
);
