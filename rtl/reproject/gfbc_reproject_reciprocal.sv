module gfbc_reproject_reciprocal
  import gfbc_reproject_pkg::*;
  import gfbc_reproject_arith_pkg::*;
#(
    parameter int unsigned Latency = 9
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      valid_i,
    input  mantissa_t mantissa_i,
    output logic      valid_o,
    output recip_t    recip_o
);

  // clocks after the mantissa
  localparam int unsigned StageSeed = 1;
  localparam int unsigned StageOneError = 3;
  localparam int unsigned StageTwoEstimate = 5;
  localparam int unsigned StageTwoError = 7;
  localparam int unsigned Stages = 9;

  // The error terms E1 >> 16 - 2^24 and E2 >> 20 - 2^28 stay within 18 and 16 bits for
  // every mantissa and seed, so only the low bits of M X0 and M X1 are formed.
  localparam int unsigned ErrorOneWidth = 18;
  localparam int unsigned ErrorTwoWidth = 16;
  localparam int unsigned ProductOneWidth = ErrorOneWidth + NewtonOneShift;
  localparam int unsigned ProductTwoWidth = ErrorTwoWidth + NewtonTwoShift;

  // fraction bits of the second error and the result shifts
  localparam int unsigned ErrorTwoFrac = 2 * NewtonOneFrac - NewtonTwoShift;
  localparam int unsigned ShiftOneResult = NewtonOneFrac - SeedFrac;
  localparam int unsigned ShiftTwoResult = NewtonOneFrac + ErrorTwoFrac - RecipFrac;
  localparam int unsigned EstimateOneShift = ShiftOneResult + NewtonOneShift;
  localparam int unsigned EstimateTwoShift = RecipFrac - NewtonOneFrac + ShiftTwoResult;
  localparam int unsigned CorrectionOneWidth = NewtonOneWidth + NewtonOneShift;
  localparam int unsigned CorrectionTwoWidth = RecipWidth + ShiftTwoResult;

  // carry-save rows
  localparam int unsigned ProductOneRows = SeedWidth + 1;
  localparam int unsigned CorrectionOneRows = SeedWidth + 1;
  localparam int unsigned ProductTwoRows = NewtonOneWidth + 1;
  localparam int unsigned CorrectionTwoRows = ErrorTwoWidth + 2;

  typedef logic [NewtonOneWidth-1:0] estimate_t;
  typedef logic signed [ErrorOneWidth-1:0] error_one_t;
  typedef logic signed [ErrorTwoWidth-1:0] error_two_t;
  typedef logic [ArithWidth-1:0] wide_t;

  seed_t                    seed_table           [                   SeedEntries];

  logic        [Stages-1:0] valid_q;
  mantissa_t                mantissa_q           [    StageSeed:StageTwoEstimate];
  seed_t                    seed_q               [       StageSeed:StageOneError];
  arith_pair_t              product_one_q;
  error_one_t               error_one_q;
  arith_pair_t              correction_one_q;
  estimate_t                estimate_q           [StageTwoEstimate:StageTwoError];
  arith_pair_t              product_two_q;
  error_two_t               error_two_q;
  arith_pair_t              correction_two_q;
  recip_t                   recip_q;
  arith_rows_t              product_one_rows;
  arith_rows_t              correction_one_rows;
  arith_rows_t              product_two_rows;
  arith_rows_t              correction_two_rows;
  // only the bits of each result format are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t                    product_one_total;
  wide_t                    correction_one_total;
  wide_t                    product_two_total;
  wide_t                    correction_two_total;
  /* verilator lint_on UNUSEDSIGNAL */

  // seed table
  for (genvar index = 0; index < SeedEntries; index++) begin : gen_seed
    assign seed_table[index] = recip_seed(index);
  end

  // valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // seed
  always_ff @(posedge clk_i) begin
    mantissa_q[StageSeed] <= mantissa_i;
    seed_q[StageSeed] <= seed_table[mantissa_i[MantissaFrac-1-:SeedIndexWidth]];
    for (int stage = StageSeed + 1; stage <= StageTwoEstimate; stage++) begin
      mantissa_q[stage] <= mantissa_q[stage-1];
    end
    for (int stage = StageSeed + 1; stage <= StageOneError; stage++) begin
      seed_q[stage] <= seed_q[stage-1];
    end
  end

  // first step, -M X0 as the sum of the inverted mantissa rows and X0
  always_comb begin
    product_one_rows = '0;
    for (int unsigned index = 0; index < SeedWidth; index++) begin
      if (seed_q[StageSeed][index]) begin
        product_one_rows[index] = ~wide_t'(mantissa_q[StageSeed]) << index;
      end
    end
    product_one_rows[SeedWidth] = wide_t'(seed_q[StageSeed]);
  end

  always_ff @(posedge clk_i) begin
    product_one_q <= carry_save_compress(product_one_rows, ProductOneRows);
  end

  // first error, E1 >> 16 less 2^24
  assign product_one_total = segmented_add(product_one_q.sum, product_one_q.carry);

  always_ff @(posedge clk_i) begin
    error_one_q <= product_one_total[ProductOneWidth-1:NewtonOneShift];
  end

  // first estimate, X0 << 8 plus X0 (E1 >> 16) >> 16
  always_comb begin
    correction_one_rows = '0;
    for (int unsigned index = 0; index < SeedWidth; index++) begin
      if (seed_q[StageOneError][index]) begin
        correction_one_rows[index] = wide_t'(error_one_q) << index;
      end
    end
    correction_one_rows[SeedWidth] = wide_t'(seed_q[StageOneError]) << EstimateOneShift;
  end

  always_ff @(posedge clk_i) begin
    correction_one_q <= carry_save_compress(correction_one_rows, CorrectionOneRows);
  end

  assign correction_one_total = segmented_add(correction_one_q.sum, correction_one_q.carry);

  always_ff @(posedge clk_i) begin
    estimate_q[StageTwoEstimate] <= correction_one_total[CorrectionOneWidth-1:NewtonOneShift];
    for (int stage = StageTwoEstimate + 1; stage <= StageTwoError; stage++) begin
      estimate_q[stage] <= estimate_q[stage-1];
    end
  end

  // second step, -M X1
  always_comb begin
    product_two_rows = '0;
    for (int unsigned index = 0; index < NewtonOneWidth; index++) begin
      if (estimate_q[StageTwoEstimate][index]) begin
        product_two_rows[index] = ~wide_t'(mantissa_q[StageTwoEstimate]) << index;
      end
    end
    product_two_rows[NewtonOneWidth] = wide_t'(estimate_q[StageTwoEstimate]);
  end

  always_ff @(posedge clk_i) begin
    product_two_q <= carry_save_compress(product_two_rows, ProductTwoRows);
  end

  // second error, E2 >> 20 less 2^28
  assign product_two_total = segmented_add(product_two_q.sum, product_two_q.carry);

  always_ff @(posedge clk_i) begin
    error_two_q <= product_two_total[ProductTwoWidth-1:NewtonTwoShift];
  end

  // result, X1 << 2 plus X1 (E2 >> 20) >> 26, with the sign row of E2 subtracted
  always_comb begin
    correction_two_rows = '0;
    for (int unsigned index = 0; index < ErrorTwoWidth - 1; index++) begin
      if (error_two_q[index]) begin
        correction_two_rows[index] = wide_t'(estimate_q[StageTwoError]) << index;
      end
    end
    if (error_two_q[ErrorTwoWidth-1]) begin
      correction_two_rows[ErrorTwoWidth-1] =
          ~wide_t'(estimate_q[StageTwoError]) << (ErrorTwoWidth - 1);
      correction_two_rows[ErrorTwoWidth] = wide_t'(1) << (ErrorTwoWidth - 1);
    end
    correction_two_rows[ErrorTwoWidth+1] = wide_t'(estimate_q[StageTwoError]) << EstimateTwoShift;
  end

  always_ff @(posedge clk_i) begin
    correction_two_q <= carry_save_compress(correction_two_rows, CorrectionTwoRows);
  end

  assign correction_two_total = segmented_add(correction_two_q.sum, correction_two_q.carry);

  always_ff @(posedge clk_i) begin
    recip_q <= correction_two_total[CorrectionTwoWidth-1:ShiftTwoResult];
  end

  assign valid_o = valid_q[Stages-1];
  assign recip_o = recip_q;

  // configuration checks
  if (Latency != Stages) begin : gen_bad_latency
    $error("gfbc_reproject_reciprocal: Latency must be %0d", Stages);
  end
  if (ProductTwoRows > ArithRows) begin : gen_bad_rows
    $error("gfbc_reproject_reciprocal: more product rows than the compressor takes");
  end

  // assertions
`ifndef SYNTHESIS
  // full-width evaluation of both steps for the mantissa at the output
  mantissa_t mantissa_delay_q[Stages];

  always_ff @(posedge clk_i) begin
    mantissa_delay_q[0] <= mantissa_i;
    for (int stage = 1; stage < Stages; stage++) begin
      mantissa_delay_q[stage] <= mantissa_delay_q[stage-1];
    end
  end

  function automatic longint reference(mantissa_t mantissa);
    longint seed;
    longint first;
    longint estimate;
    longint second;

    seed = longint'(recip_seed(int'(mantissa[MantissaFrac-1-:SeedIndexWidth])));
    first = ((64'sd1 <<< 41) - longint'(mantissa) * seed) >>> NewtonOneShift;
    estimate = (seed * first) >>> NewtonOneShift;
    second = ((64'sd1 <<< 49) - longint'(mantissa) * estimate) >>> NewtonTwoShift;
    return (estimate * second) >>> ShiftTwoResult;
  endfunction

  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  MantissaNormalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> mantissa_i[MantissaWidth-1]);

  RecipExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> longint'(recip_o) == reference(
      mantissa_delay_q[Stages-1]
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
