// Single-port RAM wrapper with one-cycle read latency and a bit write mask
//
// With IHP_MACRO set, an array of more than MACRO_MIN_BITS bits is tiled onto
// IHP SG13G2 single-port SRAM macros, otherwise it is a behavioral array.
// MACRO_ALWAYS puts an array on macros whatever its size and fill. The macro
// path reads only when req is high and we is low, as the array does, so rdata
// holds its last read value through writes and idle cycles.
module lmt_ram_1p #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 8,
  parameter bit IHP_MACRO = 1'b0,
  parameter bit MACRO_ALWAYS = 1'b0,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk,
  input logic req,
  input logic we,
  input logic [ADDR_W-1:0] addr,
  input logic [WIDTH-1:0] wmask,
  input logic [WIDTH-1:0] wdata,
  output logic [WIDTH-1:0] rdata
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
  //   512 x 34        512x32 + 512x8
  //   1024 x 34       1024x32 + 1024x8
  //   48 x 128        2 x 64x64
  //   64 x 128        2 x 64x64
  //   512 x 128       2 x 512x64
  //   1024 x 6        1024x8
  //   1152 x 6        3 x 512x8, stacked in depth
  //   16 x 512        behavioral, 8 x 64x64 would be 25 % used
  //   4096 bits or less, behavioral
  //
  //   with MACRO_ALWAYS
  //   16 x 128        2 x 64x64
  //   24 x 128        2 x 64x64
  //   48 x 128        2 x 64x64
  localparam int MACRO_MIN_BITS = 4096;

  localparam int KIND_64X64 = 0;
  localparam int KIND_512X8 = 1;
  localparam int KIND_512X32 = 2;
  localparam int KIND_512X64 = 3;
  localparam int KIND_1024X8 = 4;
  localparam int KIND_1024X32 = 5;
  localparam int KINDS = 6;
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
      KIND_64X64: return '{depth: 64, width: 64, area: 50489};
      KIND_512X8: return '{depth: 512, width: 8, area: 26138};
      KIND_512X32: return '{depth: 512, width: 32, area: 79720};
      KIND_512X64: return '{depth: 512, width: 64, area: 150102};
      KIND_1024X8: return '{depth: 1024, width: 8, area: 49419};
      KIND_1024X32: return '{depth: 1024, width: 32, area: 140183};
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

    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_q;
    logic [MACRO_AW-1:0] macro_addr;
    logic [PAD_W-1:0] macro_wdata;
    logic [PAD_W-1:0] macro_wmask;
    logic [ROWS-1:0][PAD_W-1:0] row_rdata;

    // address split
    if (ROWS > 1) begin : g_rows
      assign row_sel = addr[ADDR_W-1:MACRO_AW];
      assign macro_addr = addr[MACRO_AW-1:0];
    end else begin : g_one_row
      assign row_sel = '0;
      assign macro_addr = MACRO_AW'(addr);
    end

    assign macro_wdata = PAD_W'(wdata);
    assign macro_wmask = PAD_W'(wmask);

    // The row of the last read picks rdata. It changes only on a read, so
    // rdata holds as the macro outputs do.
    always_ff @(posedge clk) begin
      if (req && !we) begin
        row_sel_q <= row_sel;
      end
    end

    assign rdata = row_rdata[row_sel_q][WIDTH-1:0];

    if (PAD_W > WIDTH) begin : g_pad
      logic [ROWS-1:0][PAD_W-WIDTH-1:0] unused_pad;
      for (genvar row = 0; row < ROWS; row++) begin : g_pad_row
        assign unused_pad[row] = row_rdata[row][PAD_W-1:WIDTH];
      end
    end

    // macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      assign row_en = req && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        localparam int KIND = (col < PLAN.main_cols) ? PLAN.main_kind : PLAN.tail_kind;
        localparam kind_t COL = kind_info(KIND);
        localparam int LSB = col * MAIN.width;

        case (KIND)
          KIND_64X64: begin : g_64x64
            RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(row_en),
              .A_WEN(we),
              .A_REN(!we),
              .A_ADDR(macro_addr),
              .A_DIN(macro_wdata[LSB+:COL.width]),
              .A_DLY(1'b1),
              .A_DOUT(row_rdata[row][LSB+:COL.width]),
              .A_BM(macro_wmask[LSB+:COL.width]),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0)
            );
          end
          KIND_512X8: begin : g_512x8
            RM_IHPSG13_1P_512x8_c3_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(row_en),
              .A_WEN(we),
              .A_REN(!we),
              .A_ADDR(macro_addr),
              .A_DIN(macro_wdata[LSB+:COL.width]),
              .A_DLY(1'b1),
              .A_DOUT(row_rdata[row][LSB+:COL.width]),
              .A_BM(macro_wmask[LSB+:COL.width]),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0)
            );
          end
          KIND_512X32: begin : g_512x32
            RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(row_en),
              .A_WEN(we),
              .A_REN(!we),
              .A_ADDR(macro_addr),
              .A_DIN(macro_wdata[LSB+:COL.width]),
              .A_DLY(1'b1),
              .A_DOUT(row_rdata[row][LSB+:COL.width]),
              .A_BM(macro_wmask[LSB+:COL.width]),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0)
            );
          end
          KIND_512X64: begin : g_512x64
            RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(row_en),
              .A_WEN(we),
              .A_REN(!we),
              .A_ADDR(macro_addr),
              .A_DIN(macro_wdata[LSB+:COL.width]),
              .A_DLY(1'b1),
              .A_DOUT(row_rdata[row][LSB+:COL.width]),
              .A_BM(macro_wmask[LSB+:COL.width]),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0)
            );
          end
          KIND_1024X8: begin : g_1024x8
            RM_IHPSG13_1P_1024x8_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(row_en),
              .A_WEN(we),
              .A_REN(!we),
              .A_ADDR(macro_addr),
              .A_DIN(macro_wdata[LSB+:COL.width]),
              .A_DLY(1'b1),
              .A_DOUT(row_rdata[row][LSB+:COL.width]),
              .A_BM(macro_wmask[LSB+:COL.width]),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0)
            );
          end
          KIND_1024X32: begin : g_1024x32
            RM_IHPSG13_1P_1024x32_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(row_en),
              .A_WEN(we),
              .A_REN(!we),
              .A_ADDR(macro_addr),
              .A_DIN(macro_wdata[LSB+:COL.width]),
              .A_DLY(1'b1),
              .A_DOUT(row_rdata[row][LSB+:COL.width]),
              .A_BM(macro_wmask[LSB+:COL.width]),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0)
            );
          end
          default:
          begin : g_no_kind
            $error("lmt_ram_1p: no macro for kind %0d", KIND);
          end
        endcase
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (req && we) begin
        for (int b = 0; b < WIDTH; b++) begin
          if (wmask[b]) begin
            mem[addr][b] <= wdata[b];
          end
        end
      end
      if (req && !we) begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
