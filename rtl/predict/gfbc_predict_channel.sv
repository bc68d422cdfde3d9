module gfbc_predict_channel
  import gfbc_pkg::*;
#(
    parameter int unsigned Latency = PredictLatency - 1
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                valid_i,
    input  channel_t [  BlockPixels-1:0]                        source_i,
    output logic                                                valid_o,
    output channel_t                                            base_o,
    output logic     [StepCodeWidth-1:0]                        step_o,
    output logic     [  BlockPixels-1:1][ResidualCodeWidth-1:0] residual_o,
    output error_t                                              error_o
);

  localparam int unsigned Chains = 2;
  localparam int unsigned Steps = BlockCols;
  localparam int unsigned PendingDepth = BlockCols - 1;
  localparam int unsigned Stages = Steps + 3;
  // input, step code and first bounds
  localparam int unsigned LeadLatency = 3;
  localparam int unsigned SquareWidth = 2 * ChannelWidth;

  typedef logic [StepCodeWidth-1:0] step_code_t;
  typedef logic [StepSizeWidth-1:0] step_size_t;
  typedef logic [StepLevelWidth-1:0] level_t;
  typedef logic [ResidualCodeWidth-1:0] residual_t;
  typedef logic [ChannelWidth:0] sum_t;
  typedef logic [SquareWidth-1:0] square_t;
  typedef channel_t [BlockPixels-1:0] plane_t;
  typedef residual_t [BlockPixels-1:1] residual_plane_t;

  localparam channel_t ChannelMax = '1;
  localparam int unsigned ChannelErrorMax = (BlockPixels - 1) * ChannelMax * ChannelMax;
  localparam int unsigned ChannelErrorWidth = $clog2(ChannelErrorMax + 1);

  typedef logic [ChannelErrorWidth-1:0] channel_error_t;

  typedef enum logic [ResidualCodeWidth-1:0] {
    ResidualPlusOne    = 2'b00,
    ResidualPlusThree  = 2'b01,
    ResidualMinusOne   = 2'b10,
    ResidualMinusThree = 2'b11
  } residual_e;

  // bounds of the source for the residual decisions
  typedef struct packed {
    channel_t above;
    channel_t source;
    channel_t below;
  } bounds_t;

  typedef struct packed {
    channel_t                    prediction;
    bounds_t                     bounds;
    channel_t [PendingDepth-1:0] pending;
    channel_t                    coded_source;
    square_t                     square;
  } chain_t;

  typedef struct packed {
    channel_t            base;
    step_code_t          code;
    step_size_t          size;
    level_t              triple;
    chain_t [Chains-1:0] chain;
    residual_plane_t     residual;
    channel_error_t      error;
  } stage_t;

  typedef struct packed {
    residual_t residual;
    channel_t  recon;
  } quantized_t;

  if (Latency != LeadLatency + Stages - 1) begin : gen_bad_latency
    $error("gfbc_predict_channel: pipeline depth does not match Latency");
  end
  if (ErrorWidth < ChannelErrorWidth) begin : gen_bad_width
    $error("gfbc_predict_channel: ErrorWidth too small for the channel sum");
  end

  // the top chain codes pixels 1 to 7, the bottom chain pixels 8 to 15, both from pixel 0
  function automatic int unsigned chain_first(int unsigned chain);
    return (chain == 0) ? 1 : BlockCols;
  endfunction

  function automatic int unsigned chain_steps(int unsigned chain);
    return (chain == 0) ? BlockCols - 1 : BlockCols;
  endfunction

  function automatic int unsigned chain_parent(int unsigned pixel);
    return (pixel == BlockCols) ? 0 : pixel - 1;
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
        if (spread > ChannelWidth'(OuterLevel[candidate])) begin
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

  // the bounds are clamped to the channel range, which keeps every decision an 8 bit compare
  function automatic bounds_t source_bounds(channel_t source, step_size_t size);
    sum_t twice;
    sum_t above;
    sum_t below;
    bounds_t result;

    twice = sum_t'({size, 1'b0});
    above = sum_t'(source) - twice;
    below = sum_t'(source) + twice;
    result.above = above[ChannelWidth] ? '0 : above[ChannelWidth-1:0];
    result.source = source;
    result.below = below[ChannelWidth] ? ChannelMax : below[ChannelWidth-1:0];
    return result;
  endfunction

  // one dpcm step, the compares and the four clamped candidates side by side
  function automatic quantized_t quantize(channel_t prediction, bounds_t bounds, step_size_t size,
                                          level_t triple);
    sum_t plus_one;
    sum_t plus_three;
    sum_t minus_one;
    sum_t minus_three;
    quantized_t result;

    plus_one = sum_t'(prediction) + sum_t'(size);
    plus_three = sum_t'(prediction) + sum_t'(triple);
    minus_one = sum_t'(prediction) - sum_t'(size);
    minus_three = sum_t'(prediction) - sum_t'(triple);

    if (prediction < bounds.above) begin
      result.residual = ResidualPlusThree;
      result.recon = plus_three[ChannelWidth] ? ChannelMax : plus_three[ChannelWidth-1:0];
    end else if (prediction <= bounds.source) begin
      result.residual = ResidualPlusOne;
      result.recon = plus_one[ChannelWidth] ? ChannelMax : plus_one[ChannelWidth-1:0];
    end else if (prediction <= bounds.below) begin
      result.residual = ResidualMinusOne;
      result.recon = minus_one[ChannelWidth] ? '0 : minus_one[ChannelWidth-1:0];
    end else begin
      result.residual = ResidualMinusThree;
      result.recon = minus_three[ChannelWidth] ? '0 : minus_three[ChannelWidth-1:0];
    end
    return result;
  endfunction

  function automatic square_t square(channel_t recon, channel_t source);
    channel_t magnitude;

    magnitude = (recon > source) ? recon - source : source - recon;
    return square_t'(magnitude) * square_t'(magnitude);
  endfunction

  // valid bits
  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

  // input register
  plane_t load_q;

  always_ff @(posedge clk_i) begin
    load_q <= source_i;
  end

  // step code
  plane_t     code_source_q;
  step_code_t code_d;
  step_code_t code_q;

  assign code_d = step_code(load_q);

  always_ff @(posedge clk_i) begin
    code_source_q <= load_q;
    code_q <= code_d;
  end

  // first bounds
  stage_t [Stages-1:0] stage_q;
  stage_t              start_d;

  always_comb begin
    int unsigned pixel;

    start_d = '0;
    start_d.base = code_source_q[0];
    start_d.code = code_q;
    start_d.size = StepSize[code_q];
    start_d.triple = OuterLevel[code_q];
    for (int unsigned chain = 0; chain < Chains; chain++) begin
      start_d.chain[chain].prediction = code_source_q[0];
      start_d.chain[chain].bounds =
          source_bounds(code_source_q[chain_first(chain)], StepSize[code_q]);
      for (int unsigned slot = 0; slot < PendingDepth; slot++) begin
        pixel = chain_first(chain) + slot + 1;
        if (slot + 1 < chain_steps(chain)) begin
          start_d.chain[chain].pending[slot] = code_source_q[pixel];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[0] <= start_d;
  end

  // dpcm steps and error sums
  // stage k holds the predictions and bounds of step k, the squares of step k - 2 and the sum
  // of the squares before them. pending sources shift in zeros and an ended chain leaves its
  // fields at zero, so synthesis removes every register that no later clock reads.
  for (genvar stage = 0; stage < Stages - 1; stage++) begin : gen_stage
    stage_t stage_d;

    always_comb begin
      quantized_t quantized;

      stage_d = stage_q[stage];
      for (int unsigned chain = 0; chain < Chains; chain++) begin
        stage_d.chain[chain] = '0;

        if (stage < chain_steps(chain)) begin
          quantized = quantize(
            stage_q[stage].chain[chain].prediction,
            stage_q[stage].chain[chain].bounds,
            stage_q[stage].size,
            stage_q[stage].triple
          );
          stage_d.chain[chain].prediction = quantized.recon;
          stage_d.chain[chain].coded_source = stage_q[stage].chain[chain].bounds.source;
          stage_d.residual[chain_first(chain)+stage] = quantized.residual;
          if (stage + 1 < chain_steps(chain)) begin
            stage_d.chain[chain].bounds =
                source_bounds(stage_q[stage].chain[chain].pending[0], stage_q[stage].size);
            stage_d.chain[chain].pending = stage_q[stage].chain[chain].pending >> ChannelWidth;
          end
        end

        if (stage >= 1 && stage <= chain_steps(chain)) begin
          stage_d.chain[chain].square = square(stage_q[stage].chain[chain].prediction,
                                               stage_q[stage].chain[chain].coded_source);
        end

        if (stage >= 2 && stage <= chain_steps(chain) + 1) begin
          stage_d.error = stage_d.error + channel_error_t'(stage_q[stage].chain[chain].square);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      stage_q[stage+1] <= stage_d;
    end
  end

  // result
  assign base_o = stage_q[Stages-1].base;
  assign step_o = stage_q[Stages-1].code;
  assign residual_o = stage_q[Stages-1].residual;
  assign error_o = error_t'(stage_q[Stages-1].error);

`ifndef SYNTHESIS
  // assertions
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  OutputLatency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##Latency valid_o);

  OutputKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {base_o, step_o, residual_o, error_o}
  ));

  FlatChannelExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && (step_o == '0) |-> (error_o == '0));

  ErrorInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> (error_o <= error_t'(ChannelErrorMax)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
