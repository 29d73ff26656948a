// Code construction handshakes, column table requests and table-half user counts
module lmt_code_ctor_chk
  import lmt_pkg::*;
#(
  parameter int USER_W  = 3,
  parameter bit CRC_ILV = 1'b0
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
  input logic rw_ctor_frz_rd_en,
  input logic rw_ctor_frz_half,
  input logic ctor_cols_req_valid,
  input logic cols_ctor_req_ready,
  input logic [K_W-1:0] ctor_cols_k,
  input logic [K_W-1:0] job_k,
  input logic cols_held_q,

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

  // the interleaved CRC is CRC-24C with at most 164 bits, on every job of the variant that has it
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fe_ctor_job_valid |-> fe_ctor_job.crc_ilv == CRC_ILV);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fe_ctor_job_valid && fe_ctor_job.crc_ilv |-> fe_ctor_job.crc == CRC_24 && fe_ctor_job.k <= K_W'(K_MAX_DL));

  // one column table request per job, for its K, held until granted
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_cols_req_valid |-> !cols_held_q && ctor_cols_k == job_k);

  // no table request in the variant without the interleaved CRC
  if (!CRC_ILV) begin : g_no_cols
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !ctor_cols_req_valid);
  end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_cols_req_valid && !cols_ctor_req_ready |=> ctor_cols_req_valid && $stable(
      ctor_cols_k
  ));

  // the sequencer's token carries a granted table, or no initial syndrome without one
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_seq_prep_valid |-> cols_held_q && !ctor_cols_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_seq_prep_valid && !CRC_ILV |-> ctor_seq_prep.code.crc_init == '0);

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
      rw_ctor_frz_rd_en && rw_ctor_frz_half == 1'(h) |-> users_q[h] != '0);
  end

  // the frozen map is written only while building a half without users
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    table_we |-> building && users_q[build_half_q] == '0);

endmodule

bind lmt_code_ctor lmt_code_ctor_chk #(
  .USER_W (USER_W),
  .CRC_ILV(CRC_ILV)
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
  .rw_ctor_frz_rd_en(rw_ctor_frz_rd_en),
  .rw_ctor_frz_half(rw_ctor_frz_half),
  .ctor_cols_req_valid(ctor_cols_req_valid),
  .cols_ctor_req_ready(cols_ctor_req_ready),
  .ctor_cols_k(ctor_cols_k),
  .job_k(job_q.k),
  .cols_held_q(cols_held_q),
  .users_q(users_q),
  .user_add(user_add),
  .user_remove(user_remove),
  .building(state_q == ST_BUILD),
  .build_half_q(build_half_q),
  .table_we(scan_frz_we)
);
