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
  typedef residual_t [Channels-1:0] residual_set_t;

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
  logic            result_valid_q;
  predict_result_t result_d;
  predict_result_t result_q;

  always_comb begin
    residual_set_t residual;

    result_d.base = pixel_t'(channel_base);
    result_d.step = step_codes_t'(channel_step);
    for (int unsigned pixel = 1; pixel < BlockPixels; pixel++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        residual[channel] = channel_residual[channel][pixel];
      end
      result_d.residual[pixel] = residual_codes_t'(residual);
    end

    result_d.error = '0;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      result_d.error = result_d.error + channel_error[channel];
    end
  end

  // the channels run in step, so the first one marks the result
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= channel_valid[0];
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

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

  ChannelsAligned :
  assert property (@(posedge clk_i) disable iff (!rst_n) channel_valid == '0 || channel_valid == '1);

  ResultLatency :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    block_valid_i |-> ##PredictLatency result_valid_o);

  ResultOrigin :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    result_valid_o |-> block_history_q[PredictLatency-1]);

  ResultKnown :
  assert property (@(posedge clk_i) disable iff (!rst_n) result_valid_o |-> !$isunknown(result_o));

  FlatBlockExact :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    result_valid_o && (result_o.step == '0) |-> (result_o.error == '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
