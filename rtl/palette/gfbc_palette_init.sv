module gfbc_palette_init
  import gfbc_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        block_valid_i,
    input  pixel_t    [BlockPixels-1:0] pixel_i,
    input  pixel_t    [BlockPixels-1:0] held_pixel_i,
    output logic                        centroid_valid_o,
    output centroid_t [PaletteSize-1:0] centroid_o
);

  localparam int unsigned Channels = 3;
  localparam int unsigned Stages = 5;
  localparam int unsigned FractionBits = CentroidWidth - ChannelWidth;
  localparam int unsigned Half = BlockPixels / 2;
  localparam int unsigned Quarter = BlockPixels / 4;
  localparam int unsigned Finalists = BlockPixels / 8;
  localparam int unsigned BlendWidth = ChannelWidth + 2;
  localparam int unsigned NumeratorWidth = BlendWidth + FractionBits;
  localparam int unsigned ReciprocalShift = 16;
  localparam int unsigned ProductWidth = ReciprocalShift + CentroidWidth;

  // 21846 / 65536 is a third from above, and floor(x * 21846 / 65536) equals floor(x / 3) for every
  // numerator up to 16 * 765 + 1
  localparam logic [ProductWidth-1:0] ThirdReciprocal = ProductWidth'(21846);

  // channel positions in a pixel
  localparam int unsigned Red = 2;
  localparam int unsigned Green = 1;
  localparam int unsigned Blue = 0;

  typedef channel_t [Channels-1:0] channels_t;
  typedef logic [$clog2(Channels)-1:0] channel_index_t;
  typedef logic [$clog2(BlockPixels)-1:0] pixel_index_t;
  typedef logic [BlendWidth-1:0] blend_t;
  typedef logic [NumeratorWidth-1:0] numerator_t;
  typedef logic [ProductWidth-1:0] product_t;
  typedef centroid_channel_t [Channels-1:0] coords_t;

  // the trees carry one channel value and the pixel index, never the whole pixel
  typedef struct packed {
    channel_t     value;
    pixel_index_t index;
  } extreme_t;

  logic [Stages-1:0] valid_q;
  logic [PaletteSize-1:0] centroid_load_q;

  channels_t [BlockPixels-1:0] pixel;
  channels_t [BlockPixels-1:0] held_pixel;
  extreme_t [Channels-1:0][BlockPixels-1:0] leaf;
  extreme_t [Channels-1:0][Half-1:0] low_half;
  extreme_t [Channels-1:0][Half-1:0] high_half;
  extreme_t [Channels-1:0][Quarter-1:0] low_quarter;
  extreme_t [Channels-1:0][Quarter-1:0] high_quarter;
  extreme_t [Channels-1:0][Quarter-1:0] low_quarter_q;
  extreme_t [Channels-1:0][Quarter-1:0] high_quarter_q;
  extreme_t [Channels-1:0][Finalists-1:0] low_finalist;
  extreme_t [Channels-1:0][Finalists-1:0] high_finalist;
  extreme_t [Channels-1:0] low;
  extreme_t [Channels-1:0] high;
  channel_t [Channels-1:0] low_value_q;
  channel_t [Channels-1:0] high_value_q;
  pixel_index_t [Channels-1:0][Channels-1:0] low_index_q;
  pixel_index_t [Channels-1:0][Channels-1:0] high_index_q;

  channel_t [Channels-1:0] range;
  channel_index_t widest;
  channel_index_t [Channels-1:0] widest_q;
  channels_t [Channels-1:0] low_candidate;
  channels_t [Channels-1:0] high_candidate;
  channels_t [Channels-1:0] low_candidate_q;
  channels_t [Channels-1:0] high_candidate_q;
  channels_t low_point;
  channels_t high_point;
  channels_t low_point_q;
  channels_t high_point_q;
  blend_t [Channels-1:0] low_blend_q;
  blend_t [Channels-1:0] high_blend_q;

  coords_t [PaletteSize-1:0] centroid_q;

  // the second candidate replaces the first only when strictly beyond it, so ties keep the lower
  // index
  function automatic extreme_t lower(extreme_t first, extreme_t second);
    return (second.value < first.value) ? second : first;
  endfunction

  function automatic extreme_t higher(extreme_t first, extreme_t second);
    return (second.value > first.value) ? second : first;
  endfunction

  function automatic blend_t blend(channel_t near, channel_t far);
    return blend_t'(near) + blend_t'(near) + blend_t'(far);
  endfunction

  function automatic centroid_channel_t third(blend_t value);
    numerator_t numerator;
    product_t   product;
    numerator = {value, FractionBits'(0)} + numerator_t'(1);
    product   = product_t'(numerator) * ThirdReciprocal;
    return centroid_channel_t'(product >> ReciprocalShift);
  endfunction

  // markers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], block_valid_i};
    end
  end

  // extremes, first two tree levels
  assign pixel = pixel_i;

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      for (int unsigned node = 0; node < BlockPixels; node++) begin
        leaf[channel][node] = '{value: pixel[node][channel], index: pixel_index_t'(node)};
      end
      for (int unsigned node = 0; node < Half; node++) begin
        low_half[channel][node]  = lower(leaf[channel][2*node], leaf[channel][2*node+1]);
        high_half[channel][node] = higher(leaf[channel][2*node], leaf[channel][2*node+1]);
      end
      for (int unsigned node = 0; node < Quarter; node++) begin
        low_quarter[channel][node] = lower(low_half[channel][2*node], low_half[channel][2*node+1]);
        high_quarter[channel][node] =
            higher(high_half[channel][2*node], high_half[channel][2*node+1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    low_quarter_q  <= low_quarter;
    high_quarter_q <= high_quarter;
  end

  // last two tree levels
  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      for (int unsigned node = 0; node < Finalists; node++) begin
        low_finalist[channel][node] =
            lower(low_quarter_q[channel][2*node], low_quarter_q[channel][2*node+1]);
        high_finalist[channel][node] =
            higher(high_quarter_q[channel][2*node], high_quarter_q[channel][2*node+1]);
      end
      low[channel]  = lower(low_finalist[channel][0], low_finalist[channel][1]);
      high[channel] = higher(high_finalist[channel][0], high_finalist[channel][1]);
    end
  end

  // each channel of the selected pixels reads its own copy of the pixel indices and of the widest
  // channel, because a single index register driving every select was limited by its load after
  // placement, and the keep attribute stops synthesis from merging the identical flops
  always_ff @(posedge clk_i) begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      low_value_q[channel]  <= low[channel].value;
      high_value_q[channel] <= high[channel].value;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      for (int unsigned component = 0; component < Channels; component++) begin
        low_index_q[channel][component]  <= low[channel].index;
        high_index_q[channel][component] <= high[channel].index;
      end
    end
  end

  // widest channel, low and high candidates
  // the candidates of every channel are picked from the block in the delay line while the widest
  // channel is found
  assign held_pixel = held_pixel_i;

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      range[channel] = high_value_q[channel] - low_value_q[channel];
      for (int unsigned component = 0; component < Channels; component++) begin
        low_candidate[channel][component] = held_pixel[low_index_q[channel][component]][component];
        high_candidate[channel][component] = held_pixel[high_index_q[channel][component]][component];
      end
    end

    widest = channel_index_t'(Green);
    if (range[Red] > range[widest]) begin
      widest = channel_index_t'(Red);
    end
    if (range[Blue] > range[widest]) begin
      widest = channel_index_t'(Blue);
    end
  end

  always_ff @(posedge clk_i) begin
    low_candidate_q  <= low_candidate;
    high_candidate_q <= high_candidate;
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int unsigned component = 0; component < Channels; component++) begin
      widest_q[component] <= widest;
    end
  end

  // low and high points, blends of the thirds
  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      low_point[channel]  = low_candidate_q[widest_q[channel]][channel];
      high_point[channel] = high_candidate_q[widest_q[channel]][channel];
    end
  end

  always_ff @(posedge clk_i) begin
    low_point_q  <= low_point;
    high_point_q <= high_point;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      low_blend_q[channel]  <= blend(low_point[channel], high_point[channel]);
      high_blend_q[channel] <= blend(high_point[channel], low_point[channel]);
    end
  end

  // centroids in 8.4
  // the centroids hold for both beats of the first stage, and each loads under a copy of the valid
  // of its own
  for (genvar centroid = 0; centroid < PaletteSize; centroid++) begin : gen_load
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        centroid_load_q[centroid] <= 1'b0;
      end else begin
        centroid_load_q[centroid] <= valid_q[2];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (centroid_load_q[0]) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        centroid_q[0][channel] <= {low_point_q[channel], FractionBits'(0)};
      end
    end
    if (centroid_load_q[1]) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        centroid_q[1][channel] <= third(low_blend_q[channel]);
      end
    end
    if (centroid_load_q[2]) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        centroid_q[2][channel] <= third(high_blend_q[channel]);
      end
    end
    if (centroid_load_q[3]) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        centroid_q[3][channel] <= {high_point_q[channel], FractionBits'(0)};
      end
    end
  end

  assign centroid_valid_o = valid_q[Stages-1];

  always_comb begin
    for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
      centroid_o[centroid] = centroid_t'(centroid_q[centroid]);
    end
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  InputSpacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_valid_i |=> !block_valid_i);

  // ranges of the held block
  channel_t [Channels-1:0] held_range;

  always_comb begin
    channel_t smallest;
    channel_t largest;

    for (int unsigned channel = 0; channel < Channels; channel++) begin
      smallest = held_pixel[0][channel];
      largest  = held_pixel[0][channel];
      for (int unsigned node = 1; node < BlockPixels; node++) begin
        if (held_pixel[node][channel] < smallest) begin
          smallest = held_pixel[node][channel];
        end
        if (held_pixel[node][channel] > largest) begin
          largest = held_pixel[node][channel];
        end
      end
      held_range[channel] = largest - smallest;
    end
  end

  RangesMatchBlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> range == held_range);

  WidestLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> 32'(widest) < Channels);

  WidestHasLargestRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[1] |-> held_range[widest] >= held_range[Red] && held_range[widest] >= held_range[Green]
      && held_range[widest] >= held_range[Blue]);

  // equal ranges go to green, then red, then blue
  WidestFirstInTieOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[1] |-> (widest == channel_index_t'(Green) || held_range[Green] < held_range[widest])
      && (widest != channel_index_t'(Blue) || held_range[Red] < held_range[Blue]));

  LoadCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    centroid_load_q == {PaletteSize{valid_q[3]}});

  HeldBlockKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> !$isunknown(held_pixel_i));

  CentroidKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) centroid_valid_o |-> !$isunknown(
      centroid_o
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
