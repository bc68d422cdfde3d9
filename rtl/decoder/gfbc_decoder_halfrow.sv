module gfbc_decoder_halfrow
  import gfbc_pkg::*;
#(
    parameter int unsigned BottomCopies = 2
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  word_t                     word_i,
    input  logic   [BottomCopies-1:0] bottom_i,
    output logic                      valid_o,
    output pixel_t [   BlockCols-1:0] pixel_o
);

  localparam int unsigned ColumnsPerCopy = BlockCols / BottomCopies;
  localparam int unsigned StepsPerStage = 2;
  localparam int unsigned Stages = BlockCols / StepsPerStage;
  localparam int unsigned SumWidth = ChannelWidth + 2;

  typedef logic [SumWidth-1:0] sum_t;

  typedef struct packed {
    logic predictive;
    step_codes_t step;
    residual_codes_t [BlockCols-1:0] residual;
    pixel_t [BlockCols-1:0] pixel;
  } chain_t;

  // one dpcm step of one channel, clamped to the channel range
  function automatic channel_t decode_channel(channel_t previous, logic [2:0] step,
                                              logic [1:0] code);
    sum_t magnitude;
    sum_t sum;
    magnitude = code[0] ? sum_t'(OuterLevel[step]) : sum_t'(StepSize[step]);
    if (code[1]) begin
      sum = sum_t'(previous) - magnitude;
    end else begin
      sum = sum_t'(previous) + magnitude;
    end
    if (sum[SumWidth-1]) begin
      return '0;
    end
    if (sum[ChannelWidth]) begin
      return '1;
    end
    return sum[ChannelWidth-1:0];
  endfunction

  function automatic pixel_t decode_pixel(pixel_t previous, step_codes_t step,
                                          residual_codes_t code);
    pixel_t result;
    result.red   = decode_channel(previous.red, step.red, code.red);
    result.green = decode_channel(previous.green, step.green, code.green);
    result.blue  = decode_channel(previous.blue, step.blue, code.blue);
    return result;
  endfunction

  // the mode is read from the predictive view and its reserved bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  palette_word_t                  palette_word;
  predict_word_t                  predict_word;
  /* verilator lint_on UNUSEDSIGNAL */
  palette_index_t [BlockCols-1:0] palette_index;
  chain_t                         chain_start;
  chain_t                         chain_next    [Stages];
  chain_t                         chain_q       [Stages];
  logic           [   Stages-1:0] valid_q;

  assign palette_word = palette_word_t'(word_i);
  assign predict_word = predict_word_t'(word_i);

  if (BottomCopies == 0 || BlockCols % BottomCopies != 0) begin : gen_bad_copies
    $error("gfbc_decoder_halfrow: BottomCopies must divide the block width");
  end

  // half-row fields, each copy of the line select steering its own group of columns
  always_comb begin
    int column;

    for (int copy = 0; copy < BottomCopies; copy++) begin
      for (int member = 0; member < ColumnsPerCopy; member++) begin
        column = copy * ColumnsPerCopy + member;
        if (bottom_i[copy]) begin
          palette_index[column] = palette_word.index[BlockCols+column];
          chain_start.residual[column] = predict_word.residual[BlockCols+column];
        end else if (column == 0) begin
          palette_index[column] = '0;
          chain_start.residual[column] = '0;
        end else begin
          palette_index[column] = palette_word.index[column];
          chain_start.residual[column] = predict_word.residual[column];
        end
      end
    end
  end

  // palette lookup
  always_comb begin
    chain_start.predictive = predict_word.mode == ModePredict;
    chain_start.step = predict_word.step;
    for (int column = 0; column < BlockCols; column++) begin
      chain_start.pixel[column] = palette_word.entry[palette_index[column]];
    end
  end

  // dpcm chain, two steps a clock
  always_comb begin
    chain_next[0] = chain_start;
    if (chain_start.predictive) begin
      if (bottom_i[0]) begin
        chain_next[0].pixel[0] =
            decode_pixel(predict_word.base, chain_start.step, chain_start.residual[0]);
      end else begin
        chain_next[0].pixel[0] = predict_word.base;
      end
      chain_next[0].pixel[1] =
          decode_pixel(chain_next[0].pixel[0], chain_start.step, chain_start.residual[1]);
    end
  end

  for (genvar stage = 1; stage < Stages; stage++) begin : gen_chain
    localparam int unsigned First = stage * StepsPerStage;

    always_comb begin
      chain_next[stage] = chain_q[stage-1];
      if (chain_q[stage-1].predictive) begin
        chain_next[stage].pixel[First] =
            decode_pixel(chain_q[stage-1].pixel[First-1], chain_q[stage-1].step,
                         chain_q[stage-1].residual[First]);
        chain_next[stage].pixel[First+1] =
            decode_pixel(chain_next[stage].pixel[First], chain_q[stage-1].step,
                         chain_q[stage-1].residual[First+1]);
      end
    end
  end

  // stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // the chain registers load in every clock and only the valid bits mark a half row
  always_ff @(posedge clk_i) begin
    chain_q <= chain_next;
  end

  assign valid_o = valid_q[Stages-1];
  assign pixel_o = chain_q[Stages-1].pixel;

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */

  // reference decode, one pixel after the other in integer arithmetic
  typedef pixel_t [BlockCols-1:0] half_row_t;

  function automatic channel_t reference_channel(channel_t previous, logic [2:0] step,
                                                 logic [1:0] code);
    int level;
    int value;
    level = code[0] ? 3 * int'(StepSize[step]) : int'(StepSize[step]);
    value = code[1] ? int'(previous) - level : int'(previous) + level;
    if (value < 0) begin
      value = 0;
    end
    if (value > 255) begin
      value = 255;
    end
    return channel_t'(value);
  endfunction

  function automatic half_row_t reference_half_row(word_t word, logic bottom);
    // the mode is read from the predictive view and its reserved bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    palette_word_t palette;
    predict_word_t predict;
    /* verilator lint_on UNUSEDSIGNAL */
    half_row_t result;
    pixel_t previous;
    int pixel;
    palette  = palette_word_t'(word);
    predict  = predict_word_t'(word);
    previous = predict.base;
    for (int column = 0; column < BlockCols; column++) begin
      pixel = bottom ? BlockCols + column : column;
      if (predict.mode != ModePredict && pixel == 0) begin
        result[column] = palette.entry[0];
      end else if (predict.mode != ModePredict) begin
        result[column] = palette.entry[palette.index[pixel]];
      end else if (pixel == 0) begin
        result[column] = predict.base;
      end else begin
        result[column].red =
            reference_channel(previous.red, predict.step.red, predict.residual[pixel].red);
        result[column].green =
            reference_channel(previous.green, predict.step.green, predict.residual[pixel].green);
        result[column].blue =
            reference_channel(previous.blue, predict.step.blue, predict.residual[pixel].blue);
      end
      previous = result[column];
    end
    return result;
  endfunction

  // a reserved mode decodes as a palette and is replaced by the fill color downstream
  OutputMatchesReference :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> pixel_o == reference_half_row(
      $past(word_i, Stages), $past(bottom_i[0], Stages)
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
