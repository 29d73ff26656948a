// Two-port RAM wrapper, one write port and one read port, one-cycle read latency
module lmt_ram_2p #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 8,
  parameter bit IHP_MACRO = 1'b0,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic clk,
  input  logic wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [WIDTH-1:0] wr_data,
  input  logic rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem [DEPTH];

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

  logic unused_macro;
  assign unused_macro = IHP_MACRO;

endmodule
