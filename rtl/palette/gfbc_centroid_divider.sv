module gfbc_centroid_divider #(
    parameter int unsigned Divisors = 4,
    parameter int unsigned Lanes = 3,
    parameter int unsigned DividendWidth = 16,
    parameter int unsigned DivisorWidth = 5,
    parameter int unsigned QuotientWidth = 12,
    parameter int unsigned StepsPerClock = 3
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     valid_i,
    input  logic [Divisors-1:0][       Lanes-1:0][DividendWidth-1:0] dividend_i,
    input  logic [Divisors-1:0][DivisorWidth-1:0]                    divisor_i,
    output logic                                                     valid_o,
    output logic [Divisors-1:0][       Lanes-1:0][QuotientWidth-1:0] quotient_o
);

  localparam int unsigned Clocks = QuotientWidth / StepsPerClock;
  localparam int unsigned HeadWidth = DividendWidth - QuotientWidth;

  typedef logic [DivisorWidth-1:0] divisor_t;
  typedef logic [QuotientWidth-1:0] quotient_t;

  // remainder beside the dividend bits not yet consumed, quotient bits shift in from the right
  typedef struct packed {
    divisor_t  remainder;
    quotient_t bits;
  } work_t;

  typedef work_t [Divisors-1:0][Lanes-1:0] work_set_t;
  typedef divisor_t [Divisors-1:0] divisor_set_t;

  if (Clocks * StepsPerClock != QuotientWidth) begin : gen_bad_steps
    $error("gfbc_centroid_divider: StepsPerClock must divide QuotientWidth");
  end
  if (HeadWidth > DivisorWidth) begin : gen_bad_head
    $error("gfbc_centroid_divider: dividend head wider than the remainder");
  end
  if (Clocks < 2) begin : gen_bad_clocks
    $error("gfbc_centroid_divider: the quotient load needs a clock to be prepared");
  end

  // one restoring step
  function automatic work_t divide_step(work_t work, divisor_t divisor);
    logic [DivisorWidth:0] trial;
    work_t next;
    trial = {work.remainder, work.bits[QuotientWidth-1]};
    next.bits = {work.bits[QuotientWidth-2:0], 1'b0};
    if (trial >= {1'b0, divisor}) begin
      next.remainder = divisor_t'(trial - {1'b0, divisor});
      next.bits[0]   = 1'b1;
    end else begin
      next.remainder = divisor_t'(trial);
    end
    return next;
  endfunction

  function automatic work_set_t divide_steps(work_set_t work, divisor_set_t divisor);
    work_set_t next;
    next = work;
    for (int unsigned step = 0; step < StepsPerClock; step++) begin
      for (int unsigned group = 0; group < Divisors; group++) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          next[group][lane] = divide_step(next[group][lane], divisor[group]);
        end
      end
    end
    return next;
  endfunction

  // the quotient is known to fit QuotientWidth, so the head bits of the dividend start as the
  // remainder and are already smaller than the divisor
  work_set_t head;

  always_comb begin
    for (int unsigned group = 0; group < Divisors; group++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        head[group][lane].remainder = divisor_t'(dividend_i[group][lane][DividendWidth-1:QuotientWidth]);
        head[group][lane].bits = dividend_i[group][lane][QuotientWidth-1:0];
      end
    end
  end

  // the quotient register holds until the next block, and every divisor loads it under a copy of
  // the last valid of its own, set a clock ahead and kept by the keep attribute
  logic [Divisors-1:0] quotient_load_q;

  for (genvar clock = 0; clock < Clocks; clock++) begin : gen_clock
    logic         valid_in;
    divisor_set_t divisor_in;
    work_set_t    work_in;
    // the remainder of the last clock is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    work_set_t    work_out;
    /* verilator lint_on UNUSEDSIGNAL */
    logic         valid_q;

    if (clock == 0) begin : gen_head
      assign valid_in   = valid_i;
      assign divisor_in = divisor_i;
      assign work_in    = head;
    end else begin : gen_body
      assign valid_in   = gen_clock[clock-1].valid_q;
      assign divisor_in = gen_clock[clock-1].gen_pass.divisor_q;
      assign work_in    = gen_clock[clock-1].gen_pass.work_q;
    end

    assign work_out = divide_steps(work_in, divisor_in);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid_in;
      end
    end

    if (clock == Clocks - 2) begin : gen_load
      for (genvar group = 0; group < Divisors; group++) begin : gen_group
        (* keep *)
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            quotient_load_q[group] <= 1'b0;
          end else begin
            quotient_load_q[group] <= valid_in;
          end
        end
      end
    end

    if (clock < Clocks - 1) begin : gen_pass
      divisor_set_t divisor_q;
      work_set_t    work_q;

      always_ff @(posedge clk_i) begin
        divisor_q <= divisor_in;
        work_q    <= work_out;
      end
    end else begin : gen_last
      always_ff @(posedge clk_i) begin
        for (int unsigned group = 0; group < Divisors; group++) begin
          if (quotient_load_q[group]) begin
            for (int unsigned lane = 0; lane < Lanes; lane++) begin
              quotient_o[group][lane] <= work_out[group][lane].bits;
            end
          end
        end
      end

      assign valid_o = valid_q;
    end
  end

  // assertions
`ifndef SYNTHESIS
  // operands delayed to the output
  localparam int unsigned ProductWidth = QuotientWidth + DivisorWidth + 1;

  typedef logic [ProductWidth-1:0] product_t;

  product_t [Divisors-1:0][Lanes-1:0] dividend_delay_q[Clocks];
  divisor_set_t divisor_delay_q[Clocks];
  product_t [Divisors-1:0][Lanes-1:0] quotient_product;
  product_t [Divisors-1:0][Lanes-1:0] next_product;

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < Divisors; group++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        dividend_delay_q[0][group][lane] <= product_t'(dividend_i[group][lane]);
      end
    end
    divisor_delay_q[0] <= divisor_i;
    for (int unsigned clock = 1; clock < Clocks; clock++) begin
      dividend_delay_q[clock] <= dividend_delay_q[clock-1];
      divisor_delay_q[clock]  <= divisor_delay_q[clock-1];
    end
  end

  always_comb begin
    product_t divisor;

    for (int unsigned group = 0; group < Divisors; group++) begin
      divisor = product_t'(divisor_delay_q[Clocks-1][group]);
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        quotient_product[group][lane] = product_t'(quotient_o[group][lane]) * divisor;
        next_product[group][lane] = quotient_product[group][lane] + divisor;
      end
    end
  end

  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  LoadCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quotient_load_q == {Divisors{gen_clock[Clocks-1].valid_in}});

  for (genvar group = 0; group < Divisors; group++) begin : gen_check
    DivisorNonZero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> divisor_i[group] != '0);

    for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
      QuotientFits :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i |-> head[group][lane].remainder < divisor_i[group]);

      QuotientExact :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_o |-> quotient_product[group][lane] <= dividend_delay_q[Clocks-1][group][lane] &&
          dividend_delay_q[Clocks-1][group][lane] < next_product[group][lane]);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
