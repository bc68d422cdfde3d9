module gfbc_reproject_coord_lane
  import gfbc_reproject_pkg::*;
  import gfbc_reproject_arith_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault,
    parameter int unsigned Lane = 0,
    localparam int unsigned Axes = 2,
    localparam int unsigned ColumnDiffWidth = ColumnValueWidth + 1,
    localparam int unsigned PixelColumnWidth = ColumnWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // cell of the beat in this channel
    input column_value_t [Axes-1:0]                      left_i,
    input logic          [Axes-1:0][ColumnDiffWidth-1:0] diff_i,

    // pixel offset in the cell, a clock ahead of the interpolation
    input logic [Axes-1:0][CellShift-1:0] offset_i,

    // identity select, beat column in stage 3 and line
    input logic                        enable_i,
    input logic [PixelColumnWidth-1:0] x_i,
    input row_t                        y_i,

    // source position, a clock before the classification
    output source_t [Axes-1:0] source_o
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned AxisU = 0;
  localparam int unsigned AxisV = 1;

  localparam int unsigned SourceShift = PositionValueFrac - SourceFrac;

  // carry split of the position, each half ripples in its own clock
  localparam int unsigned PositionLowWidth = SourceShift + SourceFrac;
  localparam int unsigned PositionHighWidth = PositionValueWidth - PositionLowWidth;
  localparam int unsigned SourceLowWidth = PositionLowWidth - SourceShift;

  // operands of the carry-save sum
  localparam int unsigned PositionTerms = 1 + CellShift;

  typedef logic [PixelColumnWidth-1:0] pixel_col_t;
  typedef logic signed [ColumnDiffWidth-1:0] column_diff_t;
  typedef logic [CellShift-1:0] offset_t;
  typedef logic [PositionHighWidth-1:0] position_high_t;
  typedef logic [PositionLowWidth-1:0] position_low_t;
  typedef logic [SourceLowWidth-1:0] source_low_t;

  typedef logic [PositionValueWidth-1:0] term_t;

  typedef struct packed {
    term_t sum;
    term_t carry;
  } carry_save_t;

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

  carry_save_t [Axes-1:0] position_q;
  source_low_t [Axes-1:0] source_low_q;
  logic [Axes-1:0] source_carry_q;
  position_high_t [Axes-1:0] position_sum_high_q;
  position_high_t [Axes-1:0] position_carry_high_q;
  source_t [Axes-1:0] source_q;

  // 32 left + x (right - left) in carry-save form
  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < Axes; axis++) begin
      position_q[axis] <= position_terms(left_i[axis], diff_i[axis], offset_i[axis]);
    end
  end

  // low bits of the position, kept only as far as the source fraction and the carry out
  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < Axes; axis++) begin
      {source_carry_q[axis], source_low_q[axis]} <= (SourceLowWidth + 1)'(split_add(
          arith_word_t'(position_low_t'(position_q[axis].sum)),
          arith_word_t'(position_low_t'(position_q[axis].carry)),
          1'b0
      ) >> SourceShift);
      position_sum_high_q[axis] <= position_high_t'(position_q[axis].sum >> PositionLowWidth);
      position_carry_high_q[axis] <= position_high_t'(position_q[axis].carry >> PositionLowWidth);
    end
  end

  // high bits and the rounded source position, or the identity
  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < Axes; axis++) begin
      source_q[axis] <= {
        position_high_t'(split_add(
            arith_word_t'(position_sum_high_q[axis]),
            arith_word_t'(position_carry_high_q[axis]),
            source_carry_q[axis]
        )),
        source_low_q[axis]
      };
    end
    if (!enable_i) begin
      source_q[AxisU] <= source_t'(pixel_col_t'(x_i + pixel_col_t'(Lane))) <<< SourceFrac;
      source_q[AxisV] <= source_t'(y_i) <<< SourceFrac;
    end
  end

  assign source_o = source_q;

  // configuration checks
  if (PositionTerms > ArithRows) begin : gen_bad_terms
    $error("gfbc_reproject_coord_lane: more terms than the compressor takes");
  end
  if (Lane >= Ppc) begin : gen_bad_lane
    $error("gfbc_reproject_coord_lane: lane outside the beat");
  end

  // assertions
`ifndef SYNTHESIS
  // both axes of the lane take the same offset, whose low bits are the lane
  OffsetOfLane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offset_i == {Axes{offset_i[AxisU]}} &&
      (offset_i[AxisU] & offset_t'(Ppc - 1)) == offset_t'(Lane));
`endif

endmodule
