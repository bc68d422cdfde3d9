module gfbc_reproject_transform_quotient
  import gfbc_reproject_pkg::*;
  import gfbc_reproject_arith_pkg::*;
#(
    parameter int unsigned ReciprocalLatency = 9
) (
    input logic clk_i,

    // the bits below the short numerator are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input numerator_t homogeneous_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       lead_i,
    input recip_t     recip_i,
    input logic       in_domain_i,

    output transformed_t value_o
);

  localparam int unsigned QuotientRows = RecipWidth + 1;
  localparam int unsigned QuotientWidth = ProductWidth + 1;
  localparam int unsigned QuotientShift = NumeratorShortFrac + RecipFrac - TransformedFrac;
  localparam int unsigned RoundedWidth = ProductWidth + 1 - QuotientShift;

  typedef logic signed [NumeratorShortWidth:0] numerator_scaled_t;
  typedef logic signed [RoundedWidth-1:0] rounded_t;
  typedef logic [ArithWidth-1:0] wide_t;

  typedef struct packed {
    logic [QuotientWidth-1:0] carry;
    logic [QuotientWidth-1:0] sum;
  } quotient_pair_t;

  numerator_scaled_t pending_q[ReciprocalLatency+1];
  arith_rows_t quotient_rows;
  arith_pair_t quotient;
  quotient_pair_t quotient_q;
  // only the bits of the rounded format are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t quotient_total;
  /* verilator lint_on UNUSEDSIGNAL */
  rounded_t rounded_q;
  transformed_t value_q;

  // the numerator takes the exponent of the mantissa and waits for the reciprocal
  always_ff @(posedge clk_i) begin
    pending_q[0] <= numerator_scaled_t'($signed(
        homogeneous_i[NumeratorWidth-1-:NumeratorShortWidth]
    )) <<< !lead_i;
    for (int stage = 1; stage <= ReciprocalLatency; stage++) begin
      pending_q[stage] <= pending_q[stage-1];
    end
  end

  // quotient with the rounding constant as one more row
  always_comb begin
    quotient_rows = '0;
    for (int unsigned index = 0; index < RecipWidth; index++) begin
      if (recip_i[index]) begin
        quotient_rows[index] = wide_t'(pending_q[ReciprocalLatency]) << index;
      end
    end
    quotient_rows[RecipWidth] = wide_t'(1) << (QuotientShift - 1);
  end

  assign quotient = carry_save_compress(quotient_rows, QuotientRows);

  always_ff @(posedge clk_i) begin
    quotient_q <= '{carry: QuotientWidth'(quotient.carry), sum: QuotientWidth'(quotient.sum)};
  end

  assign quotient_total = segmented_add(wide_t'(quotient_q.sum), wide_t'(quotient_q.carry));

  // round to the transformed format
  always_ff @(posedge clk_i) begin
    rounded_q <= quotient_total[QuotientWidth-1:QuotientShift];
  end

  // saturate, an invalid vertex is written as zero
  always_ff @(posedge clk_i) begin
    value_q <= saturate(rounded_q);
    if (!in_domain_i) begin
      value_q <= '0;
    end
  end

  assign value_o = value_q;

  function automatic transformed_t saturate(rounded_t value);
    if (value > rounded_t'(transformed_t'({1'b0, {(TransformedWidth - 1) {1'b1}}}))) begin
      return {1'b0, {(TransformedWidth - 1) {1'b1}}};
    end
    if (value < rounded_t'(transformed_t'({1'b1, {(TransformedWidth - 1) {1'b0}}}))) begin
      return {1'b1, {(TransformedWidth - 1) {1'b0}}};
    end
    return transformed_t'(value);
  endfunction

  // configuration checks
  if (QuotientRows > ArithRows) begin : gen_bad_rows
    $error("gfbc_reproject_transform_quotient: more product rows than the compressor takes");
  end

endmodule
