module gfbc_reproject_fetch_window
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // coordinate group of this channel, whose last flag the window does not need
    /* verilator lint_off UNUSEDSIGNAL */
    input coord_group_t                          group_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input coord_lane_t  [Cfg.pixels_per_clk-1:0] lanes_i,

    // slot updates of the group, one bit per bank and word order (low word w0 first)
    output logic                                                          valid_o,
    output logic [    RowBanks-1:0][                     WindowWords-1:0] write_o,
    output logic [    RowBanks-1:0][                     WindowWords-1:0] need_o,
    output logic [    RowBanks-1:0][ring_pos_width(Cfg)-BankSelWidth-1:0] slot_o,
    output logic [ WindowWords-1:0][           word_index_width(Cfg)-1:0] word_o,
    output logic [BankSelWidth-1:0]                                       top_bank_o,
    output logic                                                          word0_odd_o,

    // lane records relative to the window, blend set for a blended lane
    output tap_lane_t [Cfg.pixels_per_clk-1:0] taps_o,
    output logic      [Cfg.pixels_per_clk-1:0] in_window_o
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned Reach = reach(Cfg);
  localparam int unsigned PosWidth = ring_pos_width(Cfg);
  localparam int unsigned SlotWidth = PosWidth - BankSelWidth;
  localparam int unsigned WordBits = word_index_width(Cfg);
  localparam int unsigned ColWordWidth = ColumnWidth - WordShift;
  localparam int unsigned SignedWidth = ColumnWidth + 2;
  localparam int unsigned Parities = 2;
  localparam int unsigned SpareOffset = RowBanks - 1;
  localparam int unsigned OrderLow = 0;
  localparam int unsigned OrderHigh = 1;
  localparam int unsigned ShiftWidth = BankSelWidth + 2;

  typedef logic signed [SignedWidth-1:0] signed_t;
  typedef logic signed [ShiftWidth-1:0] shift_t;

  localparam signed_t SignedZero = '0;
  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [ColWordWidth-1:0] col_word_t;
  typedef logic [BankSelWidth-1:0] bank_t;

  // lane as the tap records read it, with its kind reduced to blended or not
  typedef struct packed {
    logic blended;
    column_t col;
    logic col_edge;
    frac_t frac_x;
    row_t row;
    logic row_edge;
    frac_t frac_y;
  } lane_t;

  // group after the extremes of its lanes, with the clamp limits of its line
  typedef struct packed {
    logic first;
    logic any;
    row_t row_min;
    row_t row_max;
    logic row_max_step;
    col_word_t word_min;
    col_word_t last_word;
    signed_t top_limit;
    signed_t bottom_limit;
    // the limits against which row_max is compared, for a step of 0 and of 1
    signed_t [1:0] lower_floor;
    signed_t [1:0] lower_ceiling;
    pos_t ring_base;
    pos_t top_limit_pos;
    pos_t bottom_limit_pos;
    row_t y;
  } extremes_t;

  // the two window tops a group can move to, clamped, with their ring positions
  typedef struct packed {
    logic first;
    logic any;
    signed_t row_min;
    signed_t raise_top;
    pos_t raise_pos;
    signed_t lower_top;
    signed_t lower_bottom;
    pos_t lower_pos;
    col_word_t word_min;
    col_word_t word_before;
    logic low_in_frame;
    logic high_in_frame;
    row_t y;
    pos_t ring_base;
  } candidates_t;

  // window placement of a group, with the moves it chose between
  typedef struct packed {
    logic take;
    logic first;
    logic placed;
    logic raise;
    logic lower;
    logic advance;
    logic reload;
    signed_t raise_delta;
    signed_t lower_delta;
    bank_t old_top_bank;
    logic low_in_frame;
    logic high_in_frame;
    pos_t top_pos;
    signed_t top;
    col_word_t word0;
    row_t y;
    pos_t ring_base;
  } decision_t;

  extremes_t extremes_d;
  extremes_t extremes_q;
  logic extremes_valid_q;
  candidates_t candidates_d;
  candidates_t candidates_q;
  logic candidates_valid_q;
  decision_t decision_d;
  decision_t decision_q;
  logic decision_valid_q;
  lane_t [Ppc-1:0] lanes_in;
  lane_t [Ppc-1:0] lanes_extremes_q;
  lane_t [Ppc-1:0] lanes_candidates_q;
  lane_t [Ppc-1:0] lanes_decision_q;

  // window state
  logic placed_q;
  signed_t top_q;
  pos_t top_pos_q;
  col_word_t word0_q;
  logic placed_d;
  logic spare_valid_q;
  logic spare_next_q;
  logic spare_valid_d;
  logic spare_next_d;

  // slot updates
  logic [RowBanks-1:0][Parities-1:0] write;
  logic [RowBanks-1:0][Parities-1:0] need;
  slot_t [RowBanks-1:0] slot;
  logic [Parities-1:0][WordBits-1:0] word;

  // one-hot pick of the smallest key among the lanes that take part, ties to the lower lane
  function automatic logic [Ppc-1:0] pick_min(logic [Ppc-1:0][SignedWidth-1:0] key,
                                              logic [Ppc-1:0] member);
    logic [Ppc-1:0] pick;
    for (int lane = 0; lane < Ppc; lane++) begin
      pick[lane] = member[lane];
      for (int other = 0; other < Ppc; other++) begin
        if (other < lane) begin
          pick[lane] = pick[lane] && (!member[other] || key[lane] < key[other]);
        end else if (other > lane) begin
          pick[lane] = pick[lane] && (!member[other] || key[lane] <= key[other]);
        end
      end
    end
    return pick;
  endfunction

  // a move of the window top that keeps the spare, at most three rows
  function automatic logic short_delta(signed_t delta);
    return delta >= -signed_t'(SpareOffset) && delta <= signed_t'(SpareOffset);
  endfunction

  // extremes of the lanes, clock t
  always_comb begin
    logic [Ppc-1:0] member;
    logic [Ppc-1:0][SignedWidth-1:0] row_key;
    logic [Ppc-1:0][SignedWidth-1:0] bottom_key;
    logic [Ppc-1:0][SignedWidth-1:0] word_key;
    logic [Ppc-1:0] min_row_pick;
    logic [Ppc-1:0] max_row_pick;
    logic [Ppc-1:0] min_word_pick;
    signed_t y;

    for (int lane = 0; lane < Ppc; lane++) begin
      member[lane] = lanes_i[lane].kind != LaneVoid;
      row_key[lane] = SignedWidth'(lanes_i[lane].row);
      // the largest lower row is the largest of row and step taken as one number, inverted
      bottom_key[lane] = ~SignedWidth'({lanes_i[lane].row, !lanes_i[lane].row_edge});
      word_key[lane] = SignedWidth'(lanes_i[lane].col[ColumnWidth-1:WordShift]);
    end
    min_row_pick = pick_min(row_key, member);
    max_row_pick = pick_min(bottom_key, member);
    min_word_pick = pick_min(word_key, member);

    extremes_d = '0;
    extremes_d.first = group_i.first;
    extremes_d.any = |member;
    for (int lane = 0; lane < Ppc; lane++) begin
      if (min_row_pick[lane]) begin
        extremes_d.row_min = extremes_d.row_min | lanes_i[lane].row;
      end
      if (max_row_pick[lane]) begin
        extremes_d.row_max = extremes_d.row_max | lanes_i[lane].row;
        extremes_d.row_max_step = extremes_d.row_max_step | !lanes_i[lane].row_edge;
      end
      if (min_word_pick[lane]) begin
        extremes_d.word_min = extremes_d.word_min | lanes_i[lane].col[ColumnWidth-1:WordShift];
      end
    end

    // limits of the line, formed beside the picks
    // The lower candidate is row_max + step - 2, so it is below a limit exactly when row_max is
    // below the limit + 2 - step.
    y = signed_t'(group_i.y);
    extremes_d.last_word = col_word_t'((group_i.width - size_t'(1)) >> WordShift);
    extremes_d.top_limit = y - signed_t'(Reach);
    extremes_d.bottom_limit = y + signed_t'(Reach - 1);
    for (int step = 0; step < 2; step++) begin
      extremes_d.lower_floor[step]   = y - signed_t'(Reach) + signed_t'(2 - step);
      extremes_d.lower_ceiling[step] = y + signed_t'(Reach + 1 - step);
    end
    extremes_d.ring_base = pos_t'(group_i.ring_base);
    extremes_d.top_limit_pos = pos_t'(group_i.ring_base) + pos_t'(y - signed_t'(Reach));
    extremes_d.bottom_limit_pos = pos_t'(group_i.ring_base) + pos_t'(y + signed_t'(Reach - 1));
    extremes_d.y = group_i.y;
  end

  // clamped window tops, clock t + 1
  always_comb begin
    signed_t row_min;
    signed_t row_max;
    logic raise_low;
    logic raise_high;
    logic lower_low;
    logic lower_high;

    row_min = signed_t'(extremes_q.row_min);
    row_max = signed_t'(extremes_q.row_max);
    raise_low = row_min < extremes_q.top_limit;
    raise_high = row_min > extremes_q.bottom_limit;
    lower_low = row_max < signed_t'(extremes_q.lower_floor[extremes_q.row_max_step]);
    lower_high = row_max > signed_t'(extremes_q.lower_ceiling[extremes_q.row_max_step]);

    candidates_d = '0;
    candidates_d.first = extremes_q.first;
    candidates_d.any = extremes_q.any;
    candidates_d.row_min = row_min;
    candidates_d.lower_bottom = row_max + signed_t'(extremes_q.row_max_step) - signed_t'(2);
    candidates_d.word_min = extremes_q.word_min;
    candidates_d.word_before = extremes_q.word_min - col_word_t'(1);
    candidates_d.low_in_frame = extremes_q.word_min <= extremes_q.last_word;
    candidates_d.high_in_frame = extremes_q.word_min < extremes_q.last_word;
    candidates_d.y = extremes_q.y;
    candidates_d.ring_base = extremes_q.ring_base;

    if (raise_low) begin
      candidates_d.raise_top = extremes_q.top_limit;
      candidates_d.raise_pos = extremes_q.top_limit_pos;
    end else if (raise_high) begin
      candidates_d.raise_top = extremes_q.bottom_limit;
      candidates_d.raise_pos = extremes_q.bottom_limit_pos;
    end else begin
      candidates_d.raise_top = row_min;
      candidates_d.raise_pos = extremes_q.ring_base + pos_t'(extremes_q.row_min);
    end

    if (lower_low) begin
      candidates_d.lower_top = extremes_q.top_limit;
      candidates_d.lower_pos = extremes_q.top_limit_pos;
    end else if (lower_high) begin
      candidates_d.lower_top = extremes_q.bottom_limit;
      candidates_d.lower_pos = extremes_q.bottom_limit_pos;
    end else begin
      candidates_d.lower_top = candidates_d.lower_bottom;
      candidates_d.lower_pos = extremes_q.ring_base + pos_t'(extremes_q.row_max) +
          pos_t'(extremes_q.row_max_step) - pos_t'(2);
    end
  end

  // window placement, clock t + 2
  // Only the top, its ring position, w0 and placed are on the recurrence. Each clock compares top_q
  // against the precomputed candidates and selects, and the deltas are formed beside the compares
  // for the spare and slot updates of the next clock.
  always_comb begin
    logic take;
    logic new_line;
    logic placed;
    logic raise;
    logic lower;

    take = candidates_valid_q && candidates_q.any;
    new_line = candidates_valid_q && candidates_q.first;
    placed = placed_q && !new_line;
    raise = !placed || candidates_q.row_min < top_q;
    lower = !raise && candidates_q.lower_bottom > top_q;

    decision_d = '0;
    decision_d.take = take;
    decision_d.first = new_line;
    decision_d.placed = placed;
    decision_d.raise = take && raise;
    decision_d.lower = take && lower;
    decision_d.advance = placed && candidates_q.word_before == word0_q;
    decision_d.reload = placed && candidates_q.word_before != word0_q &&
        candidates_q.word_min != word0_q;
    decision_d.raise_delta = candidates_q.raise_top - top_q;
    decision_d.lower_delta = candidates_q.lower_top - top_q;
    decision_d.old_top_bank = top_pos_q[BankSelWidth-1:0];
    decision_d.low_in_frame = candidates_q.low_in_frame;
    decision_d.high_in_frame = candidates_q.high_in_frame;
    decision_d.y = candidates_q.y;
    decision_d.ring_base = candidates_q.ring_base;

    decision_d.top = top_q;
    decision_d.top_pos = top_pos_q;
    if (take && raise) begin
      decision_d.top = candidates_q.raise_top;
      decision_d.top_pos = candidates_q.raise_pos;
    end else if (take && lower) begin
      decision_d.top = candidates_q.lower_top;
      decision_d.top_pos = candidates_q.lower_pos;
    end
    decision_d.word0 = take ? candidates_q.word_min : word0_q;

    placed_d = take || placed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      extremes_valid_q <= 1'b0;
      candidates_valid_q <= 1'b0;
      decision_valid_q <= 1'b0;
      placed_q <= 1'b0;
      top_q <= '0;
      top_pos_q <= '0;
      word0_q <= '0;
    end else begin
      extremes_valid_q <= group_i.valid;
      candidates_valid_q <= extremes_valid_q;
      decision_valid_q <= candidates_valid_q;
      placed_q <= placed_d;
      top_q <= decision_d.top;
      top_pos_q <= decision_d.top_pos;
      word0_q <= decision_d.word0;
    end
  end

  // group data, read only where the valid marks it
  always_comb begin
    for (int lane = 0; lane < Ppc; lane++) begin
      lanes_in[lane].blended = lanes_i[lane].kind == LaneBlend;
      lanes_in[lane].col = lanes_i[lane].col;
      lanes_in[lane].col_edge = lanes_i[lane].col_edge;
      lanes_in[lane].frac_x = lanes_i[lane].frac_x;
      lanes_in[lane].row = lanes_i[lane].row;
      lanes_in[lane].row_edge = lanes_i[lane].row_edge;
      lanes_in[lane].frac_y = lanes_i[lane].frac_y;
    end
  end

  always_ff @(posedge clk_i) begin
    extremes_q <= extremes_d;
    candidates_q <= candidates_d;
    decision_q <= decision_d;
    lanes_extremes_q <= lanes_in;
    lanes_candidates_q <= lanes_extremes_q;
    lanes_decision_q <= lanes_candidates_q;
  end

  // spare and slot updates of the placed group, clock t + 3
  always_comb begin
    logic take;
    logic new_line;
    signed_t delta;
    logic still;
    logic short_move;
    logic spare_valid;
    logic spare_next;
    logic [RowBanks-1:0] refill;
    logic [RowBanks-1:0] in_window;
    logic [RowBanks-1:0] kept;
    logic [RowBanks-1:0] write_low;
    logic [RowBanks-1:0] write_high;
    bank_t old_offset;
    bank_t new_offset;
    shift_t shifted;
    slot_t top_slot;
    bank_t top_bank;

    take = decision_valid_q && decision_q.take;
    new_line = decision_valid_q && decision_q.first;

    delta = SignedZero;
    still = 1'b1;
    short_move = 1'b1;
    if (decision_q.raise) begin
      delta = decision_q.raise_delta;
      still = decision_q.raise_delta == SignedZero;
      short_move = short_delta(decision_q.raise_delta);
    end else if (decision_q.lower) begin
      delta = decision_q.lower_delta;
      still = decision_q.lower_delta == SignedZero;
      short_move = short_delta(decision_q.lower_delta);
    end

    // the spare is the old window row next to the new window after a move of up to three rows
    spare_valid = decision_q.placed && !decision_q.reload && (still ? spare_valid_q : short_move);
    spare_next = still ? spare_next_q : delta < SignedZero;
    spare_valid_d = take ? spare_valid : spare_valid_q && !new_line;
    spare_next_d = take ? spare_next : spare_next_q;

    // a short move changes the bank offset of a kept row by at most three, so the low bits do
    for (int bank = 0; bank < RowBanks; bank++) begin
      old_offset = bank_t'(bank) - decision_q.old_top_bank;
      new_offset = bank_t'(bank) - decision_q.top_pos[BankSelWidth-1:0];
      in_window[bank] = new_offset != bank_t'(SpareOffset);
      shifted = shift_t'(old_offset) - shift_t'(delta);
      if (!decision_q.placed || !short_move) begin
        kept[bank] = 1'b0;
      end else if (old_offset != bank_t'(SpareOffset)) begin
        kept[bank] = shifted >= shift_t'(0) && shifted < shift_t'(WindowRows);
      end else begin
        kept[bank] = spare_valid_q && !still && spare_next_q == (delta > SignedZero);
      end
      refill[bank] = in_window[bank] && !kept[bank];
      write_low[bank] = refill[bank] || (in_window[bank] && decision_q.reload);
      write_high[bank] = write_low[bank] ||
          (decision_q.advance && (in_window[bank] || spare_valid));
    end

    write = '0;
    need  = '0;
    if (take) begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        write[bank][OrderLow]  = write_low[bank];
        write[bank][OrderHigh] = write_high[bank];
        need[bank][OrderLow]   = write_low[bank] && decision_q.low_in_frame;
        need[bank][OrderHigh]  = write_high[bank] && decision_q.high_in_frame;
      end
    end

    // a bank below the top position in the ring holds its row in the next slot, and a spare
    // above the window one slot back
    top_slot = decision_q.top_pos[PosWidth-1:BankSelWidth];
    top_bank = decision_q.top_pos[BankSelWidth-1:0];
    for (int bank = 0; bank < RowBanks; bank++) begin
      slot[bank] = top_slot + slot_t'(bank_t'(bank) < top_bank);
      if (bank_t'(bank) - top_bank == bank_t'(SpareOffset) && !spare_next_d) begin
        slot[bank] = top_slot - slot_t'(bank_t'(bank) >= top_bank);
      end
    end
    word[OrderLow]  = decision_q.word0[WordBits-1:0];
    word[OrderHigh] = decision_q.word0[WordBits-1:0] + WordBits'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_valid_q <= 1'b0;
      spare_next_q  <= 1'b0;
    end else begin
      spare_valid_q <= spare_valid_d;
      spare_next_q  <= spare_next_d;
    end
  end

  assign valid_o = decision_valid_q;
  assign write_o = write;
  assign need_o = need;
  assign slot_o = slot;
  assign word_o = word;
  assign top_bank_o = decision_q.top_pos[BankSelWidth-1:0];
  assign word0_odd_o = decision_q.word0[0];

  // tap records
  // The range checks look at the offsets directly, so no sum of offset and step is formed.
  always_comb begin
    signed_t row_offset;
    signed_t col_offset;
    logic [WindowRowWidth-1:0] row_low;
    logic row_step;
    logic col_step;
    logic row_inside;
    logic col_inside;

    for (int lane = 0; lane < Ppc; lane++) begin
      row_step = !lanes_decision_q[lane].row_edge;
      col_step = !lanes_decision_q[lane].col_edge;
      row_offset = signed_t'(lanes_decision_q[lane].row) - decision_q.top;
      col_offset = signed_t'(lanes_decision_q[lane].col) -
          signed_t'({decision_q.word0, WordShift'(0)});
      row_low = row_offset[WindowRowWidth-1:0];
      row_inside = row_offset[SignedWidth-1:WindowRowWidth] == '0 &&
          (row_step ? row_low < WindowRowWidth'(WindowRows - 1) :
                      row_low < WindowRowWidth'(WindowRows));
      col_inside = col_offset[SignedWidth-1:WindowColWidth] == '0 &&
          !(col_step && &col_offset[WindowColWidth-1:0]);

      taps_o[lane].blend = lanes_decision_q[lane].blended;
      taps_o[lane].row_top = row_low;
      taps_o[lane].row_step = row_step;
      taps_o[lane].col_left = col_offset[WindowColWidth-1:0];
      taps_o[lane].col_step = col_step;
      taps_o[lane].frac_x = lanes_decision_q[lane].frac_x;
      taps_o[lane].frac_y = lanes_decision_q[lane].frac_y;
      in_window_o[lane] = row_inside && col_inside;
    end
  end

  // assertions
`ifndef SYNTHESIS
  localparam int unsigned RingLines = Cfg.ring_lines;

  // ring distance of a read from the line being drawn, in rows
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int row_distance(pos_t read_pos, decision_t decision);
    pos_t distance;
    int   offset;
    distance = read_pos - decision.ring_base - pos_t'(decision.y);
    offset   = int'(distance);
    return offset > int'(RingLines / 2) ? offset - int'(RingLines) : offset;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  WindowTopWithinReach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_valid_q && placed_q |->
      decision_q.top >= signed_t'(decision_q.y) - signed_t'(Reach) &&
      decision_q.top <= signed_t'(decision_q.y) + signed_t'(Reach - 1));

  WindowPosMatchesTop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_valid_q && decision_q.take |->
      decision_q.top_pos == decision_q.ring_base + pos_t'(decision_q.top));

  for (genvar lane = 0; lane < Ppc; lane++) begin : gen_lane_checks
    LaneRowWithinReach :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_i.valid && lanes_i[lane].kind != LaneVoid |->
        signed_t'(lanes_i[lane].row) >= signed_t'(group_i.y) - signed_t'(Reach) &&
        signed_t'(lanes_i[lane].row) <= signed_t'(group_i.y) + signed_t'(Reach));
  end

  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_bank_checks
    UpdateReadsWithinReach :
    assert property (@(posedge clk_i) disable iff (!rst_ni) need[bank] != '0 |-> row_distance(
        pos_t'({slot[bank], BankSelWidth'(bank)}), decision_q
    ) >= -int'(Reach) && row_distance(
        pos_t'({slot[bank], BankSelWidth'(bank)}), decision_q
    ) <= int'(Reach) + 1);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
