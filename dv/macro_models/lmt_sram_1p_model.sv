// Own behavioral model of the SG13G2 macro interface for simulation

// One-port SRAM with a bit write mask and a one-cycle read. DOUT changes only
// on a read and holds otherwise. The wrappers tie off the BIST port and A_DLY,
// so the model checks those ties instead of modelling the BIST mux.
module lmt_sram_1p_model #(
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
  input logic [DATA_W-1:0] A_BIST_BM
);

  logic [DATA_W-1:0] mem[2**ADDR_W];
  logic [DATA_W-1:0] merged;

  assign merged = (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      mem[A_ADDR] <= merged;
    end

    // a read with a write is a write-through
    if (A_MEN && A_REN) begin
      A_DOUT <= A_WEN ? merged : mem[A_ADDR];
    end
  end

  // tie-offs
  always_ff @(posedge A_CLK) begin
    assert (A_DLY == 1'b1)
    else $error("%m: A_DLY must be tied to 1");
    assert (A_BIST_EN == 1'b0)
    else $error("%m: BIST mode is not modelled");
  end

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule
