// Two-port RAM wrapper, one write port and one read port, one-cycle read latency
//
// With IHP_MACRO set, an array of more than MACRO_MIN_BITS bits is tiled onto
// IHP SG13G2 two-port SRAM macros, writing through port A and reading through
// port B, otherwise it is a behavioral array. MACRO_ALWAYS puts an array on
// macros whatever its size and fill. With A_READ set, port A also reads
// (rd_a_en, rd_a_addr, rd_a_data), but never in a cycle with a write because
// the port has one address, and without it rd_a_data is zero. rd_data and
// rd_a_data hold their last read values while their enables are low, in both
// paths.
module lmt_ram_2p #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 8,
  parameter bit IHP_MACRO = 1'b0,
  parameter bit MACRO_ALWAYS = 1'b0,
  parameter bit A_READ = 1'b0,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk,
  input logic wr_en,
  input logic [ADDR_W-1:0] wr_addr,
  input logic [WIDTH-1:0] wr_data,
  input logic rd_en,
  input logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0] rd_data,
  input logic rd_a_en,
  input logic [ADDR_W-1:0] rd_a_addr,
  output logic [WIDTH-1:0] rd_a_data
);

  // IHP SG13G2 macros
  //
  // DEPTH is tiled in rows of one macro depth, WIDTH in columns of one macro
  // width with an optional narrower last column of the same depth, and the
  // plan of least datasheet area wins. A shape that would leave more than
  // half of its macro bits empty (shallow and very wide, for example) is
  // unusual for these macros and stays a behavioral array, as does one of
  // MACRO_MIN_BITS or less. MACRO_ALWAYS drops both limits for arrays whose
  // flip-flops would cost more than the idle macro bits.
  //
  //   DEPTH x WIDTH   macros
  //   1024 x 6        2 x 512x8, stacked in depth
  //   1152 x 6        3 x 512x8, stacked in depth
  //   1024 x 18       1024x32
  //   2048 x 18       2 x 1024x32, stacked in depth
  //   512 x 34        512x32 + 512x8
  //   1024 x 16       1024x16
  //   64 x 128        behavioral, 4 x 256x32 would be 25 % used
  //   4096 bits or less (128 x 32, for example), behavioral
  //
  //   with MACRO_ALWAYS
  //   128 x 32        256x32
  localparam int MACRO_MIN_BITS = 4096;

  localparam int KIND_256X32 = 0;
  localparam int KIND_512X8 = 1;
  localparam int KIND_512X32 = 2;
  localparam int KIND_1024X16 = 3;
  localparam int KIND_1024X32 = 4;
  localparam int KINDS = 5;
  localparam int NO_KIND = KINDS;

  typedef struct packed {
    int depth;
    int width;
    int area;
  } kind_t;

  typedef struct packed {
    int main_kind;
    int main_cols;
    int tail_kind;
    int rows;
  } plan_t;

  // area in square microns from the macro datasheets
  function automatic kind_t kind_info(input int kind);
    case (kind)
      KIND_256X32: return '{depth: 256, width: 32, area: 96267};
      KIND_512X8: return '{depth: 512, width: 8, area: 57397};
      KIND_512X32: return '{depth: 512, width: 32, area: 150650};
      KIND_1024X16: return '{depth: 1024, width: 16, area: 155154};
      KIND_1024X32: return '{depth: 1024, width: 32, area: 264167};
      default: return '{depth: 0, width: 0, area: 0};
    endcase
  endfunction

  function automatic plan_t pick_plan();
    plan_t best;
    plan_t plan;
    kind_t main;
    kind_t tail;
    int best_area;
    int area;
    int rest;
    best = '{main_kind: NO_KIND, main_cols: 0, tail_kind: NO_KIND, rows: 0};
    best_area = 0;
    if (IHP_MACRO && (MACRO_ALWAYS || (DEPTH * WIDTH > MACRO_MIN_BITS))) begin
      for (int main_kind = 0; main_kind < KINDS; main_kind++) begin
        for (int tail_kind = 0; tail_kind <= KINDS; tail_kind++) begin
          main = kind_info(main_kind);
          tail = kind_info(tail_kind);
          plan.main_kind = main_kind;
          plan.tail_kind = tail_kind;
          plan.rows = (DEPTH + main.depth - 1) / main.depth;

          // without a tail the main columns cover the whole width
          if (tail_kind == NO_KIND) begin
            plan.main_cols = (WIDTH + main.width - 1) / main.width;
            rest = 0;
          end else begin
            plan.main_cols = WIDTH / main.width;
            rest = WIDTH - plan.main_cols * main.width;
          end

          area = plan.rows * (plan.main_cols * main.area + tail.area);
          if ((tail_kind == NO_KIND || (plan.main_cols > 0 && rest > 0 &&
               tail.depth == main.depth && tail.width >= rest && tail.width < main.width)) &&
              (MACRO_ALWAYS || (2 * DEPTH * WIDTH >=
               plan.rows * main.depth * (plan.main_cols * main.width + tail.width))) &&
              (best.main_kind == NO_KIND || area < best_area)) begin
            best = plan;
            best_area = area;
          end
        end
      end
    end
    return best;
  endfunction

  localparam plan_t PLAN = pick_plan();

  if (PLAN.main_kind != NO_KIND) begin : g_macro
    localparam kind_t MAIN = kind_info(PLAN.main_kind);
    localparam kind_t TAIL = kind_info(PLAN.tail_kind);
    localparam int ROWS = PLAN.rows;
    localparam int COLS = PLAN.main_cols + ((PLAN.tail_kind == NO_KIND) ? 0 : 1);
    localparam int MACRO_AW = $clog2(MAIN.depth);
    localparam int PAD_W = PLAN.main_cols * MAIN.width + TAIL.width;
    localparam int ROW_W = (ROWS > 1) ? ADDR_W - MACRO_AW : 1;

    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [ROW_W-1:0] rd_a_row;
    logic [MACRO_AW-1:0] macro_wr_addr;
    logic [MACRO_AW-1:0] macro_rd_addr;
    logic [MACRO_AW-1:0] macro_rd_a_addr;
    logic [MACRO_AW-1:0] macro_a_addr;
    logic [PAD_W-1:0] macro_wr_data;
    logic [ROWS-1:0][PAD_W-1:0] row_rd_data;
    logic [ROWS-1:0][PAD_W-1:0] row_a_rd_data;

    // address split
    if (ROWS > 1) begin : g_rows
      assign wr_row = wr_addr[ADDR_W-1:MACRO_AW];
      assign rd_row = rd_addr[ADDR_W-1:MACRO_AW];
      assign rd_a_row = rd_a_addr[ADDR_W-1:MACRO_AW];
      assign macro_wr_addr = wr_addr[MACRO_AW-1:0];
      assign macro_rd_addr = rd_addr[MACRO_AW-1:0];
      assign macro_rd_a_addr = rd_a_addr[MACRO_AW-1:0];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
      assign rd_a_row = '0;
      assign macro_wr_addr = MACRO_AW'(wr_addr);
      assign macro_rd_addr = MACRO_AW'(rd_addr);
      assign macro_rd_a_addr = MACRO_AW'(rd_a_addr);
    end

    // port A address, the write taking precedence
    if (A_READ) begin : g_a_addr_mux
      assign macro_a_addr = wr_en ? macro_wr_addr : macro_rd_a_addr;
    end else begin : g_a_addr_write
      assign macro_a_addr = macro_wr_addr;
    end

    assign macro_wr_data = PAD_W'(wr_data);

    // The row of the last read picks rd_data. It changes only on a read, so
    // rd_data holds as the macro outputs do.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data = row_rd_data[rd_row_q][WIDTH-1:0];

    if (PAD_W > WIDTH) begin : g_pad
      logic [ROWS-1:0][PAD_W-WIDTH-1:0] unused_pad;
      for (genvar row = 0; row < ROWS; row++) begin : g_pad_row
        assign unused_pad[row] = row_rd_data[row][PAD_W-1:WIDTH];
      end
    end

    // port A read data, selected like port B's
    if (A_READ) begin : g_read_a
      logic [ROW_W-1:0] rd_a_row_q;

      always_ff @(posedge clk) begin
        if (rd_a_en) begin
          rd_a_row_q <= rd_a_row;
        end
      end

      assign rd_a_data = row_a_rd_data[rd_a_row_q][WIDTH-1:0];

      if (PAD_W > WIDTH) begin : g_a_pad
        logic [ROWS-1:0][PAD_W-WIDTH-1:0] unused_a_pad;
        for (genvar row = 0; row < ROWS; row++) begin : g_a_pad_row
          assign unused_a_pad[row] = row_a_rd_data[row][PAD_W-1:WIDTH];
        end
      end
    end else begin : g_no_read_a
      logic unused_read_a;
      assign unused_read_a = ^{rd_a_en, rd_a_row, macro_rd_a_addr, row_a_rd_data};
      assign rd_a_data = '0;
    end

    // macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;
      logic row_a_men;
      logic row_a_wen;
      logic row_a_ren;
      assign row_wr_en = wr_en && (wr_row == ROW_W'(row));
      assign row_rd_en = rd_en && (rd_row == ROW_W'(row));

      // Port A writes with its read enable low, so that A_DOUT holds
      // through writes. Without A_READ the port only writes.
      if (A_READ) begin : g_a_read_write
        logic row_rd_a_en;
        assign row_rd_a_en = rd_a_en && (rd_a_row == ROW_W'(row));
        assign row_a_men   = row_wr_en || row_rd_a_en;
        assign row_a_wen   = row_wr_en;
        assign row_a_ren   = row_rd_a_en;
      end else begin : g_a_write
        assign row_a_men = row_wr_en;
        assign row_a_wen = 1'b1;
        assign row_a_ren = 1'b0;
      end

      for (genvar col = 0; col < COLS; col++) begin : g_col
        localparam int KIND = (col < PLAN.main_cols) ? PLAN.main_kind : PLAN.tail_kind;
        localparam kind_t COL = kind_info(KIND);
        localparam int LSB = col * MAIN.width;

        // port A writes the whole word or reads, port B reads
        case (KIND)
          KIND_256X32: begin : g_256x32
            RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(row_a_men),
              .A_WEN(row_a_wen),
              .A_REN(row_a_ren),
              .A_ADDR(macro_a_addr),
              .A_DIN(macro_wr_data[LSB+:COL.width]),
              .A_DLY(1'b1),
              .A_DOUT(row_a_rd_data[row][LSB+:COL.width]),
              .A_BM('1),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0),
              .B_CLK(clk),
              .B_MEN(row_rd_en),
              .B_WEN(1'b0),
              .B_REN(1'b1),
              .B_ADDR(macro_rd_addr),
              .B_DIN('0),
              .B_DLY(1'b1),
              .B_DOUT(row_rd_data[row][LSB+:COL.width]),
              .B_BM('0),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN('0),
              .B_BIST_BM('0)
            );
          end
          KIND_512X8: begin : g_512x8
            RM_IHPSG13_2P_512x8_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(row_a_men),
              .A_WEN(row_a_wen),
              .A_REN(row_a_ren),
              .A_ADDR(macro_a_addr),
              .A_DIN(macro_wr_data[LSB+:COL.width]),
              .A_DLY(1'b1),
              .A_DOUT(row_a_rd_data[row][LSB+:COL.width]),
              .A_BM('1),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0),
              .B_CLK(clk),
              .B_MEN(row_rd_en),
              .B_WEN(1'b0),
              .B_REN(1'b1),
              .B_ADDR(macro_rd_addr),
              .B_DIN('0),
              .B_DLY(1'b1),
              .B_DOUT(row_rd_data[row][LSB+:COL.width]),
              .B_BM('0),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN('0),
              .B_BIST_BM('0)
            );
          end
          KIND_512X32: begin : g_512x32
            RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(row_a_men),
              .A_WEN(row_a_wen),
              .A_REN(row_a_ren),
              .A_ADDR(macro_a_addr),
              .A_DIN(macro_wr_data[LSB+:COL.width]),
              .A_DLY(1'b1),
              .A_DOUT(row_a_rd_data[row][LSB+:COL.width]),
              .A_BM('1),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0),
              .B_CLK(clk),
              .B_MEN(row_rd_en),
              .B_WEN(1'b0),
              .B_REN(1'b1),
              .B_ADDR(macro_rd_addr),
              .B_DIN('0),
              .B_DLY(1'b1),
              .B_DOUT(row_rd_data[row][LSB+:COL.width]),
              .B_BM('0),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN('0),
              .B_BIST_BM('0)
            );
          end
          KIND_1024X16: begin : g_1024x16
            RM_IHPSG13_2P_1024x16_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(row_a_men),
              .A_WEN(row_a_wen),
              .A_REN(row_a_ren),
              .A_ADDR(macro_a_addr),
              .A_DIN(macro_wr_data[LSB+:COL.width]),
              .A_DLY(1'b1),
              .A_DOUT(row_a_rd_data[row][LSB+:COL.width]),
              .A_BM('1),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0),
              .B_CLK(clk),
              .B_MEN(row_rd_en),
              .B_WEN(1'b0),
              .B_REN(1'b1),
              .B_ADDR(macro_rd_addr),
              .B_DIN('0),
              .B_DLY(1'b1),
              .B_DOUT(row_rd_data[row][LSB+:COL.width]),
              .B_BM('0),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN('0),
              .B_BIST_BM('0)
            );
          end
          KIND_1024X32: begin : g_1024x32
            RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(row_a_men),
              .A_WEN(row_a_wen),
              .A_REN(row_a_ren),
              .A_ADDR(macro_a_addr),
              .A_DIN(macro_wr_data[LSB+:COL.width]),
              .A_DLY(1'b1),
              .A_DOUT(row_a_rd_data[row][LSB+:COL.width]),
              .A_BM('1),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0),
              .B_CLK(clk),
              .B_MEN(row_rd_en),
              .B_WEN(1'b0),
              .B_REN(1'b1),
              .B_ADDR(macro_rd_addr),
              .B_DIN('0),
              .B_DLY(1'b1),
              .B_DOUT(row_rd_data[row][LSB+:COL.width]),
              .B_BM('0),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN('0),
              .B_BIST_BM('0)
            );
          end
          default:
          begin : g_no_kind
            $error("lmt_ram_2p: no macro for kind %0d", KIND);
          end
        endcase
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    // The macros have no collision logic, so a read of the address written in
    // the same cycle returns old data here too.
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

    if (A_READ) begin : g_read_a
      always_ff @(posedge clk) begin
        if (rd_a_en) begin
          rd_a_data <= mem[rd_a_addr];
        end
      end
    end else begin : g_no_read_a
      logic unused_read_a;
      assign unused_read_a = ^{rd_a_en, rd_a_addr};
      assign rd_a_data = '0;
    end
  end

endmodule
