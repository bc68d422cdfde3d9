module gfbc_reproject_filter
  import gfbc_reproject_pkg::*;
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
  localparam int unsigned Stages = FilterLatency;
  localparam int unsigned Terms = 4 * SourceFrac + 3;
  localparam int unsigned TermLevels = 7;
  localparam int unsigned HorizontalTerms = 1 + 2 * SourceFrac;
  localparam int unsigned VerticalTerms = Terms;
  localparam int unsigned VerticalLowWidth = BlendShift;
  localparam int unsigned VerticalHighWidth = VerticalSumWidth - BlendShift;

  typedef logic [RowPixels-1:0][ChannelWidth-1:0] window_pixels_t;
  typedef logic [VerticalSumWidth-1:0] vertical_t;
  typedef logic [VerticalLowWidth-1:0] vertical_low_t;
  typedef logic [VerticalHighWidth-1:0] vertical_high_t;
  typedef channel_t [Channels-1:0] channels_t;
  typedef vertical_t [Terms-1:0] terms_t;

  typedef struct packed {
    logic     blend;
    channel_t top_left;
    channel_t top_right;
    channel_t bottom_left;
    channel_t bottom_right;
    frac_t    frac_x;
    frac_t    frac_y;
  } taps_t;

  typedef struct packed {
    vertical_t sum;
    vertical_t carry;
  } carry_save_t;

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

  // pixel k of a window row is column 16 w0 + k, word w0 in the low half
  function automatic window_pixels_t window_pixels(window_row_t row);
    window_pixels_t pixels;
    for (int unsigned word = 0; word < WindowWords; word++) begin
      for (int unsigned pixel = 0; pixel < WordPixels; pixel++) begin
        pixels[word*WordPixels+pixel] = row[word][pixel*ChannelWidth+:ChannelWidth];
      end
    end
    return pixels;
  endfunction

  // three-to-two compressors, level by level, until two terms are left
  function automatic carry_save_t compress(terms_t terms, int unsigned count);
    terms_t level;
    terms_t next;
    int unsigned groups;
    int unsigned active;

    level  = terms;
    active = count;
    for (int unsigned step = 0; step < TermLevels; step++) begin
      if (active > 2) begin
        next   = '0;
        groups = 0;
        for (int unsigned group = 0; group < Terms / 3; group++) begin
          if (3 * group + 2 < active) begin
            next[2*group] = level[3*group] ^ level[3*group+1] ^ level[3*group+2];
            next[2*group+1] = ((level[3*group] & level[3*group+1]) |
                               (level[3*group] & level[3*group+2]) |
                               (level[3*group+1] & level[3*group+2])) << 1;
            groups++;
          end
        end
        for (int unsigned index = 0; index < Terms; index++) begin
          if (index >= 3 * groups && index < active) begin
            next[index-groups] = level[index];
          end
        end
        level  = next;
        active = active - groups;
      end
    end
    return '{sum: level[0], carry: level[1]};
  endfunction

  // a (32 - f) + b f as 32 a + f b + f ~a + f, in carry-save form
  function automatic carry_save_t lerp_horizontal(channel_t left, channel_t right, frac_t frac);
    terms_t    terms;
    vertical_t near;
    vertical_t far;

    near = vertical_t'(left);
    far = vertical_t'(right);
    terms = '0;
    terms[0] = (near << SourceFrac) | vertical_t'(frac);
    for (int unsigned bit_index = 0; bit_index < SourceFrac; bit_index++) begin
      if (frac[bit_index]) begin
        terms[1+bit_index] = far << bit_index;
        terms[1+SourceFrac+bit_index] = ~near << bit_index;
      end
    end
    return compress(terms, HorizontalTerms);
  endfunction

  // The same for the vertical blend, on rows still in carry-save form, so both halves of each
  // row are complemented and f is carried in twice, with the rounding constant beside it.
  function automatic carry_save_t lerp_vertical(carry_save_t top, carry_save_t bottom, frac_t frac);
    terms_t terms;
    terms = '0;
    terms[0] = top.sum << SourceFrac;
    terms[1] = top.carry << SourceFrac;
    terms[2] = (vertical_t'(frac) << 1) | vertical_t'(1 << (BlendShift - 1));
    for (int unsigned bit_index = 0; bit_index < SourceFrac; bit_index++) begin
      if (frac[bit_index]) begin
        terms[3+bit_index] = bottom.sum << bit_index;
        terms[3+SourceFrac+bit_index] = bottom.carry << bit_index;
        terms[3+2*SourceFrac+bit_index] = ~top.sum << bit_index;
        terms[3+3*SourceFrac+bit_index] = ~top.carry << bit_index;
      end
    end
    return compress(terms, VerticalTerms);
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

  // tap select
  taps_t [Channels-1:0][Ppc-1:0] taps_d;
  taps_t [Channels-1:0][Ppc-1:0] taps_q;

  always_comb begin
    window_pixels_t top_row;
    window_pixels_t bottom_row;
    logic [WindowRowWidth-1:0] bottom;
    logic [WindowColWidth-1:0] right;

    for (int unsigned channel = 0; channel < Channels; channel++) begin
      for (int unsigned lane = 0; lane < Ppc; lane++) begin
        bottom = taps_i[channel][lane].row_top + WindowRowWidth'(taps_i[channel][lane].row_step);
        right = taps_i[channel][lane].col_left + WindowColWidth'(taps_i[channel][lane].col_step);
        top_row = window_pixels(windows_i[channel][taps_i[channel][lane].row_top]);
        bottom_row = window_pixels(windows_i[channel][bottom]);

        taps_d[channel][lane].blend = taps_i[channel][lane].blend;
        taps_d[channel][lane].top_left = top_row[taps_i[channel][lane].col_left];
        taps_d[channel][lane].top_right = top_row[right];
        taps_d[channel][lane].bottom_left = bottom_row[taps_i[channel][lane].col_left];
        taps_d[channel][lane].bottom_right = bottom_row[right];
        taps_d[channel][lane].frac_x = taps_i[channel][lane].frac_x;
        taps_d[channel][lane].frac_y = taps_i[channel][lane].frac_y;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    taps_q <= taps_d;
  end

  // horizontal blend in carry-save form
  // The sign bit of a (32 - f) + b f is zero and the sum fits 13 bits, so the sum is formed
  // modulo 2^13.
  partial_rows_t [Channels-1:0][Ppc-1:0] partial_rows_d;
  partial_rows_t [Channels-1:0][Ppc-1:0] partial_rows_q;

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      for (int unsigned lane = 0; lane < Ppc; lane++) begin
        partial_rows_d[channel][lane].blend = taps_q[channel][lane].blend;
        partial_rows_d[channel][lane].top = lerp_horizontal(
          taps_q[channel][lane].top_left,
          taps_q[channel][lane].top_right,
          taps_q[channel][lane].frac_x
        );
        partial_rows_d[channel][lane].bottom = lerp_horizontal(
          taps_q[channel][lane].bottom_left,
          taps_q[channel][lane].bottom_right,
          taps_q[channel][lane].frac_x
        );
        partial_rows_d[channel][lane].frac_y = taps_q[channel][lane].frac_y;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    partial_rows_q <= partial_rows_d;
  end

  // vertical blend with the rounding constant, in carry-save form
  partial_blend_t [Channels-1:0][Ppc-1:0] blended_d;
  partial_blend_t [Channels-1:0][Ppc-1:0] blended_q;

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      for (int unsigned lane = 0; lane < Ppc; lane++) begin
        blended_d[channel][lane].blend = partial_rows_q[channel][lane].blend;
        blended_d[channel][lane].value = lerp_vertical(
          partial_rows_q[channel][lane].top,
          partial_rows_q[channel][lane].bottom,
          partial_rows_q[channel][lane].frac_y
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    blended_q <= blended_d;
  end

  // rounded sum and fill select
  // The high bits are added with and without the carry of the low bits, so neither carry chain
  // is longer than half the sum.
  function automatic channel_t round_sum(carry_save_t value);
    logic           carry;
    vertical_high_t high;
    vertical_high_t high_carried;

    carry = 1'(((VerticalLowWidth + 1)'(vertical_low_t'(value.sum)) +
                (VerticalLowWidth + 1)'(vertical_low_t'(value.carry))) >> VerticalLowWidth);
    high = vertical_high_t'(value.sum >> VerticalLowWidth) +
        vertical_high_t'(value.carry >> VerticalLowWidth);
    high_carried = vertical_high_t'(value.sum >> VerticalLowWidth) +
        vertical_high_t'(value.carry >> VerticalLowWidth) + vertical_high_t'(1);
    return carry ? high_carried : high;
  endfunction

  channels_t fill;
  pixel_t [Ppc-1:0] pixel_d;
  pixel_t [Ppc-1:0] pixel_q;

  assign fill = {settings_i.fill.red, settings_i.fill.green, settings_i.fill.blue};

  always_comb begin
    channels_t values;

    for (int unsigned lane = 0; lane < Ppc; lane++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        values[Channels-1-channel] = blended_q[channel][lane].blend ?
            round_sum(blended_q[channel][lane].value) : fill[Channels-1-channel];
      end
      pixel_d[lane] = pixel_t'(values);
    end
  end

  always_ff @(posedge clk_i) begin
    pixel_q <= pixel_d;
  end

  assign pixel_o = pixel_q;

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
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
