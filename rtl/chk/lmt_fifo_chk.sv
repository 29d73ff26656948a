// FIFO handshake and occupancy checks
module lmt_fifo_chk #(
  parameter  int WIDTH = 32,
  parameter  int DEPTH = 4,
  localparam int CNT_W = $clog2(DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,
  input logic in_valid,
  input logic in_ready,
  input logic [WIDTH-1:0] in_data,
  input logic out_valid,
  input logic out_ready,
  input logic [WIDTH-1:0] out_data,
  input logic [CNT_W-1:0] count
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // occupancy bounds
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count <= CNT_W'(DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid == (count != '0));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_ready == (count != CNT_W'(DEPTH)));

  // head entry holds until popped
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // upstream keeps a refused push
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

endmodule

bind lmt_fifo lmt_fifo_chk #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_lmt_fifo_chk (
  .clk(clk),
  .rst_n(rst_n),
  .in_valid(in_valid),
  .in_ready(in_ready),
  .in_data(in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data(out_data),
  .count(count)
);
