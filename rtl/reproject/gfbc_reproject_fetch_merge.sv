module gfbc_reproject_fetch_merge
  import gfbc_reproject_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // group valid and channel events
    input logic                group_valid_i,
    input logic [Channels-1:0] window_error_i,
    input logic [Channels-1:0] late_i,

    // filter
    output logic taps_valid_o,
    output logic window_error_o,
    output logic late_o
);

  logic [LookaheadClocks-1:0] valid_q;

  // group valid, carried to the filter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LookaheadClocks-2:0], group_valid_i};
    end
  end

  assign taps_valid_o = valid_q[LookaheadClocks-1];

  // events of the three channels
  assign window_error_o = |window_error_i;
  assign late_o = |late_i;

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  TapsFollowGroup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_i |-> ##LookaheadClocks taps_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
