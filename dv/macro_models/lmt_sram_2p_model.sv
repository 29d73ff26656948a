// Own behavioral model of the SG13G2 macro interface for simulation

// Two-port SRAM, two read-write ports on one array, each with a bit write
// mask and a one-cycle read. Both ports are clocked by A_CLK and the model
// checks that B_CLK follows it, which is how the wrappers connect them. The
// macro has no collision logic, so an access of one address from both ports
// in one cycle with a write in it is an error here and a read gives X.
module lmt_sram_2p_model #(
  parameter int ADDR_W = 9,
  parameter int DATA_W = 8
) (
  input logic A_CLK,
  input logic A_MEN,
  input logic A_WEN,
  input logic A_REN,
  input logic [ADDR_W-1:0] A_ADDR,
  input logic [DATA_W-1:0] A_DIN,
  input logic A_DLY,
  output logic [DATA_W-1:0] A_DOUT,
  input logic [DATA_W-1:0] A_BM,
  input logic A_BIST_CLK,
  input logic A_BIST_EN,
  input logic A_BIST_MEN,
  input logic A_BIST_WEN,
  input logic A_BIST_REN,
  input logic [ADDR_W-1:0] A_BIST_ADDR,
  input logic [DATA_W-1:0] A_BIST_DIN,
  input logic [DATA_W-1:0] A_BIST_BM,
  input logic B_CLK,
  input logic B_MEN,
  input logic B_WEN,
  input logic B_REN,
  input logic [ADDR_W-1:0] B_ADDR,
  input logic [DATA_W-1:0] B_DIN,
  input logic B_DLY,
  output logic [DATA_W-1:0] B_DOUT,
  input logic [DATA_W-1:0] B_BM,
  input logic B_BIST_CLK,
  input logic B_BIST_EN,
  input logic B_BIST_MEN,
  input logic B_BIST_WEN,
  input logic B_BIST_REN,
  input logic [ADDR_W-1:0] B_BIST_ADDR,
  input logic [DATA_W-1:0] B_BIST_DIN,
  input logic [DATA_W-1:0] B_BIST_BM
);

  logic [DATA_W-1:0] mem[2**ADDR_W];
  logic [DATA_W-1:0] a_merged;
  logic [DATA_W-1:0] b_merged;
  logic collision;

  assign a_merged  = (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
  assign b_merged  = (mem[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
  assign collision = A_MEN && B_MEN && (A_ADDR == B_ADDR) && (A_WEN || B_WEN);

  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      mem[A_ADDR] <= a_merged;
    end
    if (B_MEN && B_WEN) begin
      mem[B_ADDR] <= b_merged;
    end

    // a read with a write on its own port is a write-through
    if (A_MEN && A_REN) begin
      A_DOUT <= collision ? 'x : (A_WEN ? a_merged : mem[A_ADDR]);
    end
    if (B_MEN && B_REN) begin
      B_DOUT <= collision ? 'x : (B_WEN ? b_merged : mem[B_ADDR]);
    end
  end

  // tie-offs and collisions
  always_ff @(posedge A_CLK) begin
    assert (B_CLK == A_CLK)
    else $error("%m: B_CLK must be the clock of port A");
    assert (A_DLY == 1'b1 && B_DLY == 1'b1)
    else $error("%m: A_DLY and B_DLY must be tied to 1");
    assert (A_BIST_EN == 1'b0 && B_BIST_EN == 1'b0)
    else $error("%m: BIST mode is not modelled");
    assert (!collision)
    else $error("%m: both ports access address %0d in one cycle with a write", A_ADDR);
  end

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM, B_BIST_CLK, B_BIST_MEN, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR,
                         B_BIST_DIN, B_BIST_BM};

endmodule
