module gfbc_reproject_coord
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // frame and line
    input frame_settings_t                       settings_i,
    input line_info_t                            line_i,
    input logic            [LineValidCopies-1:0] line_valid_i,
    input raster_t                               raster_i,

    // vertex rows
    output vertex_read_t   vertex_read_o,
    input  vertex_column_t vertex_column_i,

    // coordinate group
    output coord_group_t                                                group_o,
    output coord_lane_t  [        Channels-1:0][Cfg.pixels_per_clk-1:0] lanes_o,
    output logic         [RangePixelsWidth-1:0]                         range_pixels_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned Axes = 2;

  // widths
  localparam int unsigned PixelColumnWidth = ColumnWidth + 1;
  localparam int unsigned BoundWidth = RowWidth + 2;
  localparam int unsigned ColumnDiffWidth = ColumnValueWidth + 1;

  // line control to the slices
  logic [Channels-1:0][Axes-1:0][RowInBandWidth-1:0] row;
  logic [Channels-1:0][Axes-1:0] value_load;
  logic [Channels-1:0][Axes-1:0] cell_load;
  logic [Channels-1:0][Ppc-1:0][Axes-1:0][CellShift-1:0] offset;
  logic [Channels-1:0][Ppc-1:0] lane_enable;
  logic line_enable;
  logic [PixelColumnWidth-1:0] lane_x;

  // line bounds and beat to the classification
  size_t width;
  size_t height;
  logic signed [BoundWidth-1:0] reach_top;
  logic signed [BoundWidth-1:0] reach_bottom;
  row_t clamp_top;
  row_t clamp_bottom;
  column_t last_col;
  row_t last_row;
  logic top_last;
  logic bottom_last;
  logic beat_valid;
  logic [PixelColumnWidth-1:0] beat_x;

  // cells and source positions
  column_value_t [Channels-1:0][Axes-1:0] left;
  logic [Channels-1:0][Axes-1:0][ColumnDiffWidth-1:0] diff;
  logic [Channels-1:0] invalid;
  source_t [Channels-1:0][Ppc-1:0][Axes-1:0] source;

  // line setup, column reads and beat pipeline
  gfbc_reproject_coord_line #(
      .Cfg(Cfg)
  ) u_line (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .settings_i    (settings_i),
      .line_i        (line_i),
      .line_valid_i  (line_valid_i),
      .raster_i      (raster_i),
      .vertex_read_o (vertex_read_o),
      .row_o         (row),
      .value_load_o  (value_load),
      .cell_load_o   (cell_load),
      .offset_o      (offset),
      .lane_enable_o (lane_enable),
      .line_enable_o (line_enable),
      .lane_x_o      (lane_x),
      .width_o       (width),
      .height_o      (height),
      .reach_top_o   (reach_top),
      .reach_bottom_o(reach_bottom),
      .clamp_top_o   (clamp_top),
      .clamp_bottom_o(clamp_bottom),
      .last_col_o    (last_col),
      .last_row_o    (last_row),
      .top_last_o    (top_last),
      .bottom_last_o (bottom_last),
      .beat_valid_o  (beat_valid),
      .beat_x_o      (beat_x),
      .group_o       (group_o)
  );

  // vertical interpolation and cells, per channel
  for (genvar channel = 0; channel < Channels; channel++) begin : gen_channel
    gfbc_reproject_coord_column #(
        .Cfg(Cfg)
    ) u_column (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .raster_i    (raster_i),
        .top_i       (vertex_column_i.top[channel]),
        .bottom_i    (vertex_column_i.bottom[channel]),
        .row_i       (row[channel]),
        .value_load_i(value_load[channel]),
        .cell_load_i (cell_load[channel]),
        .left_o      (left[channel]),
        .diff_o      (diff[channel]),
        .invalid_o   (invalid[channel])
    );

    // horizontal interpolation, per lane
    for (genvar lane = 0; lane < Ppc; lane++) begin : gen_lane
      gfbc_reproject_coord_lane #(
          .Cfg (Cfg),
          .Lane(lane)
      ) u_lane (
          .clk_i   (clk_i),
          .rst_ni  (rst_n),
          .left_i  (left[channel]),
          .diff_i  (diff[channel]),
          .offset_i(offset[channel][lane]),
          .enable_i(lane_enable[channel][lane]),
          .x_i     (lane_x),
          .y_i     (group_o.y),
          .source_o(source[channel][lane])
      );
    end
  end

  // lane records and range count
  gfbc_reproject_coord_classify #(
      .Cfg(Cfg)
  ) u_classify (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .invalid_i     (invalid),
      .line_enable_i (line_enable),
      .sources_i     (source),
      .width_i       (width),
      .height_i      (height),
      .reach_top_i   (reach_top),
      .reach_bottom_i(reach_bottom),
      .clamp_top_i   (clamp_top),
      .clamp_bottom_i(clamp_bottom),
      .last_col_i    (last_col),
      .last_row_i    (last_row),
      .top_last_i    (top_last),
      .bottom_last_i (bottom_last),
      .beat_valid_i  (beat_valid),
      .beat_x_i      (beat_x),
      .lanes_o       (lanes_o),
      .range_pixels_o(range_pixels_o)
  );

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  RangeOnlyWithGroup :
  assert property (@(posedge clk_i) disable iff (!rst_n) !group_o.valid |-> range_pixels_o == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
