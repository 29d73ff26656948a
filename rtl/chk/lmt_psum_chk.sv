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
  input logic [1:0][1:0] users_q,
  input logic msg_half_q,
  input logic pm_dp_commit_valid,
  input logic pm_dp_commit_fork,
  input logic [1:0][CNT_W-1:0] log_count_q,
  input logic rw_psum_msg_release,
  input logic rw_psum_msg_release_half,
  input logic rw_psum_log_rd_en,
  input logic rw_psum_log_half,
  input logic rw_psum_row_rd_en,
  input logic rw_psum_row_half
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // a half is taken only when it has no users, and released only when held
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_dp_start |-> users_q[seq_dp_msg_half] == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rw_psum_msg_release |-> users_q[rw_psum_msg_release_half] != '0);

  // decode writes only the half it holds
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_dp_commit_valid |-> users_q[msg_half_q] != '0);

  // traceback reads never meet the half being written
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_dp_commit_valid && pm_dp_commit_fork && rw_psum_log_rd_en |-> rw_psum_log_half != msg_half_q);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pm_dp_commit_valid && rw_psum_row_rd_en |-> rw_psum_row_half != msg_half_q);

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
  .users_q(users_q),
  .msg_half_q(msg_half_q),
  .pm_dp_commit_valid(pm_dp_commit_valid),
  .pm_dp_commit_fork(pm_dp_commit_fork),
  .log_count_q(log_count_q),
  .rw_psum_msg_release(rw_psum_msg_release),
  .rw_psum_msg_release_half(rw_psum_msg_release_half),
  .rw_psum_log_rd_en(rw_psum_log_rd_en),
  .rw_psum_log_half(rw_psum_log_half),
  .rw_psum_row_rd_en(rw_psum_row_rd_en),
  .rw_psum_row_half(rw_psum_row_half)
);
