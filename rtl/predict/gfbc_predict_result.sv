module gfbc_predict_result
  import gfbc_pkg::*;
#(
    localparam int unsigned Channels = 3
) (
    input  logic                                                                     clk_i,
    input  logic                                                                     rst_ni,
    input  logic            [Channels-1:0]                                           valid_i,
    input  channel_t        [Channels-1:0]                                           base_i,
    input  logic            [Channels-1:0][StepCodeWidth-1:0]                        step_i,
    input  logic            [Channels-1:0][  BlockPixels-1:1][ResidualCodeWidth-1:0] residual_i,
    input  error_t          [Channels-1:0]                                           error_i,
    output logic                                                                     result_valid_o,
    output predict_result_t                                                          result_o
);

  typedef logic [ResidualCodeWidth-1:0] residual_t;
  typedef residual_t [Channels-1:0] residual_set_t;

  // block sum and codes
  logic            result_valid_q;
  predict_result_t result_d;
  predict_result_t result_q;

  always_comb begin
    residual_set_t residual;

    result_d.base = pixel_t'(base_i);
    result_d.step = step_codes_t'(step_i);
    for (int unsigned pixel = 1; pixel < BlockPixels; pixel++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        residual[channel] = residual_i[channel][pixel];
      end
      result_d.residual[pixel] = residual_codes_t'(residual);
    end

    result_d.error = '0;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      result_d.error = result_d.error + error_i[channel];
    end
  end

  // the channels run in step, so the first one marks the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= valid_i[0];
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  ChannelsAligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i == '0 || valid_i == '1);

  ResultKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> !$isunknown(result_o));

  FlatBlockExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o && (result_o.step == '0) |-> (result_o.error == '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
