module gfbc_reproject_filter_lane
  import gfbc_reproject_pkg::*;
  import gfbc_reproject_arith_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // tap record of this lane and channel
    input logic      taps_valid_i,
    input tap_lane_t tap_i,

    // this lane's share of the window register of the channel, and the whole register
    input  logic    [$bits(window_t)/Cfg.pixels_per_clk-1:0] window_share_i,
    output logic    [$bits(window_t)/Cfg.pixels_per_clk-1:0] window_share_o,
    input  window_t                                          window_i,

    // fill colour of this channel
    input channel_t fill_i,

    output channel_t value_o
);

  localparam int unsigned ShareBits = $bits(window_t) / Cfg.pixels_per_clk;
  localparam int unsigned RowPixels = WindowWords * WordPixels;
  localparam int unsigned RowBits = RowPixels * ChannelWidth;
  localparam int unsigned Slices = ChannelWidth;
  localparam int unsigned Stages = FilterLatency;
  localparam int unsigned HorizontalTerms = 1 + 2 * SourceFrac;
  localparam int unsigned VerticalTerms = 4 * SourceFrac + 3;

  typedef logic [ShareBits-1:0] share_t;
  typedef logic [RowBits-1:0] row_bits_t;
  typedef logic [VerticalSumWidth-1:0] vertical_t;

  typedef struct packed {
    vertical_t sum;
    vertical_t carry;
  } carry_save_t;

  // rows and columns of the four taps in the window
  typedef struct packed {
    logic [WindowRowWidth-1:0] top;
    logic [WindowRowWidth-1:0] bottom;
    logic [WindowColWidth-1:0] left;
    logic [WindowColWidth-1:0] right;
  } tap_select_t;

  typedef struct packed {
    logic  blend;
    frac_t frac_x;
    frac_t frac_y;
  } weights_t;

  typedef struct packed {
    logic        blend;
    carry_save_t top;
    carry_save_t bottom;
    frac_t       frac_y;
  } partial_rows_t;

  typedef struct packed {
    logic        blend;
    carry_save_t value;
  } partial_blend_t;

  // a (32 - f) + b f as 32 a + f b + f ~a + f, in carry-save form
  function automatic carry_save_t lerp_horizontal(channel_t left, channel_t right, frac_t frac);
    arith_rows_t terms;
    arith_pair_t value;
    vertical_t   near;
    vertical_t   far;

    near = vertical_t'(left);
    far = vertical_t'(right);
    terms = '0;
    terms[0] = arith_word_t'(vertical_t'((near << SourceFrac) | vertical_t'(frac)));
    for (int unsigned bit_index = 0; bit_index < SourceFrac; bit_index++) begin
      if (frac[bit_index]) begin
        terms[1+bit_index] = arith_word_t'(vertical_t'(far << bit_index));
        terms[1+SourceFrac+bit_index] = arith_word_t'(vertical_t'(~near << bit_index));
      end
    end
    value = carry_save_compress(terms, HorizontalTerms);
    return '{sum: vertical_t'(value.sum), carry: vertical_t'(value.carry)};
  endfunction

  // The same for the vertical blend, on rows still in carry-save form, so both halves of each
  // row are complemented and f is carried in twice, with the rounding constant beside it. The
  // complemented top terms take f from a copy of their own, frac_top.
  function automatic carry_save_t lerp_vertical(carry_save_t top, carry_save_t bottom, frac_t frac,
                                                frac_t frac_top);
    arith_rows_t terms;
    arith_pair_t value;
    terms = '0;
    terms[0] = arith_word_t'(vertical_t'(top.sum << SourceFrac));
    terms[1] = arith_word_t'(vertical_t'(top.carry << SourceFrac));
    terms[2] = arith_word_t'(vertical_t'((vertical_t'(frac) << 1) | vertical_t'(1 << (BlendShift - 1))));
    for (int unsigned bit_index = 0; bit_index < SourceFrac; bit_index++) begin
      if (frac[bit_index]) begin
        terms[3+bit_index] = arith_word_t'(vertical_t'(bottom.sum << bit_index));
        terms[3+SourceFrac+bit_index] = arith_word_t'(vertical_t'(bottom.carry << bit_index));
      end
      if (frac_top[bit_index]) begin
        terms[3+2*SourceFrac+bit_index] = arith_word_t'(vertical_t'(~top.sum << bit_index));
        terms[3+3*SourceFrac+bit_index] = arith_word_t'(vertical_t'(~top.carry << bit_index));
      end
    end
    value = carry_save_compress(terms, VerticalTerms);
    return '{sum: vertical_t'(value.sum), carry: vertical_t'(value.carry)};
  endfunction

  // valid through the stages
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], taps_valid_i};
    end
  end

  // tap record, a clock after the fetch
  // Every bit plane of the tap select reads its own copy of the tap rows and columns, because
  // each tap record bit from the fetch drove 514 selects. The keep attribute stops synthesis
  // from merging the copies.
  tap_select_t select_d;
  tap_select_t [Slices-1:0] select_copy_q;
  weights_t weights_q;

  always_comb begin
    select_d.top = tap_i.row_top;
    select_d.bottom = tap_i.row_top + WindowRowWidth'(tap_i.row_step);
    select_d.left = tap_i.col_left;
    select_d.right = tap_i.col_left + WindowColWidth'(tap_i.col_step);
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      select_copy_q[slice] <= select_d;
    end
  end

  always_ff @(posedge clk_i) begin
    weights_q <= '{blend: tap_i.blend, frac_x: tap_i.frac_x, frac_y: tap_i.frac_y};
  end

  // window words, a clock after the fetch
  // The lanes of a channel hold its window register in equal shares and each reads the whole
  // register back through window_i. A module of bare flops for it, laid out alone, needs more
  // hold buffers at its ports than the flow allows.
  share_t window_share_q;

  always_ff @(posedge clk_i) begin
    window_share_q <= window_share_i;
  end

  assign window_share_o = window_share_q;

  // tap select, bit by bit under the copies
  channel_t top_left;
  channel_t top_right;
  channel_t bottom_left;
  channel_t bottom_right;

  always_comb begin
    tap_select_t select;
    row_bits_t   top_row;
    row_bits_t   bottom_row;

    for (int unsigned slice = 0; slice < Slices; slice++) begin
      select = select_copy_q[slice];
      top_row = window_i[select.top];
      bottom_row = window_i[select.bottom];
      top_left[slice] = top_row[ChannelWidth*select.left+slice];
      top_right[slice] = top_row[ChannelWidth*select.right+slice];
      bottom_left[slice] = bottom_row[ChannelWidth*select.left+slice];
      bottom_right[slice] = bottom_row[ChannelWidth*select.right+slice];
    end
  end

  // horizontal blend in carry-save form
  // The sign bit of a (32 - f) + b f is zero and the sum fits 13 bits, so the sum is formed
  // modulo 2^13. Kept, or synthesis merges the fraction into its copy.
  // The vertical fraction loads 69 term gates, so the top-row terms read a copy of it.
  partial_rows_t partial_rows_q;
  frac_t frac_top_q;
  partial_blend_t blended_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    partial_rows_q <= '{
        blend: weights_q.blend,
        top: lerp_horizontal(top_left, top_right, weights_q.frac_x),
        bottom: lerp_horizontal(bottom_left, bottom_right, weights_q.frac_x),
        frac_y: weights_q.frac_y
    };
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    frac_top_q <= weights_q.frac_y;
  end

  // vertical blend with the rounding constant, in carry-save form
  always_ff @(posedge clk_i) begin
    blended_q.blend <= partial_rows_q.blend;
    blended_q.value <= lerp_vertical(
        partial_rows_q.top, partial_rows_q.bottom, partial_rows_q.frac_y, frac_top_q
    );
  end

  // rounded sum and fill select
  channel_t value_d;
  channel_t value_q;

  assign value_d = blended_q.blend ? channel_t'(segmented_add(
      arith_word_t'(blended_q.value.sum), arith_word_t'(blended_q.value.carry)
  ) >> BlendShift) : fill_i;

  always_ff @(posedge clk_i) begin
    value_q <= value_d;
  end

  assign value_o = value_q;

  // configuration checks
  if (VerticalTerms > ArithRows) begin : gen_bad_terms
    $error("gfbc_reproject_filter_lane: more terms than the compressor takes");
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff reads the stage output only to mute checks in reset
  /* verilator lint_off SYNCASYNCNET */
  TapRowsInWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    taps_valid_i && tap_i.blend |->
    int'(tap_i.row_top) + int'(tap_i.row_step) < WindowRows);

  TapColumnsInWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    taps_valid_i && tap_i.blend |->
    int'(tap_i.col_left) + int'(tap_i.col_step) < RowPixels);

  BlendKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[Stages-2] && blended_q.blend |-> !$isunknown(
      blended_q.value
  ));

  FractionCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frac_top_q == partial_rows_q.frac_y);

  SelectCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_copy_q == {Slices{$past(
      select_d
  )}});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
