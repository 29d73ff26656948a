// Channel memory write and read-port checks
module lmt_ch_mem_chk
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter int WR_LANES = LANES
) (
  input logic clk,
  input logic rst_n,
  input logic [WR_LANES-1:0] rr_ch_wr_en,
  input logic rr_ch_wr_half,
  input logic [WR_LANES-1:0][POS_W-1:0] rr_ch_wr_addr,
  input logic dp_ch_rd_valid,
  input logic dp_ch_rd_half,
  input logic rmw_valid_q,
  input logic rmw_half_q,
  input logic rmw_acc_q
);

  localparam int COL_W = $clog2(CH_ROW_LLRS);
  localparam int ROW_POS_W = POS_W - COL_W;
  localparam int SPACING = 4;
  localparam logic [POS_W-1:0] POS_MASK = POS_W'(N_MAX - 1);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // lanes of one write carry distinct positions
  for (genvar l = 0; l < WR_LANES; l++) begin : g_lane
    for (genvar m = l + 1; m < WR_LANES; m++) begin : g_other_lane
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rr_ch_wr_en[l] && rr_ch_wr_en[m]
        |-> (rr_ch_wr_addr[l] & POS_MASK) != (rr_ch_wr_addr[m] & POS_MASK));
    end
  end

  // and fall into at most two rows of the half
  logic [WR_LANES-1:0][ROW_POS_W-1:0] lane_row;
  logic rows_ok;

  always_comb begin
    rows_ok = 1'b1;
    for (int l = 0; l < WR_LANES; l++) begin
      lane_row[l] = ROW_POS_W'((rr_ch_wr_addr[l] & POS_MASK) >> COL_W);
    end
    for (int l = 0; l < WR_LANES; l++) begin
      for (int m = l + 1; m < WR_LANES; m++) begin
        for (int n = m + 1; n < WR_LANES; n++) begin
          if (rr_ch_wr_en[l] && rr_ch_wr_en[m] && rr_ch_wr_en[n] && (lane_row[l] != lane_row[m])
              && (lane_row[l] != lane_row[n]) && (lane_row[m] != lane_row[n])) begin
            rows_ok = 1'b0;
          end
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rows_ok);

  // at most two row reads per half: the decoder's pair or the combining pair
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    dp_ch_rd_valid && rmw_valid_q && rmw_acc_q |-> dp_ch_rd_half != rmw_half_q);

  // the decoder never reads a half with a write presented or in flight
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    dp_ch_rd_valid && (|rr_ch_wr_en) |-> dp_ch_rd_half != rr_ch_wr_half);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    dp_ch_rd_valid && rmw_valid_q |-> dp_ch_rd_half != rmw_half_q);

  // The combining read sits in the stage that writes, so no older write of a
  // position is ever in flight when it is read and there is no forwarding path.
  // We still check that rate recovery brings a position back no earlier than
  // four cycles later, which any deeper pipeline would rely on.
  logic [SPACING-2:0][WR_LANES-1:0] hist_en_q;
  logic [SPACING-2:0] hist_half_q;
  logic [SPACING-2:0][WR_LANES-1:0][POS_W-1:0] hist_addr_q;
  logic spacing_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_en_q   <= '0;
      hist_half_q <= '0;
      hist_addr_q <= '0;
    end else begin
      hist_en_q   <= {hist_en_q[SPACING-3:0], rr_ch_wr_en};
      hist_half_q <= {hist_half_q[SPACING-3:0], rr_ch_wr_half};
      hist_addr_q <= {hist_addr_q[SPACING-3:0], rr_ch_wr_addr};
    end
  end

  always_comb begin
    spacing_ok = 1'b1;
    for (int a = 0; a < SPACING - 1; a++) begin
      for (int l = 0; l < WR_LANES; l++) begin
        for (int m = 0; m < WR_LANES; m++) begin
          if (rr_ch_wr_en[l] && hist_en_q[a][m] && (hist_half_q[a] == rr_ch_wr_half)
              && ((hist_addr_q[a][m] & POS_MASK) == (rr_ch_wr_addr[l] & POS_MASK))) begin
            spacing_ok = 1'b0;
          end
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) spacing_ok);

endmodule

bind lmt_ch_mem lmt_ch_mem_chk #(
  .N_MAX(N_MAX),
  .WR_LANES(WR_LANES)
) u_lmt_ch_mem_chk (
  .clk(clk),
  .rst_n(rst_n),
  .rr_ch_wr_en(rr_ch_wr_en),
  .rr_ch_wr_half(rr_ch_wr_half),
  .rr_ch_wr_addr(rr_ch_wr_addr),
  .dp_ch_rd_valid(dp_ch_rd_valid),
  .dp_ch_rd_half(dp_ch_rd_half),
  .rmw_valid_q(rmw_valid_q),
  .rmw_half_q(rmw_half_q),
  .rmw_acc_q(rmw_acc_q)
);
