// Code construction handshakes and table-half user counts
module lmt_code_ctor_chk
  import lmt_pkg::*;
#(
  parameter int USER_W = 3
) (
  input logic clk,
  input logic rst_n,

  input logic fe_ctor_job_valid,
  input logic ctor_fe_job_ready,
  input lmt_job_t fe_ctor_job,
  input logic ctor_rr_prep_valid,
  input logic rr_ctor_prep_ready,
  input lmt_prep_t ctor_rr_prep,
  input logic ctor_seq_prep_valid,
  input logic seq_ctor_prep_ready,
  input lmt_prep_t ctor_seq_prep,

  input logic seq_ctor_frz_rd_en,
  input logic seq_ctor_frz_half,
  input logic crc_ctor_col_rd_en,
  input logic crc_ctor_col_half,
  input logic rw_ctor_map_rd_en,
  input logic rw_ctor_map_half,

  input logic [1:0][USER_W-1:0] users_q,
  input logic [1:0] user_add,
  input logic [1:0] user_remove,
  input logic building,
  input logic build_half_q,
  input logic table_we
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam logic [USER_W-1:0] USER_MAX = '1;

  // job tokens held until taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fe_ctor_job_valid && !ctor_fe_job_ready |=> fe_ctor_job_valid && $stable(
      fe_ctor_job
  ));

  // the interleaved CRC is CRC-24C with at most 164 bits
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fe_ctor_job_valid && fe_ctor_job.crc_ilv |-> fe_ctor_job.crc == CRC_24 && fe_ctor_job.k <= K_W'(164));

  // prepared tokens held until taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_rr_prep_valid && !rr_ctor_prep_ready |=> ctor_rr_prep_valid && $stable(
      ctor_rr_prep
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_seq_prep_valid && !seq_ctor_prep_ready |=> ctor_seq_prep_valid && $stable(
      ctor_seq_prep
  ));

  // user counts stay within range
  for (genvar h = 0; h < 2; h++) begin : g_half
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      user_remove[h] && !user_add[h] |-> users_q[h] != '0);
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      user_add[h] && !user_remove[h] |-> users_q[h] != USER_MAX);

    // readers only touch halves that they hold
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_ctor_frz_rd_en && seq_ctor_frz_half == 1'(h) |-> users_q[h] != '0);
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      crc_ctor_col_rd_en && crc_ctor_col_half == 1'(h) |-> users_q[h] != '0);
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rw_ctor_map_rd_en && rw_ctor_map_half == 1'(h) |-> users_q[h] != '0);
  end

  // tables are written only while building a half without users
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    table_we |-> building && users_q[build_half_q] == '0);

endmodule

bind lmt_code_ctor lmt_code_ctor_chk #(
  .USER_W(USER_W)
) u_lmt_code_ctor_chk (
  .clk(clk),
  .rst_n(rst_n),
  .fe_ctor_job_valid(fe_ctor_job_valid),
  .ctor_fe_job_ready(ctor_fe_job_ready),
  .fe_ctor_job(fe_ctor_job),
  .ctor_rr_prep_valid(ctor_rr_prep_valid),
  .rr_ctor_prep_ready(rr_ctor_prep_ready),
  .ctor_rr_prep(ctor_rr_prep),
  .ctor_seq_prep_valid(ctor_seq_prep_valid),
  .seq_ctor_prep_ready(seq_ctor_prep_ready),
  .ctor_seq_prep(ctor_seq_prep),
  .seq_ctor_frz_rd_en(seq_ctor_frz_rd_en),
  .seq_ctor_frz_half(seq_ctor_frz_half),
  .crc_ctor_col_rd_en(crc_ctor_col_rd_en),
  .crc_ctor_col_half(crc_ctor_col_half),
  .rw_ctor_map_rd_en(rw_ctor_map_rd_en),
  .rw_ctor_map_half(rw_ctor_map_half),
  .users_q(users_q),
  .user_add(user_add),
  .user_remove(user_remove),
  .building(state_q == ST_BUILD),
  .build_half_q(build_half_q),
  .table_we(scan_frz_we || (|col_bank_we) || (|map_bank_we) || (|map_wr_we_q))
);
