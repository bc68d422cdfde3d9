module gfbc_reproject_coord
  import gfbc_reproject_pkg::*;
  import gfbc_reproject_arith_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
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
  localparam int unsigned LaneShift = $clog2(Ppc);
  localparam int unsigned Reach = reach(Cfg);
  localparam int unsigned Axes = 2;
  localparam int unsigned AxisU = 0;
  localparam int unsigned AxisV = 1;

  // widths
  localparam int unsigned PixelColumnWidth = ColumnWidth + 1;
  localparam int unsigned TapWidth = SourceWidth - SourceFrac;
  localparam int unsigned BoundWidth = RowWidth + 2;
  localparam int unsigned ColumnDiffWidth = ColumnValueWidth + 1;
  localparam int unsigned ColumnRounding = 1 << (PositionValueFrac - SourceFrac - 1 - CellShift);
  localparam int unsigned SourceShift = PositionValueFrac - SourceFrac;

  // carry splits of the wide sums, each half ripples in its own clock
  localparam int unsigned ValueLowWidth = ColumnValueWidth / 2;
  localparam int unsigned ValueHighWidth = ColumnValueWidth - ValueLowWidth;
  localparam int unsigned DiffHighWidth = ColumnDiffWidth - ValueLowWidth;
  localparam int unsigned PositionLowWidth = SourceShift + SourceFrac;
  localparam int unsigned PositionHighWidth = PositionValueWidth - PositionLowWidth;
  localparam int unsigned SourceLowWidth = PositionLowWidth - SourceShift;

  // operands of the carry-save sums
  localparam int unsigned ColumnTerms = 2 + 2 * RowInBandWidth;
  localparam int unsigned PositionTerms = 1 + CellShift;

  // clocks after the column read
  localparam int unsigned ColumnArrive = VertexReadLatency;
  localparam int unsigned BeatStages = CoordLatency;

  typedef logic [PixelColumnWidth-1:0] pixel_col_t;
  typedef logic signed [TapWidth-1:0] tap_t;
  typedef logic signed [BoundWidth-1:0] bound_t;
  typedef logic signed [ColumnDiffWidth-1:0] column_diff_t;
  typedef logic [VertexColWidth-1:0] vertex_col_t;
  typedef logic [CellShift-1:0] offset_t;
  typedef logic [BandSlotWidth-1:0] slot_t;
  typedef logic [RowInBandWidth-1:0] row_in_band_t;
  typedef logic [$clog2(Ppc+1)-1:0] count_t;
  typedef logic [ValueLowWidth-1:0] value_low_t;
  typedef logic [ValueHighWidth-1:0] value_high_t;
  typedef logic [DiffHighWidth-1:0] diff_high_t;
  typedef logic [PositionHighWidth-1:0] position_high_t;
  typedef logic [PositionLowWidth-1:0] position_low_t;
  typedef logic [SourceLowWidth-1:0] source_low_t;

  typedef column_value_t [Axes-1:0] column_pair_t;
  typedef column_diff_t [Axes-1:0] diff_pair_t;
  typedef source_t [Axes-1:0] source_pair_t;

  typedef logic [PositionValueWidth-1:0] term_t;

  typedef struct packed {
    term_t sum;
    term_t carry;
  } carry_save_t;

  typedef struct packed {
    column_value_t sum;
    column_value_t carry;
  } column_save_t;

  // a vertex column interpolated for the line, left value and step to the next column
  typedef struct packed {
    column_pair_t [Channels-1:0] left;
    diff_pair_t [Channels-1:0] diff;
    logic [Channels-1:0] invalid;
  } cell_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    pixel_col_t x;
  } beat_info_t;

  // 32 top + 128 + y (bottom - top), with -top taken as its complement and the ones carried in y
  function automatic column_save_t column_terms(transformed_t top, transformed_t bottom,
                                                row_in_band_t row);
    arith_rows_t terms;
    term_t       top_term;
    term_t       bottom_term;
    arith_pair_t value;

    top_term = term_t'(column_value_t'(top));
    bottom_term = term_t'(column_value_t'(bottom));
    terms = '0;
    terms[0] = arith_word_t'(term_t'((top_term << CellShift) | term_t'(row)));
    terms[1] = arith_word_t'(ColumnRounding);
    for (int unsigned bit_index = 0; bit_index < RowInBandWidth; bit_index++) begin
      if (row[bit_index]) begin
        terms[2+bit_index] = arith_word_t'(term_t'(bottom_term << bit_index));
        terms[2+RowInBandWidth+bit_index] = arith_word_t'(term_t'(~top_term << bit_index));
      end
    end
    value = carry_save_compress(terms, ColumnTerms);
    return '{sum: column_value_t'(value.sum), carry: column_value_t'(value.carry)};
  endfunction

  // 32 left + x (right - left)
  function automatic carry_save_t position_terms(column_value_t left, column_diff_t diff,
                                                 offset_t offset);
    arith_rows_t terms;
    arith_pair_t value;
    terms = '0;
    terms[0] = arith_word_t'(term_t'(term_t'(position_value_t'(left)) << CellShift));
    for (int unsigned bit_index = 0; bit_index < CellShift; bit_index++) begin
      if (offset[bit_index]) begin
        terms[1+bit_index] = arith_word_t'(term_t'(term_t'(position_value_t'(diff)) << bit_index));
      end
    end
    value = carry_save_compress(terms, PositionTerms);
    return '{sum: term_t'(value.sum), carry: term_t'(value.carry)};
  endfunction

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
  column_save_t [Channels-1:0][Axes-1:0] column_sum_q;
  logic [Channels-1:0] column_invalid_q[2];
  value_low_t [Channels-1:0][Axes-1:0] value_low_q;
  logic [Channels-1:0][Axes-1:0] value_carry_q;
  value_high_t [Channels-1:0][Axes-1:0] sum_high_q;
  value_high_t [Channels-1:0][Axes-1:0] carry_high_q;
  column_pair_t [Channels-1:0] column_value_q;
  logic [Channels-1:0] column_value_invalid_q;
  column_pair_t [Channels-1:0] column_prev_q;
  logic [Channels-1:0] column_prev_invalid_q;
  value_low_t [Channels-1:0][Axes-1:0] diff_low_q;
  logic [Channels-1:0][Axes-1:0] diff_carry_q;
  cell_t next_cell_q;
  cell_t cell_q;

  // beat pipeline
  beat_info_t beat_q[1:BeatStages-1];
  offset_t beat_offset;
  logic beat_first;
  logic [VertexColWidth-1:0] beat_cell;
  cell_t select_q;
  offset_t [Channels-1:0][Ppc-1:0][Axes-1:0] lane_offset_q;
  carry_save_t [Channels-1:0][Ppc-1:0][Axes-1:0] position_q;
  logic [Channels-1:0] position_invalid_q;
  source_low_t [Channels-1:0][Ppc-1:0][Axes-1:0] source_low_q;
  logic [Channels-1:0][Ppc-1:0][Axes-1:0] source_carry_q;
  position_high_t [Channels-1:0][Ppc-1:0][Axes-1:0] position_sum_high_q;
  position_high_t [Channels-1:0][Ppc-1:0][Axes-1:0] position_carry_high_q;
  logic [Channels-1:0] source_low_invalid_q;
  logic group_first_q;
  logic group_last_q;
  source_pair_t [Channels-1:0][Ppc-1:0] source_q;
  logic [Channels-1:0] source_invalid_q;
  logic group_valid_q;
  coord_lane_t [Channels-1:0][Ppc-1:0] lanes_q;
  logic [RangePixelsWidth-1:0] range_pixels_q;

  // line setup
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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
      always_ff @(posedge clk_i or negedge rst_n) begin
        if (!rst_n) begin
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
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  assign vertex_read_o = read_q;

  // column stages
  // kept, because the low valid equals every copy of the value load and would merge into one
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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
      always_ff @(posedge clk_i or negedge rst_n) begin
        if (!rst_n) begin
          value_load_q[channel][axis] <= 1'b0;
        end else begin
          value_load_q[channel][axis] <= sum_valid_q;
        end
      end

      (* keep *)
      always_ff @(posedge clk_i or negedge rst_n) begin
        if (!rst_n) begin
          cell_load_q[channel][axis] <= 1'b0;
        end else begin
          cell_load_q[channel][axis] <= low_valid_q;
        end
      end
    end
  end

  // vertical interpolation, 32 top + y (bottom - top) in carry-save form
  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < Channels; channel++) begin
      column_sum_q[channel][AxisU] <= column_terms(
          vertex_column_i.top[channel].u,
          vertex_column_i.bottom[channel].u,
          line_row_q[channel][AxisU]
      );
      column_sum_q[channel][AxisV] <= column_terms(
          vertex_column_i.top[channel].v,
          vertex_column_i.bottom[channel].v,
          line_row_q[channel][AxisV]
      );
      column_invalid_q[0][channel] <=
          !(vertex_column_i.top[channel].valid && vertex_column_i.bottom[channel].valid);
    end
  end

  // low half of the column value
  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int axis = 0; axis < Axes; axis++) begin
        {value_carry_q[channel][axis], value_low_q[channel][axis]} <= (ValueLowWidth + 1)'(split_add(
            arith_word_t'(value_low_t'(column_sum_q[channel][axis].sum)),
            arith_word_t'(value_low_t'(column_sum_q[channel][axis].carry)),
            1'b0
        ));
        sum_high_q[channel][axis] <=
            value_high_t'(column_sum_q[channel][axis].sum >> ValueLowWidth);
        carry_high_q[channel][axis] <=
            value_high_t'(column_sum_q[channel][axis].carry >> ValueLowWidth);
      end
    end
    column_invalid_q[1] <= column_invalid_q[0];
  end

  // high half of the value, and the low half of its step from the column before
  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int axis = 0; axis < Axes; axis++) begin
        if (value_load_q[channel][axis]) begin
          column_value_q[channel][axis] <= {
            value_high_t'(split_add(
                arith_word_t'(sum_high_q[channel][axis]),
                arith_word_t'(carry_high_q[channel][axis]),
                value_carry_q[channel][axis]
            )),
            value_low_q[channel][axis]
          };
          column_prev_q[channel][axis] <= column_value_q[channel][axis];
        end
        {diff_carry_q[channel][axis], diff_low_q[channel][axis]} <= (ValueLowWidth + 1)'(split_add(
            arith_word_t'(value_low_q[channel][axis]),
            arith_word_t'(value_low_t'(~column_value_q[channel][axis])),
            1'b1
        ));
      end
      if (value_load_q[channel][AxisU]) begin
        column_value_invalid_q[channel] <= column_invalid_q[1][channel];
        column_prev_invalid_q[channel]  <= column_value_invalid_q[channel];
      end
    end
  end

  // cell of the newest two columns
  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int axis = 0; axis < Axes; axis++) begin
        if (cell_load_q[channel][axis]) begin
          next_cell_q.left[channel][axis] <= column_prev_q[channel][axis];
          next_cell_q.diff[channel][axis] <= {
            diff_high_t'(split_add(
                arith_word_t'(diff_high_t'(column_value_t'(column_value_q[channel][axis]) >>> ValueLowWidth)),
                arith_word_t'(diff_high_t'(~(column_value_t'(column_prev_q[channel][axis]) >>> ValueLowWidth))),
                diff_carry_q[channel][axis]
            )),
            diff_low_q[channel][axis]
          };
        end
      end
      if (cell_load_q[channel][AxisU]) begin
        next_cell_q.invalid[channel] <=
            column_value_invalid_q[channel] | column_prev_invalid_q[channel];
      end
    end
  end

  // cell of the beat, the next cell at its first beat
  always_ff @(posedge clk_i) begin
    if (raster_i.valid && beat_first) begin
      cell_q <= next_cell_q;
    end
  end

  always_ff @(posedge clk_i) begin
    select_q <= beat_first ? next_cell_q : cell_q;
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

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  // 32 left + x (right - left) for every lane, in carry-save form
  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int lane = 0; lane < Ppc; lane++) begin
        for (int axis = 0; axis < Axes; axis++) begin
          position_q[channel][lane][axis] <= position_terms(
              select_q.left[channel][axis],
              select_q.diff[channel][axis],
              lane_offset_q[channel][lane][axis]
          );
        end
      end
    end
    position_invalid_q <= select_q.invalid;
  end

  // low bits of the position, kept only as far as the source fraction and the carry out
  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int lane = 0; lane < Ppc; lane++) begin
        for (int axis = 0; axis < Axes; axis++) begin
          {source_carry_q[channel][lane][axis], source_low_q[channel][lane][axis]} <=
              (SourceLowWidth + 1)'(split_add(
              arith_word_t'(position_low_t'(position_q[channel][lane][axis].sum)),
              arith_word_t'(position_low_t'(position_q[channel][lane][axis].carry)),
              1'b0
          ) >> SourceShift);
          position_sum_high_q[channel][lane][axis] <=
              position_high_t'(position_q[channel][lane][axis].sum >> PositionLowWidth);
          position_carry_high_q[channel][lane][axis] <=
              position_high_t'(position_q[channel][lane][axis].carry >> PositionLowWidth);
        end
      end
    end
    source_low_invalid_q <= position_invalid_q;
  end

  // high bits and the rounded source position, or the identity
  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int lane = 0; lane < Ppc; lane++) begin
        for (int axis = 0; axis < Axes; axis++) begin
          source_q[channel][lane][axis] <= {
            position_high_t'(split_add(
                arith_word_t'(position_sum_high_q[channel][lane][axis]),
                arith_word_t'(position_carry_high_q[channel][lane][axis]),
                source_carry_q[channel][lane][axis]
            )),
            source_low_q[channel][lane][axis]
          };
        end
        if (!lane_enable_q[channel][lane]) begin
          source_q[channel][lane][AxisU] <=
              source_t'(pixel_col_t'(beat_q[3].x + pixel_col_t'(lane))) <<< SourceFrac;
          source_q[channel][lane][AxisV] <= source_t'(line_y_q) <<< SourceFrac;
        end
      end
    end
    source_invalid_q <= line_enable_q ? source_low_invalid_q : '0;
  end

  // classification and taps clamped to the frame and the reach
  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int lane = 0; lane < Ppc; lane++) begin
        lanes_q[channel][lane] <= classify(source_q[channel][lane], source_invalid_q[channel],
                                           beat_q[4].x + pixel_col_t'(lane));
      end
    end
    group_first_q <= beat_q[4].first;
    group_last_q  <= beat_q[4].last;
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
    outside = col < 0 || col >= tap_t'(line_width_q) || row < 0 || row >= tap_t'(line_height_q);
    out_of_reach = row < tap_t'(reach_top_q) || row > tap_t'(reach_bottom_q);

    if (invalid) begin
      lane.kind = LaneVoid;
    end else if (x >= pixel_col_t'(line_width_q) || outside) begin
      lane.kind = LaneFill;
    end else if (out_of_reach) begin
      lane.kind = LaneRange;
    end else begin
      lane.kind = LaneBlend;
    end

    if (col < 0) begin
      lane.col = '0;
    end else if (col > tap_t'(last_col_q)) begin
      lane.col = last_col_q;
    end else begin
      lane.col = column_t'(col);
    end
    if (row < tap_t'(clamp_top_q)) begin
      lane.row = clamp_top_q;
    end else if (row > tap_t'(clamp_bottom_q)) begin
      lane.row = clamp_bottom_q;
    end else begin
      lane.row = row_t'(row);
    end
    lane.col_edge = col >= tap_t'(last_col_q);
    lane.row_edge = bottom_last_q && (row >= tap_t'(last_row_q) || top_last_q);
    lane.frac_x   = frac_t'(source[AxisU]);
    lane.frac_y   = frac_t'(source[AxisV]);
    return lane;
  endfunction

  // pixels with a channel filled for reach
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q  <= 1'b0;
      range_pixels_q <= '0;
    end else begin
      group_valid_q <= beat_q[4].valid;
      range_pixels_q <= beat_q[4].valid ? RangePixelsWidth'(range_count(
          source_q, source_invalid_q, beat_q[4].x
      )) : '0;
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

  // the line fields hold from the line setup to the next one
  assign group_o = '{
          valid: group_valid_q,
          first: group_first_q,
          last: group_last_q,
          y: line_y_q,
          width: line_width_q,
          ring_base: line_ring_base_q
      };
  assign lanes_o = lanes_q;
  assign range_pixels_o = range_pixels_q;

  // configuration checks
  if (Ppc > (1 << RangePixelsWidth) - 1) begin : gen_bad_ppc
    $error("gfbc_reproject_coord: range pixel count too narrow");
  end
  if (CellSize % Ppc != 0) begin : gen_bad_cell
    $error("gfbc_reproject_coord: pixels_per_clk must divide the cell size");
  end
  if (ColumnTerms > ArithRows || PositionTerms > ArithRows) begin : gen_bad_terms
    $error("gfbc_reproject_coord: more terms than the compressor takes");
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  ReadInFrameColumns :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    read_q.valid |-> read_q.column <= last_column_q || $past(
      line_i.valid
  ));

  ReadSlotInRange :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    read_q.valid |-> 32'(read_q.top_slot) < BandSlots);

  ReadOnlyWhenEnabled :
  assert property (@(posedge clk_i) disable iff (!rst_n) read_q.valid && !$past(
      line_i.valid
  ) |-> line_enable_q);

  BeatAfterSetup :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    line_i.valid |-> !raster_i.valid && !beat_q[1].valid && !beat_q[2].valid &&
      !beat_q[3].valid && !beat_q[4].valid);

  CellStepsInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    raster_i.valid && beat_first && line_enable_q |-> !read_q.valid && arrive_q == '0 &&
      !sum_valid_q && !low_valid_q && !cell_load_q[0][AxisU]);

  GroupAligned :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    raster_i.valid |-> ##CoordLatency group_o.valid);

  RangeOnlyWithGroup :
  assert property (@(posedge clk_i) disable iff (!rst_n) !group_o.valid |-> range_pixels_o == '0);

  RangeWithinGroup :
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(range_pixels_o) <= Ppc);

  LaneEnableCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    lane_enable_q == {(Channels * Ppc) {line_enable_q}});

  RowCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    line_i.valid |=> line_row_q == {(Channels * Axes) {line_row_q[0][AxisU]}});

  LineValidCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    line_valid_i == {LineValidCopies{line_i.valid}});

  LoadCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    value_load_q == {(Channels * Axes) {low_valid_q}} &&
      cell_load_q == {(Channels * Axes) {cell_load_q[0][AxisU]}});

  for (genvar channel = 0; channel < Channels; channel++) begin : gen_offset_check
    for (genvar lane = 0; lane < Ppc; lane++) begin : gen_lane
      for (genvar axis = 0; axis < Axes; axis++) begin : gen_axis
        OffsetCopiesAgree :
        assert property (@(posedge clk_i) disable iff (!rst_n)
          beat_q[1].valid |->
            lane_offset_q[channel][lane][axis] == (lane_offset_q[0][0][AxisU] | offset_t'(lane)));
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
