// Single-port RAM wrapper with one-cycle read latency and a bit write mask
module lmt_ram_1p #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 8,
  parameter bit IHP_MACRO = 1'b0,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic clk,
  input  logic req,
  input  logic we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0] wmask,
  input  logic [WIDTH-1:0] wdata,
  output logic [WIDTH-1:0] rdata
);

  // behavioral array, also the model used for the IHP build until macros are mapped
  logic [WIDTH-1:0] mem [DEPTH];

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

  logic unused_macro;
  assign unused_macro = IHP_MACRO;

endmodule
