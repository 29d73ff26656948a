// Column table requests, user count and readers
module lmt_crc_cols_chk
  import lmt_pkg::*;
#(
  parameter int USER_W = 3
) (
  input logic clk,
  input logic rst_n,

  input logic ctor_cols_req_valid,
  input logic cols_ctor_req_ready,
  input logic [K_W-1:0] ctor_cols_k,
  input logic crc_cols_rd_en,
  input logic rw_cols_pay_rd_en,
  input logic rw_cols_release,

  input logic [USER_W-1:0] users_q,
  input logic user_add,
  input logic user_remove,
  input logic ready,
  input logic building,
  input logic table_we,
  input logic build_end,
  input logic lfsr_active_q
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam logic [USER_W-1:0] USER_MAX = '1;

  // requests held until granted, for a K of the interleaved CRC
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_cols_req_valid && !cols_ctor_req_ready |=> ctor_cols_req_valid && $stable(
      ctor_cols_k
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_cols_req_valid |-> ctor_cols_k > K_W'(CRC_MAX) && ctor_cols_k <= K_W'(K_MAX_DL));

  // a grant hands out the syndrome of a finished build
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ctor_cols_req_valid && cols_ctor_req_ready |-> ready && !lfsr_active_q);

  // user count stays within range
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    user_remove && !user_add |-> users_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    user_add && !user_remove |-> users_q != USER_MAX);

  // the table changes only without users, and only users read it
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    building |-> users_q == '0 && !rw_cols_release);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) table_we |-> building);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    crc_cols_rd_en |-> ready && users_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rw_cols_pay_rd_en |-> ready && users_q != '0);

  // the initial syndrome is final before the walk ends
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) build_end |-> !lfsr_active_q);

endmodule

bind lmt_crc_cols_ctrl lmt_crc_cols_chk #(
  .USER_W(USER_W)
) u_lmt_crc_cols_chk (
  .clk(clk),
  .rst_n(rst_n),
  .ctor_cols_req_valid(ctor_cols_req_valid),
  .cols_ctor_req_ready(cols_ctor_req_ready),
  .ctor_cols_k(ctor_cols_k),
  .crc_cols_rd_en(crc_cols_rd_en),
  .rw_cols_pay_rd_en(rw_cols_pay_rd_en),
  .rw_cols_release(rw_cols_release),
  .users_q(users_q),
  .user_add(user_add),
  .user_remove(user_remove),
  .ready(state_q == ST_READY),
  .building(state_q == ST_BUILD),
  .table_we(|bank_we),
  .build_end(build_end),
  .lfsr_active_q(lfsr_active_q)
);
