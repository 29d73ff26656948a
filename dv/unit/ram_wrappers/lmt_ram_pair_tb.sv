// Both paths of one RAM wrapper side by side, for a list of shapes
module lmt_ram_pair_tb #(
  parameter bit TWO_PORT = 1'b0,
  parameter bit A_READ = 1'b0,
  localparam int SHAPES_1P = 13,
  localparam int SHAPES_2P = 10,
  localparam int SHAPES = TWO_PORT ? SHAPES_2P : SHAPES_1P,
  localparam int ADDR_MAX = 11,
  localparam int WIDTH_MAX = 512
) (
  input logic clk,

  // 1P req, we and addr, 2P wr_en (req), wr_addr (addr) and rd_en, rd_addr
  input logic [SHAPES-1:0] req,
  input logic [SHAPES-1:0] we,
  input logic [SHAPES-1:0][ADDR_MAX-1:0] addr,
  input logic [SHAPES-1:0][WIDTH_MAX-1:0] wmask,
  input logic [SHAPES-1:0][WIDTH_MAX-1:0] wdata,
  input logic [SHAPES-1:0] rd_en,
  input logic [SHAPES-1:0][ADDR_MAX-1:0] rd_addr,

  // 2P port A read
  input logic [SHAPES-1:0] rd_a_en,
  input logic [SHAPES-1:0][ADDR_MAX-1:0] rd_a_addr,

  output logic [SHAPES-1:0][WIDTH_MAX-1:0] array_rdata,
  output logic [SHAPES-1:0][WIDTH_MAX-1:0] macro_rdata,
  output logic [SHAPES-1:0][WIDTH_MAX-1:0] array_rdata_a,
  output logic [SHAPES-1:0][WIDTH_MAX-1:0] macro_rdata_a
);

  // shape list, kept in step with SHAPES_1P and SHAPES_2P in ram_wrappers_tb.py
  function automatic int shape_depth(input int shape);
    int depths_1p[SHAPES_1P] = '{512, 1024, 48, 64, 512, 1152, 1024, 16, 24, 24, 16, 48, 16};
    int depths_2p[SHAPES_2P] = '{1024, 1152, 1024, 2048, 512, 1024, 512, 64, 128, 128};
    return TWO_PORT ? depths_2p[shape] : depths_1p[shape];
  endfunction

  function automatic int shape_width(input int shape);
    int widths_1p[SHAPES_1P] = '{34, 34, 128, 128, 128, 6, 6, 512, 128, 128, 128, 128, 128};
    int widths_2p[SHAPES_2P] = '{6, 6, 17, 17, 34, 16, 128, 128, 32, 32};
    return TWO_PORT ? widths_2p[shape] : widths_1p[shape];
  endfunction

  function automatic bit shape_always(input int shape);
    bit always_1p[SHAPES_1P] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 0};
    bit always_2p[SHAPES_2P] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 1};
    return TWO_PORT ? always_2p[shape] : always_1p[shape];
  endfunction

  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    localparam int DEPTH = shape_depth(s);
    localparam int WIDTH = shape_width(s);
    localparam bit ALWAYS = shape_always(s);
    localparam int ADDR_W = $clog2(DEPTH);

    logic [WIDTH-1:0] array_data;
    logic [WIDTH-1:0] macro_data;
    logic [WIDTH-1:0] array_data_a;
    logic [WIDTH-1:0] macro_data_a;

    if (TWO_PORT) begin : g_2p
      lmt_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .IHP_MACRO(1'b0),
        .MACRO_ALWAYS(ALWAYS),
        .A_READ(A_READ)
      ) u_array (
        .clk(clk),
        .wr_en(req[s]),
        .wr_addr(addr[s][ADDR_W-1:0]),
        .wr_data(wdata[s][WIDTH-1:0]),
        .rd_en(rd_en[s]),
        .rd_addr(rd_addr[s][ADDR_W-1:0]),
        .rd_data(array_data),
        .rd_a_en(rd_a_en[s]),
        .rd_a_addr(rd_a_addr[s][ADDR_W-1:0]),
        .rd_a_data(array_data_a)
      );

      lmt_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .IHP_MACRO(1'b1),
        .MACRO_ALWAYS(ALWAYS),
        .A_READ(A_READ)
      ) u_macro (
        .clk(clk),
        .wr_en(req[s]),
        .wr_addr(addr[s][ADDR_W-1:0]),
        .wr_data(wdata[s][WIDTH-1:0]),
        .rd_en(rd_en[s]),
        .rd_addr(rd_addr[s][ADDR_W-1:0]),
        .rd_data(macro_data),
        .rd_a_en(rd_a_en[s]),
        .rd_a_addr(rd_a_addr[s][ADDR_W-1:0]),
        .rd_a_data(macro_data_a)
      );
    end else begin : g_1p
      assign array_data_a = '0;
      assign macro_data_a = '0;

      lmt_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .IHP_MACRO(1'b0),
        .MACRO_ALWAYS(ALWAYS)
      ) u_array (
        .clk(clk),
        .req(req[s]),
        .we(we[s]),
        .addr(addr[s][ADDR_W-1:0]),
        .wmask(wmask[s][WIDTH-1:0]),
        .wdata(wdata[s][WIDTH-1:0]),
        .rdata(array_data)
      );

      lmt_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .IHP_MACRO(1'b1),
        .MACRO_ALWAYS(ALWAYS)
      ) u_macro (
        .clk(clk),
        .req(req[s]),
        .we(we[s]),
        .addr(addr[s][ADDR_W-1:0]),
        .wmask(wmask[s][WIDTH-1:0]),
        .wdata(wdata[s][WIDTH-1:0]),
        .rdata(macro_data)
      );
    end

    assign array_rdata[s]   = WIDTH_MAX'(array_data);
    assign macro_rdata[s]   = WIDTH_MAX'(macro_data);
    assign array_rdata_a[s] = WIDTH_MAX'(array_data_a);
    assign macro_rdata_a[s] = WIDTH_MAX'(macro_data_a);
  end

endmodule
