module gfbc_reproject_coord_line
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault,
    localparam int unsigned Axes = 2,
    localparam int unsigned PixelColumnWidth = ColumnWidth + 1,
    localparam int unsigned BoundWidth = RowWidth + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // frame and line, only the enable and the band slot of the line are read
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_settings_t                       settings_i,
    input line_info_t                            line_i,
    input logic            [LineValidCopies-1:0] line_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input raster_t                               raster_i,

    // vertex rows
    output vertex_read_t vertex_read_o,

    // row and loads of the column stages, per channel and axis
    output logic [Channels-1:0][Axes-1:0][RowInBandWidth-1:0] row_o,
    output logic [Channels-1:0][Axes-1:0]                     value_load_o,
    output logic [Channels-1:0][Axes-1:0]                     cell_load_o,

    // offsets and identity selects of the lanes, beat column in stage 3
    output logic [Channels-1:0][Cfg.pixels_per_clk-1:0][Axes-1:0][CellShift-1:0] offset_o,
    output logic [Channels-1:0][Cfg.pixels_per_clk-1:0] lane_enable_o,
    output logic line_enable_o,
    output logic [PixelColumnWidth-1:0] lane_x_o,

    // bounds of the line and the beat in stage 4, for the classification
    output size_t                              width_o,
    output size_t                              height_o,
    output logic signed [      BoundWidth-1:0] reach_top_o,
    output logic signed [      BoundWidth-1:0] reach_bottom_o,
    output row_t                               clamp_top_o,
    output row_t                               clamp_bottom_o,
    output column_t                            last_col_o,
    output row_t                               last_row_o,
    output logic                               top_last_o,
    output logic                               bottom_last_o,
    output logic                               beat_valid_o,
    output logic        [PixelColumnWidth-1:0] beat_x_o,

    // group
    output coord_group_t group_o
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned LaneShift = $clog2(Ppc);
  localparam int unsigned Reach = reach(Cfg);
  localparam int unsigned AxisU = 0;

  // clocks after the column read
  localparam int unsigned ColumnArrive = VertexReadLatency;
  localparam int unsigned BeatStages = CoordLatency;

  typedef logic [PixelColumnWidth-1:0] pixel_col_t;
  typedef logic signed [BoundWidth-1:0] bound_t;
  typedef logic [VertexColWidth-1:0] vertex_col_t;
  typedef logic [CellShift-1:0] offset_t;
  typedef logic [BandSlotWidth-1:0] slot_t;
  typedef logic [RowInBandWidth-1:0] row_in_band_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    pixel_col_t x;
  } beat_info_t;

  // line
  logic line_enable_q;
  logic [Channels-1:0][Ppc-1:0] lane_enable_q;
  row_t line_y_q;
  size_t line_width_q;
  size_t line_height_q;
  ring_pos_t line_ring_base_q;
  slot_t line_slot_q;
  row_in_band_t [Channels-1:0][Axes-1:0] line_row_q;
  vertex_col_t last_column_q;
  logic bounds_load_q;
  logic bounds_select_q;
  row_t reach_plus_q;
  row_t reach_minus_q;
  logic reach_above_q;
  logic reach_below_q;
  bound_t reach_top_q;
  bound_t reach_bottom_q;
  row_t clamp_top_q;
  row_t clamp_bottom_q;
  column_t last_col_q;
  row_t last_row_q;
  logic top_last_q;
  logic bottom_last_q;

  // column reads
  logic second_read_q;
  vertex_read_t read_q;
  logic [ColumnArrive:1] arrive_q;
  logic sum_valid_q;
  logic low_valid_q;
  logic [Channels-1:0][Axes-1:0] value_load_q;
  logic [Channels-1:0][Axes-1:0] cell_load_q;

  // beat pipeline
  beat_info_t beat_q[1:BeatStages-1];
  offset_t beat_offset;
  logic beat_first;
  logic [VertexColWidth-1:0] beat_cell;
  offset_t [Channels-1:0][Ppc-1:0][Axes-1:0] lane_offset_q;
  logic group_valid_q;
  logic group_first_q;
  logic group_last_q;

  // line setup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_enable_q   <= 1'b0;
      bounds_load_q   <= 1'b0;
      bounds_select_q <= 1'b0;
    end else begin
      bounds_load_q   <= line_i.valid;
      bounds_select_q <= bounds_load_q;
      if (line_i.valid) begin
        line_enable_q <= settings_i.enable;
      end
    end
  end

  // kept apart from the row copies, which equal the low bits of the line
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (line_i.valid) begin
      line_y_q      <= line_i.y;
      line_height_q <= line_i.height;
      last_column_q <= vertex_col_t'((line_i.width + size_t'(CellSize - 1)) >> CellShift);
    end
  end

  // The other line registers load under copies of the line valid from the timing unit, which
  // keep the load of each below 64. Copy 0 takes the width, ring base, slot and lane enables,
  // copy 1 the row copies.
  always_ff @(posedge clk_i) begin
    if (line_valid_i[0]) begin
      line_width_q     <= line_i.width;
      line_ring_base_q <= line_i.ring_base;
      line_slot_q      <= line_i.band_slot;
    end
  end

  // each channel and axis weighs its columns with its own copy of the row
  for (genvar channel = 0; channel < Channels; channel++) begin : gen_row_channel
    for (genvar axis = 0; axis < Axes; axis++) begin : gen_row_axis
      (* keep *)
      always_ff @(posedge clk_i) begin
        if (line_valid_i[1]) begin
          line_row_q[channel][axis] <= line_i.row_in_band;
        end
      end
    end
  end

  // The identity select of every channel and lane comes from a copy of the line enable of its
  // own, because the single flop drove over 500 loads. Each copy sits in an always_ff of its own
  // with the keep attribute, or synthesis merges the copies.
  for (genvar channel = 0; channel < Channels; channel++) begin : gen_enable_channel
    for (genvar lane = 0; lane < Ppc; lane++) begin : gen_enable_lane
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          lane_enable_q[channel][lane] <= 1'b0;
        end else if (line_valid_i[0]) begin
          lane_enable_q[channel][lane] <= settings_i.enable;
        end
      end
    end
  end

  // reach and clamp bounds of the line, sums first and the selects a clock later
  always_ff @(posedge clk_i) begin
    if (bounds_load_q) begin
      reach_top_q <= bound_t'(line_y_q) - bound_t'(Reach);
      reach_bottom_q <= bound_t'(line_y_q) + bound_t'(Reach);
      reach_plus_q <= line_y_q + row_t'(Reach);
      reach_minus_q <= line_y_q - row_t'(Reach);
      reach_above_q <= line_y_q >= row_t'(Reach);
      reach_below_q <= 32'(line_y_q) + Reach < 32'(line_height_q);
      last_col_q <= column_t'(line_width_q - size_t'(1));
      last_row_q <= row_t'(line_height_q - size_t'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (bounds_select_q) begin
      clamp_top_q <= reach_above_q ? reach_minus_q : '0;
      clamp_bottom_q <= reach_below_q ? reach_plus_q : last_row_q;
      top_last_q <= (reach_above_q ? reach_minus_q : '0) == last_row_q;
      bottom_last_q <= !reach_below_q || reach_plus_q == last_row_q;
    end
  end

  // beat position, lane 0 of the raster beat
  assign beat_offset = offset_t'(raster_i.beat << LaneShift);
  assign beat_first  = beat_offset == '0;
  assign beat_cell   = vertex_col_t'((32'(raster_i.beat) << LaneShift) >> CellShift);

  // column reads, columns 0 and 1 at the line setup and column i + 2 when cell i is entered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_read_q <= 1'b0;
      read_q        <= '0;
    end else begin
      second_read_q <= line_i.valid && settings_i.enable;
      read_q.valid  <= 1'b0;
      if (line_i.valid) begin
        read_q <= '{valid: settings_i.enable, top_slot: line_i.band_slot, column: '0};
      end else if (second_read_q) begin
        read_q <= '{valid: 1'b1, top_slot: line_slot_q, column: vertex_col_t'(1)};
      end else if (raster_i.valid && line_enable_q && beat_first &&
                   beat_cell + vertex_col_t'(2) <= last_column_q) begin
        read_q <= '{valid: 1'b1, top_slot: line_slot_q, column: beat_cell + vertex_col_t'(2)};
      end
    end
  end

  // column stages
  // kept, because the low valid equals every copy of the value load and would merge into one
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q    <= '0;
      sum_valid_q <= 1'b0;
      low_valid_q <= 1'b0;
    end else begin
      arrive_q    <= {arrive_q[ColumnArrive-1:1], read_q.valid};
      sum_valid_q <= arrive_q[ColumnArrive];
      low_valid_q <= sum_valid_q;
    end
  end

  // The enables of the held column values and of the next cell are copied per channel and axis,
  // because one flop cannot drive the whole bank in a clock after placement.
  for (genvar channel = 0; channel < Channels; channel++) begin : gen_load_channel
    for (genvar axis = 0; axis < Axes; axis++) begin : gen_load_axis
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          value_load_q[channel][axis] <= 1'b0;
        end else begin
          value_load_q[channel][axis] <= sum_valid_q;
        end
      end

      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cell_load_q[channel][axis] <= 1'b0;
        end else begin
          cell_load_q[channel][axis] <= low_valid_q;
        end
      end
    end
  end

  // each channel, lane and axis takes its own copy of the pixel offset in the cell
  for (genvar channel = 0; channel < Channels; channel++) begin : gen_offset_channel
    for (genvar lane = 0; lane < Ppc; lane++) begin : gen_offset_lane
      for (genvar axis = 0; axis < Axes; axis++) begin : gen_offset_axis
        (* keep *)
        always_ff @(posedge clk_i) begin
          lane_offset_q[channel][lane][axis] <= beat_offset | offset_t'(lane);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage < BeatStages; stage++) begin
        beat_q[stage] <= '0;
      end
    end else begin
      beat_q[1] <= '{
          valid: raster_i.valid,
          first: raster_i.first,
          last: raster_i.last,
          x: pixel_col_t'(raster_i.beat) << LaneShift
      };
      for (int stage = 2; stage < BeatStages; stage++) begin
        beat_q[stage] <= beat_q[stage-1];
      end
    end
  end

  // group flags in the clock of the lane records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= beat_q[4].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    group_first_q <= beat_q[4].first;
    group_last_q  <= beat_q[4].last;
  end

  assign vertex_read_o = read_q;

  assign row_o = line_row_q;
  assign value_load_o = value_load_q;
  assign cell_load_o = cell_load_q;

  assign offset_o = lane_offset_q;
  assign lane_enable_o = lane_enable_q;
  assign line_enable_o = line_enable_q;
  assign lane_x_o = beat_q[3].x;

  assign width_o = line_width_q;
  assign height_o = line_height_q;
  assign reach_top_o = reach_top_q;
  assign reach_bottom_o = reach_bottom_q;
  assign clamp_top_o = clamp_top_q;
  assign clamp_bottom_o = clamp_bottom_q;
  assign last_col_o = last_col_q;
  assign last_row_o = last_row_q;
  assign top_last_o = top_last_q;
  assign bottom_last_o = bottom_last_q;
  assign beat_valid_o = beat_q[4].valid;
  assign beat_x_o = beat_q[4].x;

  // the line fields hold from the line setup to the next one
  assign group_o = '{
          valid: group_valid_q,
          first: group_first_q,
          last: group_last_q,
          y: line_y_q,
          width: line_width_q,
          ring_base: line_ring_base_q
      };

  // configuration checks
  if (CellSize % Ppc != 0) begin : gen_bad_cell
    $error("gfbc_reproject_coord_line: pixels_per_clk must divide the cell size");
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  ReadInFrameColumns :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q.valid |-> read_q.column <= last_column_q || $past(
      line_i.valid
  ));

  ReadSlotInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q.valid |-> 32'(read_q.top_slot) < BandSlots);

  ReadOnlyWhenEnabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q.valid && !$past(
      line_i.valid
  ) |-> line_enable_q);

  BeatAfterSetup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_i.valid |-> !raster_i.valid && !beat_q[1].valid && !beat_q[2].valid &&
      !beat_q[3].valid && !beat_q[4].valid);

  CellStepsInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    raster_i.valid && beat_first && line_enable_q |-> !read_q.valid && arrive_q == '0 &&
      !sum_valid_q && !low_valid_q && !cell_load_q[0][AxisU]);

  GroupAligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    raster_i.valid |-> ##CoordLatency group_o.valid);

  LaneEnableCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_enable_q == {(Channels * Ppc) {line_enable_q}});

  RowCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_i.valid |=> line_row_q == {(Channels * Axes) {line_row_q[0][AxisU]}});

  LineValidCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_valid_i == {LineValidCopies{line_i.valid}});

  LoadCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    value_load_q == {(Channels * Axes) {low_valid_q}} &&
      cell_load_q == {(Channels * Axes) {cell_load_q[0][AxisU]}});

  for (genvar channel = 0; channel < Channels; channel++) begin : gen_offset_check
    for (genvar lane = 0; lane < Ppc; lane++) begin : gen_lane
      for (genvar axis = 0; axis < Axes; axis++) begin : gen_axis
        OffsetCopiesAgree :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          beat_q[1].valid |->
            lane_offset_q[channel][lane][axis] == (lane_offset_q[0][0][AxisU] | offset_t'(lane)));
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
