// Channel memory write control
//
// Packs rate recovery's WR_LANES write lanes (eight, or sixteen in lmt_ul)
// into at most two rows of one half and registers them for the
// read-modify-write stage, which the column slices carry out. We also decode
// here, once for every slice, the row each read port of a half selects and the
// rows that the write stage stores.
module lmt_ch_pack
  import lmt_pkg::*;
#(
  parameter  int N_MAX     = 1024,
  parameter  int WR_LANES  = LANES,
  localparam int ROWS      = (N_MAX / CH_ROW_LLRS < 1) ? 1 : N_MAX / CH_ROW_LLRS,
  localparam int ROW_W     = (ROWS > 1) ? $clog2(ROWS) : 1,
  localparam int HALVES    = 2,
  localparam int ROW_PORTS = 2,
  localparam int LANE_W    = $clog2(WR_LANES)
) (
  input logic clk,
  input logic rst_n,

  // rate recovery write
  input  logic        [WR_LANES-1:0]            rr_ch_wr_en,
  input  logic                                  rr_ch_wr_half,
  input  logic                                  rr_ch_wr_acc,
  input  logic        [WR_LANES-1:0][POS_W-1:0] rr_ch_wr_addr,
  input  logic signed [WR_LANES-1:0][LLR_W-1:0] rr_ch_wr_llr,
  output logic                                  ch_rr_wr_busy,

  // decoder read rows
  input logic [ROW_W-1:0] dp_ch_rd_row_a,
  input logic [ROW_W-1:0] dp_ch_rd_row_b,

  // read-modify-write stage
  output logic                                                        rmw_valid_q,
  output logic                                                        rmw_half_q,
  output logic                                                        rmw_acc_q,
  output logic        [ROW_PORTS-1:0][CH_ROW_LLRS-1:0]                rmw_col_en_q,
  output logic        [ROW_PORTS-1:0][CH_ROW_LLRS-1:0][   LANE_W-1:0] rmw_col_lane_q,
  output logic signed [ WR_LANES-1:0][      LLR_W-1:0]                rmw_llr_q,
  output logic        [   HALVES-1:0][       ROWS-1:0][ROW_PORTS-1:0] rmw_row_hit,

  // row selected by each read port of each half
  output logic [HALVES-1:0][ROW_PORTS-1:0][ROW_W-1:0] port_row
);

  localparam int COL_W = $clog2(CH_ROW_LLRS);
  localparam logic [ROW_W-1:0] ROW_MASK = ROW_W'(ROWS - 1);

  // lane placement
  logic [WR_LANES-1:0][ROW_W-1:0] lane_row;
  logic [WR_LANES-1:0][COL_W-1:0] lane_col;
  logic [WR_LANES-1:0] lane_second;
  logic [ROW_PORTS-1:0][ROW_W-1:0] pack_row;
  logic [ROW_PORTS-1:0] pack_row_valid;
  logic [ROW_PORTS-1:0][CH_ROW_LLRS-1:0] pack_col_en;
  logic [ROW_PORTS-1:0][CH_ROW_LLRS-1:0][LANE_W-1:0] pack_col_lane;

  // packed rows
  logic [ROW_PORTS-1:0][ROW_W-1:0] rmw_row_q;
  logic [ROW_PORTS-1:0] rmw_row_valid_q;
  logic [HALVES-1:0] port_rmw;

  // The first enabled lane names the first row, and the first lane outside it
  // names the second.
  always_comb begin
    pack_row = '0;
    pack_row_valid = '0;
    for (int l = 0; l < WR_LANES; l++) begin
      lane_row[l] = ROW_W'(rr_ch_wr_addr[l] >> COL_W) & ROW_MASK;
      lane_col[l] = rr_ch_wr_addr[l][COL_W-1:0];
    end
    for (int l = WR_LANES - 1; l >= 0; l--) begin
      if (rr_ch_wr_en[l]) begin
        pack_row[0] = lane_row[l];
        pack_row_valid[0] = 1'b1;
      end
    end
    for (int l = 0; l < WR_LANES; l++) begin
      lane_second[l] = rr_ch_wr_en[l] && (lane_row[l] != pack_row[0]);
    end
    for (int l = WR_LANES - 1; l >= 0; l--) begin
      if (lane_second[l]) begin
        pack_row[1] = lane_row[l];
        pack_row_valid[1] = 1'b1;
      end
    end
  end

  // column enables and lane selects, by decode of each lane's column
  always_comb begin
    pack_col_en   = '0;
    pack_col_lane = '0;
    for (int k = 0; k < ROW_PORTS; k++) begin
      for (int j = 0; j < CH_ROW_LLRS; j++) begin
        for (int l = 0; l < WR_LANES; l++) begin
          if (rr_ch_wr_en[l] && (lane_second[l] == 1'(k)) && (lane_col[l] == COL_W'(j))) begin
            pack_col_en[k][j] = 1'b1;
            pack_col_lane[k][j] |= LANE_W'(l);
          end
        end
      end
    end
  end

  // packing stage; the half and accumulate flags are outputs, so they
  // leave reset known although rmw_valid_q qualifies them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_q <= 1'b0;
      rmw_row_valid_q <= '0;
      rmw_col_en_q <= '0;
      rmw_half_q <= 1'b0;
      rmw_acc_q <= 1'b0;
    end else begin
      rmw_valid_q <= |rr_ch_wr_en;
      rmw_row_valid_q <= pack_row_valid;
      rmw_col_en_q <= pack_col_en;
      if (|rr_ch_wr_en) begin
        rmw_half_q <= rr_ch_wr_half;
        rmw_acc_q  <= rr_ch_wr_acc;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|rr_ch_wr_en) begin
      rmw_row_q <= pack_row;
      rmw_col_lane_q <= pack_col_lane;
      rmw_llr_q <= rr_ch_wr_llr;
    end
  end

  assign ch_rr_wr_busy = rmw_valid_q;

  // Read rows. A combining write takes both ports of its half for the old rows.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      port_rmw[h] = rmw_valid_q && rmw_acc_q && (rmw_half_q == 1'(h));
      port_row[h][0] = port_rmw[h] ? rmw_row_q[0] : dp_ch_rd_row_a;
      port_row[h][1] = port_rmw[h] ? rmw_row_q[1] : dp_ch_rd_row_b;
    end
  end

  // rows stored by the write stage
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int r = 0; r < ROWS; r++) begin
        for (int k = 0; k < ROW_PORTS; k++) begin
          rmw_row_hit[h][r][k] = rmw_valid_q && (rmw_half_q == 1'(h)) && rmw_row_valid_q[k]
              && (rmw_row_q[k] == ROW_W'(r));
        end
      end
    end
  end

endmodule
