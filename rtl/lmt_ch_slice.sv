// Channel memory column slice
//
// Holds COLS adjacent columns of every row of both halves, with their part of
// the row-read ports and of the read-modify-write stage. A column never needs
// another column's data, so the slices only share the decoded rows and enables
// that lmt_ch_pack sends to all of them.
module lmt_ch_slice
  import lmt_pkg::*;
#(
  parameter  int N_MAX     = 1024,
  parameter  int COLS      = 8,
  parameter  int WR_LANES  = LANES,
  localparam int ROWS      = (N_MAX / CH_ROW_LLRS < 1) ? 1 : N_MAX / CH_ROW_LLRS,
  localparam int ROW_W     = (ROWS > 1) ? $clog2(ROWS) : 1,
  localparam int HALVES    = 2,
  localparam int ROW_PORTS = 2,
  localparam int LANE_W    = $clog2(WR_LANES)
) (
  input logic clk,

  // read-modify-write stage
  input logic                                                  rmw_half_q,
  input logic                                                  rmw_acc_q,
  input logic        [ROW_PORTS-1:0][ COLS-1:0]                rmw_col_en_q,
  input logic        [ROW_PORTS-1:0][ COLS-1:0][   LANE_W-1:0] rmw_col_lane_q,
  input logic signed [ WR_LANES-1:0][LLR_W-1:0]                rmw_llr_q,
  input logic        [   HALVES-1:0][ ROWS-1:0][ROW_PORTS-1:0] rmw_row_hit,

  // row-read ports
  input logic [HALVES-1:0][ROW_PORTS-1:0][ROW_W-1:0] port_row,

  // decoder reads
  input  logic                              dp_ch_rd_half,
  output logic signed [COLS-1:0][LLR_W-1:0] ch_dp_row_a,
  output logic signed [COLS-1:0][LLR_W-1:0] ch_dp_row_b
);

  localparam logic [ROW_W-1:0] ROW_MASK = ROW_W'(ROWS - 1);

  typedef logic signed [COLS-1:0][LLR_W-1:0] slice_row_t;

  logic signed [HALVES-1:0][ROWS-1:0][COLS-1:0][LLR_W-1:0] ch_q;

  slice_row_t [HALVES-1:0][ROW_PORTS-1:0] port_data;
  slice_row_t [ROW_PORTS-1:0] rmw_old;
  slice_row_t [ROW_PORTS-1:0] rmw_new;

  // row reads
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int k = 0; k < ROW_PORTS; k++) begin
        port_data[h][k] = ch_q[h][port_row[h][k]&ROW_MASK];
      end
    end
  end

  assign ch_dp_row_a = port_data[dp_ch_rd_half][0];
  assign ch_dp_row_b = port_data[dp_ch_rd_half][1];

  // saturating add per column
  always_comb begin
    for (int k = 0; k < ROW_PORTS; k++) begin
      rmw_old[k] = port_data[rmw_half_q][k];
      for (int j = 0; j < COLS; j++) begin
        logic signed [LLR_W-1:0] llr;
        llr = rmw_llr_q[rmw_col_lane_q[k][j]];
        rmw_new[k][j] = llr;
        if (rmw_acc_q) begin
          rmw_new[k][j] = sat_llr(
              $signed({rmw_old[k][j][LLR_W-1], rmw_old[k][j]}) + $signed({llr[LLR_W-1], llr}));
        end
      end
    end
  end

  // row write-back
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      always_ff @(posedge clk) begin
        for (int k = 0; k < ROW_PORTS; k++) begin
          for (int j = 0; j < COLS; j++) begin
            if (rmw_row_hit[h][r][k] && rmw_col_en_q[k][j]) begin
              ch_q[h][r][j] <= rmw_new[k][j];
            end
          end
        end
      end
    end
  end

endmodule
