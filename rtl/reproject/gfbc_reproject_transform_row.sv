module gfbc_reproject_transform_row
  import gfbc_reproject_pkg::*;
  import gfbc_reproject_arith_pkg::*;
#(
    // the row whose total is the denominator also keeps copies of its leading bit
    parameter int unsigned Denominator = 1,
    localparam int unsigned Operands = 2,
    localparam int unsigned NumeratorRows = 2
) (
    input logic clk_i,

    input vertex_pos_t [Operands-1:0] position_i,
    input linear_t     [Operands-1:0] linear_i,
    input linear_t                    constant_i,

    output numerator_t                     homogeneous_o,
    output logic       [NumeratorRows-1:0] lead_o
);

  // partial product rows and widths
  localparam int unsigned PositionSign = VertexPosWidth - 1;
  localparam int unsigned ProductRows = VertexPosWidth + 1;
  localparam int unsigned SumRows = 2 * Operands + 1;
  localparam int unsigned ConstantShift = NumeratorFrac - TranslationFrac;

  typedef logic [ArithWidth-1:0] wide_t;

  typedef struct packed {
    logic [NumeratorWidth-1:0] carry;
    logic [NumeratorWidth-1:0] sum;
  } numerator_pair_t;

  arith_rows_t product_rows[Operands];
  arith_pair_t product[Operands];
  numerator_pair_t product_q[Operands];
  arith_rows_t sum_rows;
  arith_pair_t sum;
  numerator_pair_t sum_q;
  // only the bits of the numerator format are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t homogeneous_total;
  /* verilator lint_on UNUSEDSIGNAL */
  numerator_t homogeneous_q;

  // coefficient times position, the sign bit of the position subtracting its row
  always_comb begin
    for (int operand = 0; operand < Operands; operand++) begin
      product_rows[operand] = '0;
      for (int unsigned index = 0; index < PositionSign; index++) begin
        if (position_i[operand][index]) begin
          product_rows[operand][index] = wide_t'(linear_i[operand]) << index;
        end
      end
      if (position_i[operand][PositionSign]) begin
        product_rows[operand][PositionSign]   = ~wide_t'(linear_i[operand]) << PositionSign;
        product_rows[operand][PositionSign+1] = wide_t'(1) << PositionSign;
      end
    end
  end

  always_comb begin
    for (int operand = 0; operand < Operands; operand++) begin
      product[operand] = carry_save_compress(product_rows[operand], ProductRows);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int operand = 0; operand < Operands; operand++) begin
      product_q[operand] <= '{
          carry: NumeratorWidth'(product[operand].carry),
          sum: NumeratorWidth'(product[operand].sum)
      };
    end
  end

  // both products and the translation
  always_comb begin
    sum_rows = '0;
    for (int operand = 0; operand < Operands; operand++) begin
      sum_rows[2*operand]   = wide_t'(product_q[operand].sum);
      sum_rows[2*operand+1] = wide_t'(product_q[operand].carry);
    end
    sum_rows[2*Operands] = wide_t'(constant_i) << ConstantShift;
  end

  assign sum = carry_save_compress(sum_rows, SumRows);

  always_ff @(posedge clk_i) begin
    sum_q <= '{carry: NumeratorWidth'(sum.carry), sum: NumeratorWidth'(sum.sum)};
  end

  assign homogeneous_total = segmented_add(wide_t'(sum_q.sum), wide_t'(sum_q.carry));

  always_ff @(posedge clk_i) begin
    homogeneous_q <= numerator_t'(homogeneous_total);
  end

  assign homogeneous_o = homogeneous_q;

  // each numerator shift takes a copy of the leading denominator bit, which also selects the
  // mantissa
  if (Denominator != 0) begin : gen_lead
    for (genvar row = 0; row < NumeratorRows; row++) begin : gen_lead_copy
      (* keep *)
      always_ff @(posedge clk_i) begin
        lead_o[row] <= homogeneous_total[DenominatorFrac];
      end
    end
  end else begin : gen_no_lead
    assign lead_o = '0;
  end

  // configuration checks
  if (ProductRows > ArithRows) begin : gen_bad_rows
    $error("gfbc_reproject_transform_row: more product rows than the compressor takes");
  end

endmodule
