// Yosys turns a register that loads its own output while in reset into an
// asynchronous load from its output, which every formal back end rejects as a
// combinational loop. It is a register with an enable, and this map makes it
// one. Any other asynchronous load is left as it is.
(* techmap_celltype = "$aldff" *)
module aldff_hold_map (
  CLK,
  ALOAD,
  D,
  AD,
  Q
);

  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;
  parameter _TECHMAP_CONNMAP_AD_ = 0;
  parameter _TECHMAP_CONNMAP_Q_ = 0;

  input CLK;
  input ALOAD;
  input [WIDTH-1:0] D;
  input [WIDTH-1:0] AD;
  output [WIDTH-1:0] Q;

  wire _TECHMAP_FAIL_ = _TECHMAP_CONNMAP_AD_ != _TECHMAP_CONNMAP_Q_;

  \$dffe #(
    .WIDTH(WIDTH),
    .CLK_POLARITY(CLK_POLARITY),
    .EN_POLARITY(!ALOAD_POLARITY)
  ) _TECHMAP_REPLACE_ (
    .CLK(CLK),
    .EN(ALOAD),
    .D(D),
    .Q(Q)
  );

endmodule
