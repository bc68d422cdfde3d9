module gfbc_predict
  import gfbc_pkg::*;
#(
    // the unit has no build option, the port list is common to every unit
    /* verilator lint_off UNUSEDPARAM */
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            block_valid_i,
    // the word address travels with the palette result
    /* verilator lint_off UNUSEDSIGNAL */
    input  block_t          block_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            result_valid_o,
    output predict_result_t result_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Channels = 3;
  localparam int unsigned ChannelLatency = PredictLatency - 1;

  typedef logic [StepCodeWidth-1:0] step_code_t;
  typedef logic [ResidualCodeWidth-1:0] residual_t;
  typedef channel_t [Channels-1:0] channels_t;
  typedef channel_t [BlockPixels-1:0] plane_t;
  typedef residual_t [BlockPixels-1:1] residual_plane_t;
  typedef step_code_t [Channels-1:0] step_code_set_t;

  // channel planes
  plane_t [Channels-1:0] source;

  always_comb begin
    channels_t values;

    for (int unsigned pixel = 0; pixel < BlockPixels; pixel++) begin
      values = channels_t'(block_i.pixel[pixel]);
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        source[channel][pixel] = values[channel];
      end
    end
  end

  // dpcm chains, one per channel
  logic            [Channels-1:0] channel_valid;
  channels_t                      channel_base;
  step_code_set_t                 channel_step;
  residual_plane_t [Channels-1:0] channel_residual;
  error_t          [Channels-1:0] channel_error;

  for (genvar channel = 0; channel < Channels; channel++) begin : gen_channel
    gfbc_predict_channel #(
        .Latency(ChannelLatency)
    ) u_channel (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .valid_i   (block_valid_i),
        .source_i  (source[channel]),
        .valid_o   (channel_valid[channel]),
        .base_o    (channel_base[channel]),
        .step_o    (channel_step[channel]),
        .residual_o(channel_residual[channel]),
        .error_o   (channel_error[channel])
    );
  end

  // block sum and codes
  gfbc_predict_result u_result (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .valid_i       (channel_valid),
      .base_i        (channel_base),
      .step_i        (channel_step),
      .residual_i    (channel_residual),
      .error_i       (channel_error),
      .result_valid_o(result_valid_o),
      .result_o      (result_o)
  );

`ifndef SYNTHESIS
  // blocks in flight
  // a shift register in place of $past, whose cost in verilator grows with the clock count
  logic [PredictLatency-1:0] block_history_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      block_history_q <= '0;
    end else begin
      block_history_q <= {block_history_q[PredictLatency-2:0], block_valid_i};
    end
  end

  // assertions
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  BlockSpacing :
  assert property (@(posedge clk_i) disable iff (!rst_n) block_valid_i |=> !block_valid_i);

  ResultLatency :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    block_valid_i |-> ##PredictLatency result_valid_o);

  ResultOrigin :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    result_valid_o |-> block_history_q[PredictLatency-1]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
