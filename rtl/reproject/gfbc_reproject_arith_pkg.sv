package gfbc_reproject_arith_pkg;

  // Operands are zero-extended to ArithWidth bits and a caller keeps the low bits of a result,
  // which are exact modulo 2 to the power of its own width. Every loop runs a count fixed by the
  // constants below, so that no operand and no change to a comparison can keep a loop running.
  localparam int unsigned ArithWidth = 64;
  localparam int unsigned ArithRows = 28;
  // levels of three-to-two compressors that take ArithRows rows down to two
  localparam int unsigned ArithLevels = 7;
  localparam int unsigned ArithSegment = 8;
  localparam int unsigned ArithSegments = ArithWidth / ArithSegment;

  typedef logic [ArithWidth-1:0] arith_word_t;
  typedef arith_word_t [ArithRows-1:0] arith_rows_t;

  typedef struct packed {
    arith_word_t carry;
    arith_word_t sum;
  } arith_pair_t;

  // three-to-two compressors over the first count rows, level by level, until two are left
  function automatic arith_pair_t carry_save_compress(arith_rows_t rows, int unsigned count);
    arith_rows_t level;
    arith_rows_t next;
    int unsigned active;
    int unsigned groups;

    level  = rows;
    active = count;
    for (int unsigned level_index = 0; level_index < ArithLevels; level_index++) begin
      if (active > 2) begin
        next   = '0;
        groups = 0;
        for (int unsigned group = 0; group < ArithRows / 3; group++) begin
          if (3 * group + 2 < active) begin
            next[2*group] = level[3*group] ^ level[3*group+1] ^ level[3*group+2];
            next[2*group+1] = ((level[3*group] & level[3*group+1]) |
                               (level[3*group] & level[3*group+2]) |
                               (level[3*group+1] & level[3*group+2])) << 1;
            groups++;
          end
        end
        for (int unsigned index = 0; index < ArithRows; index++) begin
          if (index >= 3 * groups && index < active) begin
            next[index-groups] = level[index];
          end
        end
        level  = next;
        active = active - groups;
      end
    end
    return '{carry: level[1], sum: level[0]};
  endfunction

  // carry-increment adder, the segment carries ripple through one gate each
  function automatic arith_word_t segmented_add(arith_word_t sum, arith_word_t carry);
    arith_word_t total;
    logic segment_carry;
    logic [ArithSegment:0] partial;
    logic [ArithSegment:0] ones;

    segment_carry = 1'b0;
    for (int unsigned segment = 0; segment < ArithSegments; segment++) begin
      partial = {1'b0, sum[segment*ArithSegment+:ArithSegment]} +
          {1'b0, carry[segment*ArithSegment+:ArithSegment]};
      ones[0] = 1'b1;
      for (int unsigned index = 1; index <= ArithSegment; index++) begin
        ones[index] = ones[index-1] & partial[index-1];
      end
      for (int unsigned index = 0; index < ArithSegment; index++) begin
        total[segment*ArithSegment+index] = partial[index] ^ (segment_carry & ones[index]);
      end
      segment_carry = partial[ArithSegment] | (segment_carry & ones[ArithSegment]);
    end
    return total;
  endfunction

  // one part of a sum that is split over clocks, the carry out is the bit above the part
  function automatic arith_word_t split_add(arith_word_t sum, arith_word_t carry, logic carry_in);
    return sum + carry + arith_word_t'(carry_in);
  endfunction

endpackage
