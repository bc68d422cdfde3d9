module gfbc_reproject_coord_column
  import gfbc_reproject_pkg::*;
  import gfbc_reproject_arith_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault,
    localparam int unsigned Axes = 2,
    localparam int unsigned ColumnDiffWidth = ColumnValueWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // raster beat, only the valid and the beat are read
    /* verilator lint_off UNUSEDSIGNAL */
    input raster_t raster_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // vertex column of this channel
    input vertex_t top_i,
    input vertex_t bottom_i,

    // row copies and loads of this channel
    input logic [Axes-1:0][RowInBandWidth-1:0] row_i,
    input logic [Axes-1:0]                     value_load_i,
    input logic [Axes-1:0]                     cell_load_i,

    // cell of the beat, a clock before its interpolation
    output column_value_t [Axes-1:0]                      left_o,
    output logic          [Axes-1:0][ColumnDiffWidth-1:0] diff_o,
    output logic                                          invalid_o
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned LaneShift = $clog2(Ppc);
  localparam int unsigned AxisU = 0;
  localparam int unsigned AxisV = 1;

  localparam int unsigned ColumnRounding = 1 << (PositionValueFrac - SourceFrac - 1 - CellShift);

  // carry splits of the wide sums, each half ripples in its own clock
  localparam int unsigned ValueLowWidth = ColumnValueWidth / 2;
  localparam int unsigned ValueHighWidth = ColumnValueWidth - ValueLowWidth;
  localparam int unsigned DiffHighWidth = ColumnDiffWidth - ValueLowWidth;

  // operands of the carry-save sum
  localparam int unsigned ColumnTerms = 2 + 2 * RowInBandWidth;

  typedef logic signed [ColumnDiffWidth-1:0] column_diff_t;
  typedef logic [CellShift-1:0] offset_t;
  typedef logic [RowInBandWidth-1:0] row_in_band_t;
  typedef logic [ValueLowWidth-1:0] value_low_t;
  typedef logic [ValueHighWidth-1:0] value_high_t;
  typedef logic [DiffHighWidth-1:0] diff_high_t;

  typedef column_value_t [Axes-1:0] column_pair_t;
  typedef column_diff_t [Axes-1:0] diff_pair_t;

  typedef logic [PositionValueWidth-1:0] term_t;

  typedef struct packed {
    column_value_t sum;
    column_value_t carry;
  } column_save_t;

  // a vertex column interpolated for the line, left value and step to the next column
  typedef struct packed {
    column_pair_t left;
    diff_pair_t diff;
    logic invalid;
  } cell_t;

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

  // column stages
  column_save_t [Axes-1:0] column_sum_q;
  logic column_invalid_q[2];
  value_low_t [Axes-1:0] value_low_q;
  logic [Axes-1:0] value_carry_q;
  value_high_t [Axes-1:0] sum_high_q;
  value_high_t [Axes-1:0] carry_high_q;
  column_pair_t column_value_q;
  logic column_value_invalid_q;
  column_pair_t column_prev_q;
  logic column_prev_invalid_q;
  value_low_t [Axes-1:0] diff_low_q;
  logic [Axes-1:0] diff_carry_q;
  cell_t next_cell_q;
  cell_t cell_q;

  // beat
  offset_t beat_offset;
  logic beat_first;
  cell_t select_q;

  // vertical interpolation, 32 top + y (bottom - top) in carry-save form
  always_ff @(posedge clk_i) begin
    column_sum_q[AxisU] <= column_terms(top_i.u, bottom_i.u, row_i[AxisU]);
    column_sum_q[AxisV] <= column_terms(top_i.v, bottom_i.v, row_i[AxisV]);
    column_invalid_q[0] <= !(top_i.valid && bottom_i.valid);
  end

  // low half of the column value
  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < Axes; axis++) begin
      {value_carry_q[axis], value_low_q[axis]} <= (ValueLowWidth + 1)'(split_add(
          arith_word_t'(value_low_t'(column_sum_q[axis].sum)),
          arith_word_t'(value_low_t'(column_sum_q[axis].carry)),
          1'b0
      ));
      sum_high_q[axis] <= value_high_t'(column_sum_q[axis].sum >> ValueLowWidth);
      carry_high_q[axis] <= value_high_t'(column_sum_q[axis].carry >> ValueLowWidth);
    end
    column_invalid_q[1] <= column_invalid_q[0];
  end

  // high half of the value, and the low half of its step from the column before
  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < Axes; axis++) begin
      if (value_load_i[axis]) begin
        column_value_q[axis] <= {
          value_high_t'(split_add(
              arith_word_t'(sum_high_q[axis]),
              arith_word_t'(carry_high_q[axis]),
              value_carry_q[axis]
          )),
          value_low_q[axis]
        };
        column_prev_q[axis] <= column_value_q[axis];
      end
      {diff_carry_q[axis], diff_low_q[axis]} <= (ValueLowWidth + 1)'(split_add(
          arith_word_t'(value_low_q[axis]), arith_word_t'(value_low_t'(~column_value_q[axis])), 1'b1
      ));
    end
    if (value_load_i[AxisU]) begin
      column_value_invalid_q <= column_invalid_q[1];
      column_prev_invalid_q  <= column_value_invalid_q;
    end
  end

  // cell of the newest two columns
  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < Axes; axis++) begin
      if (cell_load_i[axis]) begin
        next_cell_q.left[axis] <= column_prev_q[axis];
        next_cell_q.diff[axis] <= {
          diff_high_t'(split_add(
              arith_word_t'(diff_high_t'(column_value_t'(column_value_q[axis]) >>> ValueLowWidth)),
              arith_word_t'(diff_high_t'(~(column_value_t'(column_prev_q[axis]) >>> ValueLowWidth))),
              diff_carry_q[axis]
          )),
          diff_low_q[axis]
        };
      end
    end
    if (cell_load_i[AxisU]) begin
      next_cell_q.invalid <= column_value_invalid_q | column_prev_invalid_q;
    end
  end

  // cell of the beat, the next cell at its first beat
  assign beat_offset = offset_t'(raster_i.beat << LaneShift);
  assign beat_first  = beat_offset == '0;

  always_ff @(posedge clk_i) begin
    if (raster_i.valid && beat_first) begin
      cell_q <= next_cell_q;
    end
  end

  always_ff @(posedge clk_i) begin
    select_q <= beat_first ? next_cell_q : cell_q;
  end

  assign left_o = select_q.left;
  assign diff_o = select_q.diff;
  assign invalid_o = select_q.invalid;

  // configuration checks
  if (ColumnTerms > ArithRows) begin : gen_bad_terms
    $error("gfbc_reproject_coord_column: more terms than the compressor takes");
  end

  // assertions
`ifndef SYNTHESIS
  // the invalid flag loads under the u enables alone, so both axes must load together
  AxesLoadTogether :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    value_load_i == {Axes{value_load_i[AxisU]}} && cell_load_i == {Axes{cell_load_i[AxisU]}});
`endif

endmodule
