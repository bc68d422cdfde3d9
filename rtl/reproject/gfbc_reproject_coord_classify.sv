module gfbc_reproject_coord_classify
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault,
    localparam int unsigned Axes = 2,
    localparam int unsigned PixelColumnWidth = ColumnWidth + 1,
    localparam int unsigned BoundWidth = RowWidth + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // invalid vertex of each channel in the cell select, and the line enable
    input logic [Channels-1:0] invalid_i,
    input logic                line_enable_i,

    // source positions
    input source_t [Channels-1:0][Cfg.pixels_per_clk-1:0][Axes-1:0] sources_i,

    // bounds of the line and the beat in stage 4
    input size_t                              width_i,
    input size_t                              height_i,
    input logic signed [      BoundWidth-1:0] reach_top_i,
    input logic signed [      BoundWidth-1:0] reach_bottom_i,
    input row_t                               clamp_top_i,
    input row_t                               clamp_bottom_i,
    input column_t                            last_col_i,
    input row_t                               last_row_i,
    input logic                               top_last_i,
    input logic                               bottom_last_i,
    input logic                               beat_valid_i,
    input logic        [PixelColumnWidth-1:0] beat_x_i,

    // lane records
    output coord_lane_t [        Channels-1:0][Cfg.pixels_per_clk-1:0] lanes_o,
    output logic        [RangePixelsWidth-1:0]                         range_pixels_o
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned AxisU = 0;
  localparam int unsigned AxisV = 1;

  localparam int unsigned TapWidth = SourceWidth - SourceFrac;

  typedef logic [PixelColumnWidth-1:0] pixel_col_t;
  typedef logic signed [TapWidth-1:0] tap_t;
  typedef logic [$clog2(Ppc+1)-1:0] count_t;

  typedef source_t [Axes-1:0] source_pair_t;

  logic [Channels-1:0] position_invalid_q;
  logic [Channels-1:0] source_low_invalid_q;
  logic [Channels-1:0] source_invalid_q;
  coord_lane_t [Channels-1:0][Ppc-1:0] lanes_q;
  logic [RangePixelsWidth-1:0] range_pixels_q;

  // invalid flags, alongside the interpolation and the source rounding
  always_ff @(posedge clk_i) begin
    position_invalid_q   <= invalid_i;
    source_low_invalid_q <= position_invalid_q;
    source_invalid_q     <= line_enable_i ? source_low_invalid_q : '0;
  end

  // classification and taps clamped to the frame and the reach
  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int lane = 0; lane < Ppc; lane++) begin
        lanes_q[channel][lane] <= classify(sources_i[channel][lane], source_invalid_q[channel],
                                           beat_x_i + pixel_col_t'(lane));
      end
    end
  end

  // The edge flags compare the unclamped taps, which keeps the clamp off their path.
  function automatic coord_lane_t classify(source_pair_t source, logic invalid, pixel_col_t x);
    coord_lane_t lane;
    tap_t col;
    tap_t row;
    logic outside;
    logic out_of_reach;

    col = tap_t'(source[AxisU] >>> SourceFrac);
    row = tap_t'(source[AxisV] >>> SourceFrac);
    outside = col < 0 || col >= tap_t'(width_i) || row < 0 || row >= tap_t'(height_i);
    out_of_reach = row < tap_t'(reach_top_i) || row > tap_t'(reach_bottom_i);

    if (invalid) begin
      lane.kind = LaneVoid;
    end else if (x >= pixel_col_t'(width_i) || outside) begin
      lane.kind = LaneFill;
    end else if (out_of_reach) begin
      lane.kind = LaneRange;
    end else begin
      lane.kind = LaneBlend;
    end

    if (col < 0) begin
      lane.col = '0;
    end else if (col > tap_t'(last_col_i)) begin
      lane.col = last_col_i;
    end else begin
      lane.col = column_t'(col);
    end
    if (row < tap_t'(clamp_top_i)) begin
      lane.row = clamp_top_i;
    end else if (row > tap_t'(clamp_bottom_i)) begin
      lane.row = clamp_bottom_i;
    end else begin
      lane.row = row_t'(row);
    end
    lane.col_edge = col >= tap_t'(last_col_i);
    lane.row_edge = bottom_last_i && (row >= tap_t'(last_row_i) || top_last_i);
    lane.frac_x   = frac_t'(source[AxisU]);
    lane.frac_y   = frac_t'(source[AxisV]);
    return lane;
  endfunction

  // pixels with a channel filled for reach
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_pixels_q <= '0;
    end else begin
      range_pixels_q <= beat_valid_i ?
          RangePixelsWidth'(range_count(sources_i, source_invalid_q, beat_x_i)) : '0;
    end
  end

  function automatic count_t range_count(source_pair_t [Channels-1:0][Ppc-1:0] sources,
                                         logic [Channels-1:0] invalid, pixel_col_t x);
    count_t count;
    logic   filled;

    count = '0;
    for (int lane = 0; lane < Ppc; lane++) begin
      filled = 1'b0;
      for (int channel = 0; channel < Channels; channel++) begin
        filled |= classify(sources[channel][lane], invalid[channel], x + pixel_col_t'(lane)).kind ==
            LaneRange;
      end
      count += count_t'(filled);
    end
    return count;
  endfunction

  assign lanes_o = lanes_q;
  assign range_pixels_o = range_pixels_q;

  // configuration checks
  if (Ppc > (1 << RangePixelsWidth) - 1) begin : gen_bad_ppc
    $error("gfbc_reproject_coord_classify: range pixel count too narrow");
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  RangeWithinGroup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(range_pixels_o) <= Ppc);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
