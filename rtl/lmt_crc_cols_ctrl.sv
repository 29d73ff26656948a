// Downlink column table build, users and bank addressing
//
// A build walks the interleaver ROM eight entries a cycle, keeps the entries
// of the table's K and writes them to consecutive ranks of the eight column
// and payload banks, while an LFSR computes the initial syndrome. A request
// with the table's K is granted at once and counted as a user, and a request
// with another K waits for the last release and rebuilds. Reads of eight ranks
// are turned into one row per bank and rotated back into rank order.
module lmt_crc_cols_ctrl
  import lmt_pkg::*;
  import lmt_tables_pkg::*;
#(
  localparam int ROWS  = (K_MAX_DL + LANES - 1) / LANES,
  localparam int ROW_W = $clog2(ROWS),
  localparam int COL_W = $bits(lmt_crc_col_t)
) (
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
  input logic rw_cols_release,

  // column and payload banks
  output logic [LANES-1:0] bank_we,
  output lmt_crc_col_t [LANES-1:0] bank_wr_col,
  output logic [LANES-1:0][PAY_IDX_W-1:0] bank_wr_pay,
  output logic [LANES-1:0] col_ram_req,
  output logic [LANES-1:0][ROW_W-1:0] col_ram_addr,
  input logic [LANES-1:0][COL_W-1:0] col_rdata,
  output logic [LANES-1:0] pay_ram_req,
  output logic [LANES-1:0][ROW_W-1:0] pay_ram_addr,
  input logic [LANES-1:0][PAY_IDX_W-1:0] pay_rdata
);

  localparam int IL_ADDR_W = $clog2(CRC_IL_WORDS);
  localparam int LFSR_STEP_W = K_W - 3;
  localparam int USER_W = 3;
  localparam logic [USER_W-1:0] USER_MAX = '1;

  typedef enum logic [1:0] {
    ST_EMPTY,
    ST_BUILD,
    ST_READY
  } state_e;

  state_e state_q;
  logic [K_W-1:0] table_k_q;
  logic [USER_W-1:0] users_q;
  logic k_match;
  logic user_add;
  logic user_remove;
  logic build_start;
  logic build_end;

  // grant, or rebuild once the table has no users
  assign k_match = (state_q == ST_READY) && (ctor_cols_k == table_k_q);
  assign cols_ctor_req_ready = k_match && (users_q != USER_MAX);
  assign build_start = ctor_cols_req_valid && !k_match && (state_q != ST_BUILD) && (users_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_EMPTY;
    end else begin
      unique case (state_q)
        ST_BUILD: begin
          if (build_end) begin
            state_q <= ST_READY;
          end
        end
        default: begin
          if (build_start) begin
            state_q <= ST_BUILD;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_k_q <= '0;
    end else if (build_start) begin
      table_k_q <= ctor_cols_k;
    end
  end

  // users
  assign user_add = ctor_cols_req_valid && cols_ctor_req_ready;
  assign user_remove = rw_cols_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      users_q <= '0;
    end else if (user_add != user_remove) begin
      users_q <= user_add ? users_q + USER_W'(1) : users_q - USER_W'(1);
    end
  end

  // LFSR from the 24 ones, eight powers of x a cycle for K/8 + 1 cycles
  logic lfsr_active_q;
  logic [LFSR_STEP_W-1:0] step_q;
  logic [CRC_MAX-1:0] lfsr_q;
  logic [LANES:0][CRC_MAX-1:0] power;
  logic lfsr_last;
  logic [CRC_MAX-1:0] init_q;

  always_comb begin
    logic [CRC_MAX-1:0] value;
    value = lfsr_q;
    for (int l = 0; l <= LANES; l++) begin
      power[l] = value;
      value = (value << 1) ^ (value[CRC_MAX-1] ? CRC_POLY_24 : '0);
    end
  end

  assign lfsr_last = step_q == LFSR_STEP_W'(table_k_q >> 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_active_q <= 1'b0;
      step_q <= '0;
    end else if (build_start) begin
      lfsr_active_q <= 1'b1;
      step_q <= '0;
    end else if (lfsr_active_q) begin
      step_q <= step_q + LFSR_STEP_W'(1);
      if (lfsr_last) begin
        lfsr_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (build_start) begin
      lfsr_q <= '1;
    end else if (lfsr_active_q) begin
      lfsr_q <= power[LANES];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= '0;
    end else if (lfsr_active_q && lfsr_last) begin
      init_q <= power[table_k_q[2:0]];
    end
  end

  assign cols_ctor_init = init_q;

  // interleaver ROM walk
  logic il_active_q;
  logic [IL_ADDR_W:0] il_issued_q;
  logic il_rd_en;
  logic [CRC_IL_WORD_W-1:0] il_rd_data;
  logic il_valid_q;
  logic [PAY_IDX_W-1:0] il_threshold_q;
  logic [K_W-1:0] il_rank_q;
  logic [LANES-1:0] il_keep;
  logic [LANES-1:0][PAY_IDX_W-1:0] il_value;
  logic [LANES-1:0][CRC_MAX-1:0] il_column;
  logic [LANES-1:0][K_W-1:0] il_rank;
  logic [K_W-1:0] il_keep_cnt;

  assign il_rd_en = il_active_q && (il_issued_q != (IL_ADDR_W + 1)'(CRC_IL_WORDS));

  lmt_rom #(
    .DEPTH  (CRC_IL_WORDS),
    .WIDTH  (CRC_IL_WORD_W),
    .CONTENT(CRC_IL_ROM)
  ) u_il_rom (
    .clk(clk),
    .rd_en(il_rd_en),
    .rd_addr(il_issued_q[IL_ADDR_W-1:0]),
    .rd_data(il_rd_data)
  );

  always_comb begin
    logic [CRC_IL_ENTRY_W-1:0] entry;
    il_keep_cnt = '0;
    for (int l = 0; l < LANES; l++) begin
      entry = il_rd_data[l*CRC_IL_ENTRY_W+:CRC_IL_ENTRY_W];
      il_value[l] = entry[CRC_MAX+:PAY_IDX_W];
      il_column[l] = entry[CRC_MAX-1:0];
      il_keep[l] = il_valid_q && entry[CRC_IL_ENTRY_W-1] && (il_value[l] >= il_threshold_q);
      il_rank[l] = il_rank_q + il_keep_cnt;
      il_keep_cnt = il_keep_cnt + K_W'(il_keep[l]);
    end
  end

  assign build_end = il_valid_q && (il_issued_q == (IL_ADDR_W + 1)'(CRC_IL_WORDS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      il_active_q <= 1'b0;
      il_issued_q <= '0;
      il_valid_q <= 1'b0;
      il_threshold_q <= '0;
      il_rank_q <= '0;
    end else if (build_start) begin
      il_active_q <= 1'b1;
      il_issued_q <= '0;
      il_valid_q <= 1'b0;
      il_threshold_q <= PAY_IDX_W'(CRC_IL_MAX) - PAY_IDX_W'(ctor_cols_k);
      il_rank_q <= '0;
    end else begin
      il_valid_q <= il_rd_en;
      if (il_rd_en) begin
        il_issued_q <= il_issued_q + (IL_ADDR_W + 1)'(1);
      end
      if (il_valid_q) begin
        il_rank_q <= il_rank_q + il_keep_cnt;
      end
      if (build_end) begin
        il_active_q <= 1'b0;
      end
    end
  end

  // table writes, at most one a bank because kept lanes have consecutive ranks
  logic [LANES-1:0][ROW_W-1:0] bank_wr_row;

  always_comb begin
    lmt_crc_col_t column;
    for (int b = 0; b < LANES; b++) begin
      bank_we[b] = 1'b0;
      bank_wr_row[b] = '0;
      bank_wr_col[b] = '0;
      bank_wr_pay[b] = '0;
      for (int l = 0; l < LANES; l++) begin
        column.column = il_column[l];
        column.check = il_value[l] >= PAY_IDX_W'(CRC_IL_PAYLOAD);
        column.check_bit = CRC_IDX_W'(PAY_IDX_W'(CRC_IL_MAX - 1) - il_value[l]);
        if (il_keep[l] && (il_rank[l][2:0] == 3'(b))) begin
          bank_we[b] = 1'b1;
          bank_wr_row[b] = bank_wr_row[b] | ROW_W'(il_rank[l] >> 3);
          bank_wr_col[b] = bank_wr_col[b] | column;
          bank_wr_pay[b] = bank_wr_pay[b] | (il_value[l] - il_threshold_q);
        end
      end
    end
  end

  // bank reads, where a read of eight from rank a takes bank b at rank a + (b - a) mod 8
  logic [2:0] col_rot_q;
  logic [2:0] pay_rot_q;

  for (genvar b = 0; b < LANES; b++) begin : g_bank
    logic [2:0] col_skew;
    logic [K_W-1:0] col_rank;
    logic col_rd;
    logic [2:0] pay_skew;
    logic [K_W-1:0] pay_rank;
    logic pay_rd;

    // ranks past the last row are beyond every K, so those lanes read nothing
    assign col_skew = 3'(b) - crc_cols_rd_addr[2:0];
    assign col_rank = crc_cols_rd_addr + K_W'(col_skew);
    assign col_rd = crc_cols_rd_en && (col_rank < K_W'(ROWS * LANES));
    assign pay_skew = 3'(b) - rw_cols_pay_addr[2:0];
    assign pay_rank = rw_cols_pay_addr + K_W'(pay_skew);
    assign pay_rd = rw_cols_pay_rd_en && (pay_rank < K_W'(ROWS * LANES));

    assign col_ram_req[b] = bank_we[b] || col_rd;
    assign col_ram_addr[b] = bank_we[b] ? bank_wr_row[b] : ROW_W'(col_rank >> 3);
    assign pay_ram_req[b] = bank_we[b] || pay_rd;
    assign pay_ram_addr[b] = bank_we[b] ? bank_wr_row[b] : ROW_W'(pay_rank >> 3);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_rot_q <= '0;
    end else if (crc_cols_rd_en) begin
      col_rot_q <= crc_cols_rd_addr[2:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_rot_q <= '0;
    end else if (rw_cols_pay_rd_en) begin
      pay_rot_q <= rw_cols_pay_addr[2:0];
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      cols_crc_col[l] = col_rdata[3'(col_rot_q+3'(l))];
      cols_rw_pay[l]  = pay_rdata[3'(pay_rot_q+3'(l))];
    end
  end

endmodule
