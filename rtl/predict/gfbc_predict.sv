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
  localparam int unsigned StepsPerClock = 2;
  localparam int unsigned ChainClocks = BlockCols / StepsPerClock;
  localparam int unsigned ErrorLatency = 4;
  localparam int unsigned Latency = 2 + ChainClocks + ErrorLatency;
  localparam int unsigned DifferenceWidth = ChannelWidth + 2;

  typedef logic [StepCodeWidth-1:0] step_code_t;
  typedef logic [StepSizeWidth-1:0] step_size_t;
  typedef logic [StepLevelWidth-1:0] level_t;
  typedef logic [ResidualCodeWidth-1:0] residual_t;
  typedef logic signed [DifferenceWidth-1:0] difference_t;
  typedef logic [ChannelWidth:0] sum_t;
  typedef channel_t [Channels-1:0] channels_t;
  typedef channel_t [BlockPixels-1:0] plane_t;
  typedef residual_t [BlockPixels-1:1] residual_plane_t;
  typedef step_code_t [Channels-1:0] step_code_set_t;
  typedef residual_t [Channels-1:0] residual_set_t;

  typedef enum logic [ResidualCodeWidth-1:0] {
    ResidualPlusOne    = 2'b00,
    ResidualPlusThree  = 2'b01,
    ResidualMinusOne   = 2'b10,
    ResidualMinusThree = 2'b11
  } residual_e;

  typedef struct packed {
    step_code_t      code;
    step_size_t      size;
    level_t          triple;
    plane_t          source;
    plane_t          recon;
    residual_plane_t residual;
  } chain_t;

  typedef struct packed {
    residual_t residual;
    channel_t  recon;
  } quantized_t;

  typedef struct packed {
    pixel_t                            base;
    step_codes_t                       step;
    residual_codes_t [BlockPixels-1:1] residual;
  } coded_t;

  localparam channel_t ChannelMax = '1;

  if (Latency != PredictLatency) begin : gen_bad_latency
    $error("gfbc_predict: pipeline depth does not match PredictLatency");
  end

  // top chain runs 0, 1 .. 7, bottom chain runs 0, 8, 9 .. 15
  function automatic int unsigned chain_parent(int unsigned pixel);
    return (pixel == BlockCols) ? 0 : pixel - 1;
  endfunction

  function automatic level_t threshold(step_code_t code);
    return OuterLevel[code];
  endfunction

  // each difference is compared with every threshold and the flags are ored, which is
  // faster than a maximum tree and gives the same count of thresholds below the maximum
  function automatic step_code_t step_code(plane_t values);
    channel_t spread;
    logic [StepCodes-2:0] exceeded;
    step_code_t code;

    exceeded = '0;
    for (int unsigned pixel = 1; pixel < BlockPixels; pixel++) begin
      if (values[pixel] > values[chain_parent(pixel)]) begin
        spread = values[pixel] - values[chain_parent(pixel)];
      end else begin
        spread = values[chain_parent(pixel)] - values[pixel];
      end
      for (int unsigned candidate = 0; candidate < StepCodes - 1; candidate++) begin
        if (spread > ChannelWidth'(threshold(step_code_t'(candidate)))) begin
          exceeded[candidate] = 1'b1;
        end
      end
    end

    code = '0;
    for (int unsigned candidate = 0; candidate < StepCodes - 1; candidate++) begin
      code = code + step_code_t'(exceeded[candidate]);
    end
    return code;
  endfunction

  // the four reconstructions are formed beside the compare, not after it
  function automatic quantized_t quantize(channel_t prediction, channel_t source, step_size_t size,
                                          level_t triple);
    difference_t difference;
    difference_t twice;
    difference_t above;
    difference_t below;
    difference_t minus_one;
    difference_t minus_three;
    sum_t plus_one;
    sum_t plus_three;
    quantized_t result;

    difference = difference_t'(source) - difference_t'(prediction);
    twice = difference_t'({size, 1'b0});
    above = difference - twice;
    below = difference + twice;

    plus_one = sum_t'(prediction) + sum_t'(size);
    plus_three = sum_t'(prediction) + sum_t'(triple);
    minus_one = difference_t'(prediction) - difference_t'(size);
    minus_three = difference_t'(prediction) - difference_t'(triple);

    if (!above[DifferenceWidth-1] && (above != '0)) begin
      result.residual = ResidualPlusThree;
      result.recon = plus_three[ChannelWidth] ? ChannelMax : plus_three[ChannelWidth-1:0];
    end else if (!difference[DifferenceWidth-1]) begin
      result.residual = ResidualPlusOne;
      result.recon = plus_one[ChannelWidth] ? ChannelMax : plus_one[ChannelWidth-1:0];
    end else if (!below[DifferenceWidth-1]) begin
      result.residual = ResidualMinusOne;
      result.recon = minus_one[DifferenceWidth-1] ? '0 : minus_one[ChannelWidth-1:0];
    end else begin
      result.residual = ResidualMinusThree;
      result.recon = minus_three[DifferenceWidth-1] ? '0 : minus_three[ChannelWidth-1:0];
    end
    return result;
  endfunction

  // input register
  logic load_valid_q;
  plane_t [Channels-1:0] load_source_d;
  plane_t [Channels-1:0] load_source_q;

  always_comb begin
    channels_t values;

    for (int unsigned pixel = 0; pixel < BlockPixels; pixel++) begin
      values = channels_t'(block_i.pixel[pixel]);
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        load_source_d[channel][pixel] = values[channel];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= block_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    load_source_q <= load_source_d;
  end

  // step code
  logic [ChainClocks:0] chain_valid_q;
  chain_t [ChainClocks:0][Channels-1:0] chain_q;
  chain_t [Channels-1:0] start_d;

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      start_d[channel].code = step_code(load_source_q[channel]);
      start_d[channel].size = StepSize[start_d[channel].code];
      start_d[channel].triple = threshold(start_d[channel].code);
      start_d[channel].source = load_source_q[channel];
      start_d[channel].recon = load_source_q[channel];
      start_d[channel].residual = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid_q[0] <= 1'b0;
    end else begin
      chain_valid_q[0] <= load_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    chain_q[0] <= start_d;
  end

  // dpcm chains
  for (genvar clock = 0; clock < ChainClocks; clock++) begin : gen_chain
    chain_t [Channels-1:0] chain_d;

    always_comb begin
      int unsigned step;
      int unsigned pixel;
      channel_t    prediction;
      quantized_t  quantized;

      chain_d = chain_q[clock];
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        for (int unsigned offset = 0; offset < StepsPerClock; offset++) begin
          step  = clock * StepsPerClock + offset;

          // top row, seven steps
          pixel = step + 1;
          if (pixel < BlockCols) begin
            prediction = chain_d[channel].recon[chain_parent(pixel)];
            quantized = quantize(
              prediction,
              chain_d[channel].source[pixel],
              chain_d[channel].size,
              chain_d[channel].triple
            );
            chain_d[channel].recon[pixel] = quantized.recon;
            chain_d[channel].residual[pixel] = quantized.residual;
          end

          // bottom row, eight steps
          pixel = BlockCols + step;
          prediction = chain_d[channel].recon[chain_parent(pixel)];
          quantized = quantize(
            prediction,
            chain_d[channel].source[pixel],
            chain_d[channel].size,
            chain_d[channel].triple
          );
          chain_d[channel].recon[pixel] = quantized.recon;
          chain_d[channel].residual[pixel] = quantized.residual;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        chain_valid_q[clock+1] <= 1'b0;
      end else begin
        chain_valid_q[clock+1] <= chain_valid_q[clock];
      end
    end

    always_ff @(posedge clk_i) begin
      chain_q[clock+1] <= chain_d;
    end
  end

  // codes and error planes
  chain_t [Channels-1:0] chain_end;
  coded_t coded;
  plane_t [Channels-1:0] error_source;
  plane_t [Channels-1:0] error_recon;

  assign chain_end = chain_q[ChainClocks];

  always_comb begin
    channels_t base;
    step_code_set_t step;
    residual_set_t residual;

    for (int unsigned channel = 0; channel < Channels; channel++) begin
      base[channel] = chain_end[channel].source[0];
      step[channel] = chain_end[channel].code;
      error_source[channel] = chain_end[channel].source;
      error_recon[channel] = chain_end[channel].recon;
    end
    coded.base = pixel_t'(base);
    coded.step = step_codes_t'(step);

    for (int unsigned pixel = 1; pixel < BlockPixels; pixel++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        residual[channel] = chain_end[channel].residual[pixel];
      end
      coded.residual[pixel] = residual_codes_t'(residual);
    end
  end

  // error sum
  logic   error_valid;
  coded_t error_coded;
  error_t error;

  gfbc_predict_error #(
      .Channels  (Channels),
      .Latency   (ErrorLatency),
      .sideband_t(coded_t)
  ) u_error (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .valid_i   (chain_valid_q[ChainClocks]),
      .source_i  (error_source),
      .recon_i   (error_recon),
      .sideband_i(coded),
      .valid_o   (error_valid),
      .error_o   (error),
      .sideband_o(error_coded)
  );

  // result
  assign result_valid_o = error_valid;

  always_comb begin
    result_o.base = error_coded.base;
    result_o.step = error_coded.step;
    result_o.residual = error_coded.residual;
    result_o.error = error;
  end

`ifndef SYNTHESIS
  // assertions
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  BlockSpacing :
  assert property (@(posedge clk_i) disable iff (!rst_n) block_valid_i |=> !block_valid_i);

  ResultLatency :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    block_valid_i |-> ##PredictLatency result_valid_o);

  ResultOrigin :
  assert property (@(posedge clk_i) disable iff (!rst_n) result_valid_o |-> $past(
      block_valid_i, PredictLatency
  ));

  ResultKnown :
  assert property (@(posedge clk_i) disable iff (!rst_n) result_valid_o |-> !$isunknown(result_o));

  FlatBlockExact :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    result_valid_o && (result_o.step == '0) |-> (result_o.error == '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
