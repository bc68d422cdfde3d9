module gfbc_sram_macro_model #(
    parameter int unsigned Words = 64,
    parameter int unsigned Bits = 64,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 A_CLK,
    input  logic                 A_MEN,
    input  logic                 A_WEN,
    input  logic                 A_REN,
    input  logic [AddrWidth-1:0] A_ADDR,
    input  logic [     Bits-1:0] A_DIN,
    input  logic                 A_DLY,
    output logic [     Bits-1:0] A_DOUT,
    input  logic [     Bits-1:0] A_BM,
    // the test port is tied off in this design and is not modelled
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 A_BIST_CLK,
    input  logic                 A_BIST_EN,
    input  logic                 A_BIST_MEN,
    input  logic                 A_BIST_WEN,
    input  logic                 A_BIST_REN,
    input  logic [AddrWidth-1:0] A_BIST_ADDR,
    input  logic [     Bits-1:0] A_BIST_DIN,
    input  logic [     Bits-1:0] A_BIST_BM
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [Bits-1:0] memory_q[Words];
  logic [Bits-1:0] merged;

  assign merged = (memory_q[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  // array
  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory_q[A_ADDR] <= merged;
    end
  end

  // read port, a write with A_REN high reads the new word through
  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_REN) begin
      A_DOUT <= A_WEN ? merged : memory_q[A_ADDR];
    end
  end

  // assertions
`ifndef SYNTHESIS
  DelayTiedHigh :
  assert property (@(posedge A_CLK) A_DLY);
  TestPortOff :
  assert property (@(posedge A_CLK) !A_BIST_EN);
  AddressKnown :
  assert property (@(posedge A_CLK) A_MEN |-> !$isunknown(A_ADDR));
`endif

endmodule
