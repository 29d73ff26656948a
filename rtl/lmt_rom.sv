// ROM wrapper over a generated constant table, one-cycle read latency
module lmt_rom #(
  parameter int DEPTH = 1024,
  parameter int WIDTH = 10,
  parameter logic [DEPTH*WIDTH-1:0] CONTENT = '0,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk,
  input logic rd_en,
  input logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0] rd_data
);

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= CONTENT[rd_addr*WIDTH+:WIDTH];
    end
  end

endmodule
