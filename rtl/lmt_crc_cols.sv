// Downlink syndrome columns and payload indices by rank
//
// One copy of the tables serves every downlink job of the table's K. Entry P
// of the interleaver ROM has the column x^(163-P) mod g for any K, so a build
// walks the ROM eight entries a cycle, keeps the entries with P >= 164-K and
// writes them to consecutive ranks, banked by rank modulo eight, with the
// payload index P - (164-K). An LFSR computes the initial syndrome of the 24
// leading ones, x^K (x^24 - 1)/(x - 1) mod g, during the walk. A request with
// the table's K is granted at once and counted as a user, and a request with
// another K waits until the last user has released the table, then rebuilds it.
// The build, the users and the bank addressing are in lmt_crc_cols_ctrl, and
// this level holds the banks.
module lmt_crc_cols
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // table request, one per job that leaves code construction
  input logic ctor_cols_req_valid,
  output logic cols_ctor_req_ready,
  input logic [K_W-1:0] ctor_cols_k,
  output logic [CRC_MAX-1:0] cols_ctor_init,

  // syndrome columns, lane l for rank crc_cols_rd_addr + l
  input logic crc_cols_rd_en,
  input logic [K_W-1:0] crc_cols_rd_addr,
  output lmt_crc_col_t [LANES-1:0] cols_crc_col,

  // payload indices, lane l for rank rw_cols_pay_addr + l
  input logic rw_cols_pay_rd_en,
  input logic [K_W-1:0] rw_cols_pay_addr,
  output logic [LANES-1:0][PAY_IDX_W-1:0] cols_rw_pay,

  // one user released per job
  input logic rw_cols_release
);

  localparam int ROWS = (K_MAX_DL + LANES - 1) / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int COL_W = $bits(lmt_crc_col_t);

  logic [LANES-1:0] bank_we;
  lmt_crc_col_t [LANES-1:0] bank_wr_col;
  logic [LANES-1:0][PAY_IDX_W-1:0] bank_wr_pay;
  logic [LANES-1:0] col_ram_req;
  logic [LANES-1:0][ROW_W-1:0] col_ram_addr;
  logic [LANES-1:0][COL_W-1:0] col_rdata;
  logic [LANES-1:0] pay_ram_req;
  logic [LANES-1:0][ROW_W-1:0] pay_ram_addr;
  logic [LANES-1:0][PAY_IDX_W-1:0] pay_rdata;

  lmt_crc_cols_ctrl u_ctrl (
    .clk(clk),
    .rst_n(rst_n),
    .ctor_cols_req_valid(ctor_cols_req_valid),
    .cols_ctor_req_ready(cols_ctor_req_ready),
    .ctor_cols_k(ctor_cols_k),
    .cols_ctor_init(cols_ctor_init),
    .crc_cols_rd_en(crc_cols_rd_en),
    .crc_cols_rd_addr(crc_cols_rd_addr),
    .cols_crc_col(cols_crc_col),
    .rw_cols_pay_rd_en(rw_cols_pay_rd_en),
    .rw_cols_pay_addr(rw_cols_pay_addr),
    .cols_rw_pay(cols_rw_pay),
    .rw_cols_release(rw_cols_release),
    .bank_we(bank_we),
    .bank_wr_col(bank_wr_col),
    .bank_wr_pay(bank_wr_pay),
    .col_ram_req(col_ram_req),
    .col_ram_addr(col_ram_addr),
    .col_rdata(col_rdata),
    .pay_ram_req(pay_ram_req),
    .pay_ram_addr(pay_ram_addr),
    .pay_rdata(pay_rdata)
  );

  // banks by rank modulo eight
  for (genvar b = 0; b < LANES; b++) begin : g_bank
    lmt_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(COL_W)
    ) u_col_ram (
      .clk(clk),
      .req(col_ram_req[b]),
      .we(bank_we[b]),
      .addr(col_ram_addr[b]),
      .wmask('1),
      .wdata(bank_wr_col[b]),
      .rdata(col_rdata[b])
    );

    lmt_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(PAY_IDX_W)
    ) u_pay_ram (
      .clk(clk),
      .req(pay_ram_req[b]),
      .we(bank_we[b]),
      .addr(pay_ram_addr[b]),
      .wmask('1),
      .wdata(bank_wr_pay[b]),
      .rdata(pay_rdata[b])
    );
  end

endmodule
