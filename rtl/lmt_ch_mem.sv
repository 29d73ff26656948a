// Channel memory
//
// Two halves of N_MAX channel LLRs in flip-flops, in rows of 64 LLRs. Rate
// recovery writes WR_LANES lanes a cycle (eight, or sixteen in lmt_ul) that
// fall into at most two rows: we pack the lanes into those rows in one
// registered stage and then read, combine and write the rows back in the next,
// so a write is visible two cycles after it is presented. Every half has two
// row-read ports, shared by the decoder and the combining read of that half.
// The packing sits in lmt_ch_pack, and the rows are cut into eight slices of
// eight columns (lmt_ch_slice), each with its own read multiplexers and adders,
// so this module only wires them together.
module lmt_ch_mem
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter int WR_LANES = LANES,
  localparam int ROWS = (N_MAX / CH_ROW_LLRS < 1) ? 1 : N_MAX / CH_ROW_LLRS,
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
  input logic clk,
  input logic rst_n,

  // rate recovery write: distinct positions, at most two rows a cycle
  input logic [WR_LANES-1:0] rr_ch_wr_en,
  input logic rr_ch_wr_half,
  input logic rr_ch_wr_acc,
  input logic [WR_LANES-1:0][POS_W-1:0] rr_ch_wr_addr,
  input logic signed [WR_LANES-1:0][LLR_W-1:0] rr_ch_wr_llr,
  // high while any write is still in the memory's pipeline
  output logic ch_rr_wr_busy,

  // decoder reads: two rows of one half, combinational
  input logic dp_ch_rd_valid,
  input logic dp_ch_rd_half,
  input logic [ROW_W-1:0] dp_ch_rd_row_a,
  input logic [ROW_W-1:0] dp_ch_rd_row_b,
  output logic signed [CH_ROW_LLRS-1:0][LLR_W-1:0] ch_dp_row_a,
  output logic signed [CH_ROW_LLRS-1:0][LLR_W-1:0] ch_dp_row_b
);

  localparam int HALVES = 2;
  localparam int ROW_PORTS = 2;
  localparam int LANE_W = $clog2(WR_LANES);
  localparam int SLICE_COLS = 8;
  localparam int SLICES = CH_ROW_LLRS / SLICE_COLS;

  // read-modify-write stage
  logic rmw_valid_q;
  logic rmw_half_q;
  logic rmw_acc_q;
  logic [ROW_PORTS-1:0][CH_ROW_LLRS-1:0] rmw_col_en_q;
  logic [ROW_PORTS-1:0][CH_ROW_LLRS-1:0][LANE_W-1:0] rmw_col_lane_q;
  logic signed [WR_LANES-1:0][LLR_W-1:0] rmw_llr_q;
  logic [HALVES-1:0][ROWS-1:0][ROW_PORTS-1:0] rmw_row_hit;
  logic [HALVES-1:0][ROW_PORTS-1:0][ROW_W-1:0] port_row;

  // the decoder's read valid only feeds the bound checker
  logic unused_rd_valid;
  assign unused_rd_valid = dp_ch_rd_valid;

  lmt_ch_pack #(
    .N_MAX(N_MAX),
    .WR_LANES(WR_LANES)
  ) u_pack (
    .clk(clk),
    .rst_n(rst_n),
    .rr_ch_wr_en(rr_ch_wr_en),
    .rr_ch_wr_half(rr_ch_wr_half),
    .rr_ch_wr_acc(rr_ch_wr_acc),
    .rr_ch_wr_addr(rr_ch_wr_addr),
    .rr_ch_wr_llr(rr_ch_wr_llr),
    .ch_rr_wr_busy(ch_rr_wr_busy),
    .dp_ch_rd_row_a(dp_ch_rd_row_a),
    .dp_ch_rd_row_b(dp_ch_rd_row_b),
    .rmw_valid_q(rmw_valid_q),
    .rmw_half_q(rmw_half_q),
    .rmw_acc_q(rmw_acc_q),
    .rmw_col_en_q(rmw_col_en_q),
    .rmw_col_lane_q(rmw_col_lane_q),
    .rmw_llr_q(rmw_llr_q),
    .rmw_row_hit(rmw_row_hit),
    .port_row(port_row)
  );

  // column slices
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    logic [ROW_PORTS-1:0][SLICE_COLS-1:0] slice_col_en;
    logic [ROW_PORTS-1:0][SLICE_COLS-1:0][LANE_W-1:0] slice_col_lane;

    for (genvar k = 0; k < ROW_PORTS; k++) begin : g_port
      assign slice_col_en[k]   = rmw_col_en_q[k][s*SLICE_COLS+:SLICE_COLS];
      assign slice_col_lane[k] = rmw_col_lane_q[k][s*SLICE_COLS+:SLICE_COLS];
    end

    lmt_ch_slice #(
      .N_MAX(N_MAX),
      .COLS(SLICE_COLS),
      .WR_LANES(WR_LANES)
    ) u_slice (
      .clk(clk),
      .rmw_half_q(rmw_half_q),
      .rmw_acc_q(rmw_acc_q),
      .rmw_col_en_q(slice_col_en),
      .rmw_col_lane_q(slice_col_lane),
      .rmw_llr_q(rmw_llr_q),
      .rmw_row_hit(rmw_row_hit),
      .port_row(port_row),
      .dp_ch_rd_half(dp_ch_rd_half),
      .ch_dp_row_a(ch_dp_row_a[s*SLICE_COLS+:SLICE_COLS]),
      .ch_dp_row_b(ch_dp_row_b[s*SLICE_COLS+:SLICE_COLS])
    );
  end

endmodule
