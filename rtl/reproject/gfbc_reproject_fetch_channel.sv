module gfbc_reproject_fetch_channel
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // coordinate group of this channel
    input coord_group_t                          group_i,
    input coord_lane_t  [Cfg.pixels_per_clk-1:0] lanes_i,

    // ring port of this channel
    output ring_read_t [RowBanks-1:0] read_o,
    input  ring_data_t [RowBanks-1:0] data_i,
    input  logic       [RowBanks-1:0] forced_i,

    // window and taps, LookaheadClocks after the group
    output window_t                            window_o,
    output tap_lane_t [Cfg.pixels_per_clk-1:0] taps_o,
    output logic                               window_error_o,
    output logic                               late_o
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned PosWidth = ring_pos_width(Cfg);
  localparam int unsigned SlotWidth = PosWidth - BankSelWidth;
  localparam int unsigned WordBits = word_index_width(Cfg);
  localparam int unsigned Parities = WindowWords;

  // clocks after the group: first update stage, last read and slot update
  // A read is picked a clock ahead of its issue, so stage 0 only feeds the pick and the first
  // read goes out in stage 1.
  localparam int unsigned FirstStage = 4;
  localparam int unsigned ApplyClock = LookaheadClocks - FetchApplyLead;
  localparam int unsigned IssueStages = FetchIssueLast - FirstStage + 1;
  localparam int unsigned ApplyStage = ApplyClock - FirstStage;
  localparam int unsigned LineStages = ApplyStage + 1;
  localparam int unsigned Requests = IssueStages * Parities;

  // copies of the slot update selects, one for every slice of the window words
  localparam int unsigned Slices = 4;
  localparam int unsigned SliceWidth = WordWidth / Slices;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [BankSelWidth-1:0] bank_t;
  typedef logic [Requests-1:0] request_t;
  typedef logic [WindowRows-1:0][WindowWords-1:0] cover_t;
  typedef logic [RowBanks-1:0][Parities-1:0] bank_bits_t;
  typedef bank_bits_t [WindowRows-1:0][WindowWords-1:0] select_t;

  // slot updates, one bit per bank and word order (low word w0 first)
  typedef struct packed {
    logic valid;
    bank_bits_t write;
    bank_bits_t need;
    bank_bits_t issued;
  } flags_t;

  typedef struct packed {
    slot_t [RowBanks-1:0] slot;
    logic [Parities-1:0][WordBits-1:0] word;
  } place_t;

  // the two place fields that index the slots are control state
  typedef struct packed {
    bank_t top_bank;
    logic  word0_odd;
  } place_index_t;

  // lane after the window is known, blend set for a blended lane
  typedef struct packed {
    tap_lane_t tap;
    logic in_window;
  } lane_record_t;

  // window decision
  flags_t flags_in;
  place_t place_in;
  place_index_t index_in;
  lane_record_t [Ppc-1:0] record_in;
  tap_lane_t [Ppc-1:0] record_taps;
  logic [Ppc-1:0] record_in_window;

  // update pipeline
  // After the first stage a lane keeps only its tap record, whose blend bit marks a blended lane
  // inside the window, and the group keeps one bit for a blended lane outside it. The words a
  // lane uses are decoded from its tap record in the stage before the slot update.
  flags_t [LineStages-1:0] flags_q;
  place_t [LineStages-1:0] place_q;
  place_index_t [LineStages-1:0] index_q;
  lane_record_t [Ppc-1:0] record_q;
  tap_lane_t [LineStages-1:1][Ppc-1:0] tap_q;
  logic [LineStages-1:1] outside_q;
  tap_lane_t [Ppc-1:0] tap_first;
  logic outside_first;
  cover_t [Ppc-1:0] words_used_q;

  // reads
  request_t [RowBanks-1:0] request;
  bank_addr_t [RowBanks-1:0][Requests-1:0] request_addr;
  request_t [RowBanks-1:0] grant;
  logic [RowBanks-1:0] issue;
  word_t [RowBanks-1:0][Parities-1:0] queue_head;
  bank_bits_t apply_pop;

  // slot update and window
  bank_bits_t [Slices-1:0] pop_copy_q;
  select_t [Slices-1:0] select_copy_q;
  bank_bits_t pop_next;
  select_t select_next;
  word_t [RowBanks-1:0][Parities-1:0] slot_word_q;
  word_t [RowBanks-1:0][Parities-1:0] slot_word;
  bank_bits_t present_q;
  bank_bits_t present;
  cover_t window_present;
  window_t window_d;
  window_t window_q;
  tap_lane_t [Ppc-1:0] taps_d;
  tap_lane_t [Ppc-1:0] taps_q;
  logic window_error_d;
  logic window_error_q;
  logic late_d;
  logic late_q;

  // window words that the taps of a lane fall in, which the blend bit and the fractions do not
  // change
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cover_t words_used(tap_lane_t tap);
    cover_t used;
    logic [WindowRowWidth-1:0] row_high;
    logic word_low;
    logic word_high;
    row_high  = tap.row_top + WindowRowWidth'(tap.row_step);
    word_low  = tap.col_left[WordShift];
    word_high = tap.col_left[WordShift] ^ (tap.col_step && &tap.col_left[WordShift-1:0]);
    for (int row = 0; row < WindowRows; row++) begin
      for (int word = 0; word < WindowWords; word++) begin
        used[row][word] =
            (tap.row_top == WindowRowWidth'(row) || row_high == WindowRowWidth'(row)) &&
            (word_low == 1'(word) || word_high == 1'(word));
      end
    end
    return used;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // window placement and slot updates, clocks t to t + 3
  gfbc_reproject_fetch_window #(
      .Cfg(Cfg)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .group_i    (group_i),
      .lanes_i    (lanes_i),
      .valid_o    (flags_in.valid),
      .write_o    (flags_in.write),
      .need_o     (flags_in.need),
      .slot_o     (place_in.slot),
      .word_o     (place_in.word),
      .top_bank_o (index_in.top_bank),
      .word0_odd_o(index_in.word0_odd),
      .taps_o     (record_taps),
      .in_window_o(record_in_window)
  );

  // the issued bits of a new update start clear
  assign flags_in.issued = '0;

  for (genvar lane = 0; lane < Ppc; lane++) begin : gen_record
    assign record_in[lane].tap = record_taps[lane];
    assign record_in[lane].in_window = record_in_window[lane];
  end

  // update pipeline, control bits reset and addresses read only where they are set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < LineStages; stage++) begin
        flags_q[stage] <= '0;
        index_q[stage] <= '0;
      end
    end else begin
      flags_q[0] <= flags_in;
      index_q[0] <= index_in;
      for (int stage = 1; stage < LineStages; stage++) begin
        flags_q[stage] <= flags_q[stage-1];
        index_q[stage] <= index_q[stage-1];
        if (stage <= IssueStages) begin
          for (int bank = 0; bank < RowBanks; bank++) begin
            for (int order = 0; order < Parities; order++) begin
              if (grant[bank][(stage-1)*Parities+Parities-1-order] && issue[bank]) begin
                flags_q[stage].issued[bank][order] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // lane records after the first stage
  always_comb begin
    outside_first = 1'b0;
    for (int lane = 0; lane < Ppc; lane++) begin
      tap_first[lane] = record_q[lane].tap;
      tap_first[lane].blend = record_q[lane].tap.blend && record_q[lane].in_window;
      outside_first = outside_first || (record_q[lane].tap.blend && !record_q[lane].in_window);
    end
  end

  always_ff @(posedge clk_i) begin
    place_q[0] <= place_in;
    record_q <= record_in;
    tap_q[1] <= tap_first;
    outside_q[1] <= outside_first;
    for (int stage = 1; stage < LineStages; stage++) begin
      place_q[stage] <= place_q[stage-1];
    end
    for (int stage = 2; stage < LineStages; stage++) begin
      tap_q[stage] <= tap_q[stage-1];
      outside_q[stage] <= outside_q[stage-1];
    end
    for (int lane = 0; lane < Ppc; lane++) begin
      words_used_q[lane] <= words_used(tap_q[ApplyStage-1][lane]);
    end
  end

  // requests of each bank: stage times two, plus one for the low word
  always_comb begin
    request = '0;
    request_addr = '0;
    for (int bank = 0; bank < RowBanks; bank++) begin
      for (int stage = 1; stage < IssueStages; stage++) begin
        for (int order = 0; order < Parities; order++) begin
          int index;
          index = stage * Parities + Parities - 1 - order;
          request[bank][index] = flags_q[stage-1].need[bank][order] &&
              !flags_q[stage-1].issued[bank][order];
          request_addr[bank][index] = bank_addr_t'({
            place_q[stage-1].slot[bank], place_q[stage-1].word[order]
          });
        end
      end
    end
  end

  // issue and read queues, oldest update first and the lower word first within a group
  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_bank
    gfbc_reproject_fetch_bank #(
        .Requests(Requests)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .request_i        (request[bank]),
        .addr_i           (request_addr[bank]),
        .grant_o          (grant[bank]),
        .issue_o          (issue[bank]),
        .read_o           (read_o[bank]),
        .data_i           (data_i[bank]),
        .forced_i         (forced_i[bank]),
        .pop_i            (apply_pop[bank]),
        .pop_next_i       (pop_next[bank]),
        .low_parity_next_i(index_q[ApplyStage-1].word0_odd),
        .head_o           (queue_head[bank])
    );
  end

  // slot update selects, a clock ahead
  // Every slice of the slot and window words reads its own copy of the pops and the window select,
  // because one flop driving all 768 window bits was limited by its load. The keep attribute
  // stops synthesis from merging the copies.
  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      for (int word_parity = 0; word_parity < Parities; word_parity++) begin
        pop_next[bank][word_parity] = flags_q[ApplyStage-1].issued[bank][
            1'(word_parity)^index_q[ApplyStage-1].word0_odd];
      end
    end
    for (int row = 0; row < WindowRows; row++) begin
      for (int word = 0; word < WindowWords; word++) begin
        bank_t bank;
        logic  word_parity;
        bank = index_q[ApplyStage-1].top_bank + bank_t'(row);
        word_parity = index_q[ApplyStage-1].word0_odd ^ 1'(word);
        select_next[row][word] = '0;
        select_next[row][word][bank][word_parity] = 1'b1;
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_copy_q <= '0;
    end else begin
      for (int slice = 0; slice < Slices; slice++) begin
        pop_copy_q[slice] <= pop_next;
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int slice = 0; slice < Slices; slice++) begin
      select_copy_q[slice] <= select_next;
    end
  end

  // slot update and window, clock t + 15
  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      for (int word_parity = 0; word_parity < Parities; word_parity++) begin
        logic order;
        order = index_q[ApplyStage].word0_odd ^ 1'(word_parity);
        apply_pop[bank][word_parity] = flags_q[ApplyStage].issued[bank][order];
        present[bank][word_parity] = flags_q[ApplyStage].write[bank][order] ?
            flags_q[ApplyStage].issued[bank][order] : present_q[bank][word_parity];
        for (int slice = 0; slice < Slices; slice++) begin
          slot_word[bank][word_parity][slice*SliceWidth+:SliceWidth] =
              pop_copy_q[slice][bank][word_parity] ?
              queue_head[bank][word_parity][slice*SliceWidth+:SliceWidth] :
              slot_word_q[bank][word_parity][slice*SliceWidth+:SliceWidth];
        end
      end
    end

    for (int row = 0; row < WindowRows; row++) begin
      for (int word = 0; word < WindowWords; word++) begin
        bank_t bank;
        logic  word_parity;
        bank = index_q[ApplyStage].top_bank + bank_t'(row);
        word_parity = index_q[ApplyStage].word0_odd ^ 1'(word);
        window_present[row][word] = present[bank][word_parity];
        window_d[row][word] = '0;
        for (int slice = 0; slice < Slices; slice++) begin
          for (int source = 0; source < RowBanks; source++) begin
            for (int source_parity = 0; source_parity < Parities; source_parity++) begin
              window_d[row][word][slice*SliceWidth+:SliceWidth] =
                  window_d[row][word][slice*SliceWidth+:SliceWidth] |
                  (slot_word[source][source_parity][slice*SliceWidth+:SliceWidth] &
                   {SliceWidth{select_copy_q[slice][row][word][source][source_parity]}});
            end
          end
        end
      end
    end

    late_d = 1'b0;
    for (int lane = 0; lane < Ppc; lane++) begin
      logic ready;
      ready = (words_used_q[lane] & ~window_present) == '0;
      taps_d[lane] = tap_q[ApplyStage][lane];
      taps_d[lane].blend = flags_q[ApplyStage].valid && tap_q[ApplyStage][lane].blend && ready;
      late_d = late_d || (tap_q[ApplyStage][lane].blend && !ready);
    end
    window_error_d = outside_q[ApplyStage];
    window_error_d = window_error_d && flags_q[ApplyStage].valid;
    late_d = late_d && flags_q[ApplyStage].valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
      window_error_q <= 1'b0;
      late_q <= 1'b0;
    end else begin
      present_q <= present;
      window_error_q <= window_error_d;
      late_q <= late_d;
    end
  end

  always_ff @(posedge clk_i) begin
    slot_word_q <= slot_word;
    window_q <= window_d;
    taps_q <= taps_d;
  end

  assign window_o = window_q;
  assign taps_o = taps_q;
  assign window_error_o = window_error_q;
  assign late_o = late_q;

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  for (genvar lane = 0; lane < Ppc; lane++) begin : gen_lane_checks
    BlendedWordsPresentOrLate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      flags_q[ApplyStage].valid && tap_q[ApplyStage][lane].blend |=> taps_o[lane].blend || late_o);

    BlendOnlyInsideWindow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      taps_o[lane].blend |-> 32'(taps_o[lane].row_top) + 32'(taps_o[lane].row_step) <
        WindowRows && 32'(taps_o[lane].col_left) + 32'(taps_o[lane].col_step) <
        WindowWords * WordPixels);
  end

  // oldest update word of a bank still to be read in the issue stages, by a plain scan
  function automatic request_t oldest_request(flags_t [LineStages-1:0] flags, int bank);
    request_t oldest;
    logic found;
    oldest = '0;
    found  = 1'b0;
    for (int stage = IssueStages - 1; stage >= 1; stage--) begin
      for (int order = 0; order < Parities; order++) begin
        if (!found && flags[stage].need[bank][order] && !flags[stage].issued[bank][order]) begin
          oldest[stage*Parities+Parities-1-order] = 1'b1;
          found = 1'b1;
        end
      end
    end
    return oldest;
  endfunction

  // window select of the slot update stage, decoded again from its own place
  function automatic select_t window_select(place_index_t index);
    select_t select;
    select = '0;
    for (int row = 0; row < WindowRows; row++) begin
      for (int word = 0; word < WindowWords; word++) begin
        select[row][word][bank_t'(index.top_bank+bank_t'(row))][index.word0_odd^1'(word)] = 1'b1;
      end
    end
    return select;
  endfunction

  SelectCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_copy_q == {Slices{apply_pop}} &&
      select_copy_q == {Slices{window_select(
      index_q[ApplyStage]
  )}});

  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_bank_checks
    PickIsOldestUpdate :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant[bank] == oldest_request(
        flags_q, bank
    ));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
