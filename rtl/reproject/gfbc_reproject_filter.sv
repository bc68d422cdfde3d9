module gfbc_reproject_filter
  import gfbc_reproject_pkg::*;
  import gfbc_reproject_arith_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // only the fill colour of the output frame is read
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_settings_t settings_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // window words and tap records
    input logic                                             taps_valid_i,
    input window_t   [Channels-1:0]                         windows_i,
    input tap_lane_t [Channels-1:0][Cfg.pixels_per_clk-1:0] taps_i,

    output pixel_t [Cfg.pixels_per_clk-1:0] pixel_o
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned RowPixels = WindowWords * WordPixels;
  localparam int unsigned RowBits = RowPixels * ChannelWidth;
  localparam int unsigned Slices = ChannelWidth;
  localparam int unsigned Stages = FilterLatency;
  localparam int unsigned HorizontalTerms = 1 + 2 * SourceFrac;
  localparam int unsigned VerticalTerms = 4 * SourceFrac + 3;

  typedef logic [RowBits-1:0] row_bits_t;
  typedef logic [VerticalSumWidth-1:0] vertical_t;
  typedef channel_t [Channels-1:0] channels_t;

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

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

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

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], taps_valid_i};
    end
  end

  // window and tap records, a clock after the fetch
  // Every bit plane of the tap select reads its own copy of the tap rows and columns, because
  // each tap record bit from the fetch drove 514 selects. The keep attribute stops synthesis
  // from merging the copies.
  tap_select_t [Channels-1:0][Ppc-1:0] select_d;
  tap_select_t [Slices-1:0][Channels-1:0][Ppc-1:0] select_copy_q;
  window_t [Channels-1:0] windows_q;
  weights_t [Channels-1:0][Ppc-1:0] weights_q;

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      for (int unsigned lane = 0; lane < Ppc; lane++) begin
        select_d[channel][lane].top = taps_i[channel][lane].row_top;
        select_d[channel][lane].bottom =
            taps_i[channel][lane].row_top + WindowRowWidth'(taps_i[channel][lane].row_step);
        select_d[channel][lane].left = taps_i[channel][lane].col_left;
        select_d[channel][lane].right =
            taps_i[channel][lane].col_left + WindowColWidth'(taps_i[channel][lane].col_step);
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      select_copy_q[slice] <= select_d;
    end
  end

  always_ff @(posedge clk_i) begin
    windows_q <= windows_i;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      for (int unsigned lane = 0; lane < Ppc; lane++) begin
        weights_q[channel][lane] <= '{
            blend: taps_i[channel][lane].blend,
            frac_x: taps_i[channel][lane].frac_x,
            frac_y: taps_i[channel][lane].frac_y
        };
      end
    end
  end

  // Each lane of each channel has processes of its own, because read_slang stops unrolling a
  // process after 4,000 loop passes and the compressors of all lanes together need more.
  // The vertical fraction loads 69 term gates, so the top-row terms read a copy of it.
  partial_rows_t  [Channels-1:0][Ppc-1:0] partial_rows_q;
  frac_t          [Channels-1:0][Ppc-1:0] frac_top_q;
  partial_blend_t [Channels-1:0][Ppc-1:0] blended_q;

  for (genvar channel = 0; channel < Channels; channel++) begin : gen_channel
    for (genvar lane = 0; lane < Ppc; lane++) begin : gen_lane
      channel_t top_left;
      channel_t top_right;
      channel_t bottom_left;
      channel_t bottom_right;

      // tap select, bit by bit under the copies
      always_comb begin
        tap_select_t select;
        row_bits_t   top_row;
        row_bits_t   bottom_row;

        for (int unsigned slice = 0; slice < Slices; slice++) begin
          select = select_copy_q[slice][channel][lane];
          top_row = windows_q[channel][select.top];
          bottom_row = windows_q[channel][select.bottom];
          top_left[slice] = top_row[ChannelWidth*select.left+slice];
          top_right[slice] = top_row[ChannelWidth*select.right+slice];
          bottom_left[slice] = bottom_row[ChannelWidth*select.left+slice];
          bottom_right[slice] = bottom_row[ChannelWidth*select.right+slice];
        end
      end

      // horizontal blend in carry-save form
      // The sign bit of a (32 - f) + b f is zero and the sum fits 13 bits, so the sum is formed
      // modulo 2^13. Kept, or synthesis merges the fraction into its copy.
      (* keep *)
      always_ff @(posedge clk_i) begin
        partial_rows_q[channel][lane] <= '{
            blend: weights_q[channel][lane].blend,
            top: lerp_horizontal(top_left, top_right, weights_q[channel][lane].frac_x),
            bottom: lerp_horizontal(bottom_left, bottom_right, weights_q[channel][lane].frac_x),
            frac_y: weights_q[channel][lane].frac_y
        };
      end

      (* keep *)
      always_ff @(posedge clk_i) begin
        frac_top_q[channel][lane] <= weights_q[channel][lane].frac_y;
      end

      // vertical blend with the rounding constant, in carry-save form
      always_ff @(posedge clk_i) begin
        blended_q[channel][lane].blend <= partial_rows_q[channel][lane].blend;
        blended_q[channel][lane].value <= lerp_vertical(
            partial_rows_q[channel][lane].top,
            partial_rows_q[channel][lane].bottom,
            partial_rows_q[channel][lane].frac_y,
            frac_top_q[channel][lane]
        );
      end
    end
  end

  // rounded sum and fill select
  channels_t fill;
  pixel_t [Ppc-1:0] pixel_d;
  pixel_t [Ppc-1:0] pixel_q;

  assign fill = {settings_i.fill.red, settings_i.fill.green, settings_i.fill.blue};

  always_comb begin
    channels_t values;

    for (int unsigned lane = 0; lane < Ppc; lane++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        values[Channels-1-channel] = blended_q[channel][lane].blend ? channel_t'(segmented_add(
          arith_word_t'(blended_q[channel][lane].value.sum),
          arith_word_t'(blended_q[channel][lane].value.carry)
        ) >> BlendShift) : fill[Channels-1-channel];
      end
      pixel_d[lane] = pixel_t'(values);
    end
  end

  always_ff @(posedge clk_i) begin
    pixel_q <= pixel_d;
  end

  assign pixel_o = pixel_q;

  // configuration checks
  if (VerticalTerms > ArithRows) begin : gen_bad_terms
    $error("gfbc_reproject_filter: more terms than the compressor takes");
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff reads the stage output only to mute checks in reset
  /* verilator lint_off SYNCASYNCNET */
  for (genvar channel = 0; channel < Channels; channel++) begin : gen_channel_checks
    for (genvar lane = 0; lane < Ppc; lane++) begin : gen_lane_checks
      TapRowsInWindow :
      assert property (@(posedge clk_i) disable iff (!rst_n)
        taps_valid_i && taps_i[channel][lane].blend |->
        int'(taps_i[channel][lane].row_top) + int'(taps_i[channel][lane].row_step) < WindowRows);

      TapColumnsInWindow :
      assert property (@(posedge clk_i) disable iff (!rst_n)
        taps_valid_i && taps_i[channel][lane].blend |->
        int'(taps_i[channel][lane].col_left) + int'(taps_i[channel][lane].col_step) < RowPixels);

      BlendKnown :
      assert property (@(posedge clk_i) disable iff (!rst_n)
        valid_q[Stages-2] && blended_q[channel][lane].blend |->
        !$isunknown(
          blended_q[channel][lane].value
      ));

      FractionCopiesAgree :
      assert property (@(posedge clk_i) disable iff (!rst_n)
        frac_top_q[channel][lane] == partial_rows_q[channel][lane].frac_y);
    end
  end
  SelectCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n) select_copy_q == {Slices{$past(
      select_d
  )}});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
