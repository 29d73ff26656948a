// Partial sum, message half and slot log checks
module lmt_psum_chk
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024
) (
  input logic clk,
  input logic rst_n,
  input logic seq_dp_start,
  input logic seq_dp_msg_half,
  input logic [FLIPS_W-1:0] seq_dp_attempt,
  input logic [1:0][1:0] users_q,
  input logic msg_half_q,
  input logic pm_dp_commit_valid,
  input logic pm_dp_commit_fork,
  input logic [1:0][CNT_W-1:0] log_count_q,
  input logic rw_psum_msg_release,
  input logic rw_psum_msg_release_half,
  input logic rw_psum_log_rd_en,
  input logic rw_psum_log_half,
  input logic rw_psum_blk_rd_en,
  input logic rw_psum_blk_half,
  input logic [L_MAX-1:0] commit_slot_valid,
  input logic [POS_W-1:0] commit_first_bit,
  input logic [LEAF_LOG_W-1:0] pm_dp_commit_size_log2,
  input logic [L_MAX-1:0][$clog2(N_MAX)-1:0] store_en,
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_g_s1,
  input logic [PE_GROUPS-1:0] seq_dp_grp_valid_s1,
  input logic [PE_GROUPS-1:0][POS_W-5:0] seq_dp_grp_chunk_s1
);

  localparam int N_MAX_LOG = $clog2(N_MAX);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // a half is taken only when it has no users, and released only when held
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_dp_start && (seq_dp_attempt == '0) |-> users_q[seq_dp_msg_half] == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rw_psum_msg_release |-> users_q[rw_psum_msg_release_half] != '0);

  // decode writes only the half it holds
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_dp_commit_valid |-> users_q[msg_half_q] != '0);

  // traceback reads never meet the half being written
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_dp_commit_valid && pm_dp_commit_fork && rw_psum_log_rd_en |-> rw_psum_log_half != msg_half_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_dp_commit_valid && rw_psum_blk_rd_en |-> rw_psum_blk_half != msg_half_q);

  // No half is written while the result writer holds it: once a half is
  // released, the decode that started on it writes nothing more.
  logic [1:0] released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= '1;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (seq_dp_start && (int'(seq_dp_msg_half) == h)) begin
          released_q[h] <= 1'b0;
        end else if (rw_psum_msg_release && (int'(rw_psum_msg_release_half) == h)) begin
          released_q[h] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_dp_commit_valid |-> !released_q[msg_half_q]);

  // a retry starts again only on the half that its own job holds and has not released
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_dp_start && (seq_dp_attempt != '0)
    |-> (users_q[seq_dp_msg_half] == 2'd1) && (msg_half_q == seq_dp_msg_half) && !released_q[seq_dp_msg_half]
        && !(rw_psum_msg_release && (rw_psum_msg_release_half == seq_dp_msg_half)));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    users_q[0] <= 2'd1 && users_q[1] <= 2'd1);

  // slot log entries of one job are in decoding order
  logic [POS_W-1:0] log_last_bit_q;

  always_ff @(posedge clk) begin
    if (pm_dp_commit_valid && pm_dp_commit_fork) begin
      log_last_bit_q <= commit_first_bit;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_dp_commit_valid && pm_dp_commit_fork && log_count_q[msg_half_q] != '0
    |-> commit_first_bit > log_last_bit_q);

  // A commit stores exactly one node per valid slot: the lowest one at or above the
  // leaf's stage that the leaf completes and that is a left child. The last leaf of
  // a code below N_MAX stores above its root, where nothing reads.
  logic [N_MAX_LOG-1:0] store_expect;

  always_comb begin
    logic found;
    store_expect = '0;
    found = 1'b0;
    for (int t = 0; t < N_MAX_LOG; t++) begin
      if (!found && t >= int'(pm_dp_commit_size_log2)) begin
        if (!commit_first_bit[t]) begin
          store_expect[t] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < L_MAX; q++) begin : g_store
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      store_en[q] == ((pm_dp_commit_valid && commit_slot_valid[q]) ? store_expect : '0));
  end

  // The slots offer one word per G step, so the chunks of all groups in a step
  // differ only in their low bits, which pick the chunk within the word.
  localparam int LANE_SEL_W = $clog2(PE_GROUPS);

  for (genvar g = 1; g < PE_GROUPS; g++) begin : g_word
    for (genvar h = 0; h < g; h++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        seq_dp_step_valid_s1 && seq_dp_step_g_s1 && seq_dp_grp_valid_s1[g] && seq_dp_grp_valid_s1[h]
        |-> (seq_dp_grp_chunk_s1[g] >> LANE_SEL_W) == (seq_dp_grp_chunk_s1[h] >> LANE_SEL_W));
    end
  end

  // the slot log holds at most one entry per bit
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_dp_commit_valid && pm_dp_commit_fork |-> log_count_q[msg_half_q] < CNT_W'(N_MAX));

endmodule

bind lmt_psum lmt_psum_chk #(
  .N_MAX(N_MAX)
) u_lmt_psum_chk (
  .clk(clk),
  .rst_n(rst_n),
  .seq_dp_start(seq_dp_start),
  .seq_dp_msg_half(seq_dp_prep.msg_half),
  .seq_dp_attempt(seq_dp_attempt),
  .users_q(u_log.users_q),
  .msg_half_q(u_log.msg_half_q),
  .pm_dp_commit_valid(pm_dp_commit_valid),
  .pm_dp_commit_fork(pm_dp_commit_fork),
  .log_count_q(u_log.log_count_q),
  .rw_psum_msg_release(rw_psum_msg_release),
  .rw_psum_msg_release_half(rw_psum_msg_release_half),
  .rw_psum_log_rd_en(rw_psum_log_rd_en),
  .rw_psum_log_half(rw_psum_log_half),
  .rw_psum_blk_rd_en(rw_psum_blk_rd_en),
  .rw_psum_blk_half(rw_psum_blk_half),
  .commit_slot_valid(pm_dp_commit.slot_valid),
  .commit_first_bit(pm_dp_commit.first_bit),
  .pm_dp_commit_size_log2(pm_dp_commit_size_log2),
  .store_en(store_en),
  .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
  .seq_dp_step_g_s1(seq_dp_step_g_s1),
  .seq_dp_grp_valid_s1(seq_dp_grp_valid_s1),
  .seq_dp_grp_chunk_s1(seq_dp_grp_chunk_s1)
);
