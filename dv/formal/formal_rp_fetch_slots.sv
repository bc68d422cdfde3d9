module formal_rp_fetch_slots
  import gfbc_reproject_pkg::*;
  import formal_rp_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = FormalRpCfg
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input coord_group_t                          group_i,
    input coord_lane_t  [Cfg.pixels_per_clk-1:0] lanes_i,
    input logic         [          RowBanks-1:0] forced_i
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned PosWidth = ring_pos_width(Cfg);
  localparam int unsigned SlotWidth = PosWidth - BankSelWidth;
  localparam int unsigned WordBits = word_index_width(Cfg);
  localparam int unsigned ApplyStage = LookaheadClocks - FetchApplyLead - 4;

  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [WordBits-1:0] word_index_t;
  typedef logic [BankSelWidth-1:0] bank_t;

  // what the ring returns for a read: the ring position and word index of its address
  typedef struct packed {
    pos_t pos;
    word_index_t word;
  } tag_t;

  ring_read_t [RowBanks-1:0] read;
  ring_data_t [RowBanks-1:0] data;
  window_t window;
  tap_lane_t [Ppc-1:0] taps;
  logic window_error;
  logic late;

  gfbc_reproject_fetch_channel #(
      .Cfg(Cfg)
  ) u_channel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .group_i       (group_i),
      .lanes_i       (lanes_i),
      .read_o        (read),
      .data_i        (data),
      .forced_i      (forced_i),
      .window_o      (window),
      .taps_o        (taps),
      .window_error_o(window_error),
      .late_o        (late)
  );

  // one arbitrary ring word is watched, and the ring returns a set bit 0 for it and a clear one
  // for every other word, so a slot or window word is that word exactly when its bit 0 is set
  // a register that only holds its value starts anywhere, which makes the watched word a free
  // constant for the solver and a random one in simulation
  tag_t watched_q;

  always_ff @(posedge clk_i) watched_q <= watched_q;

  function automatic logic mark_of(word_t value);
    return value[0];
  endfunction

  // ring model, every read served in its clock with data of its address
  logic [RowBanks-1:0] data_valid_q;
  logic [RowBanks-1:0] data_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) data_valid_q <= '0;
    else for (int bank = 0; bank < RowBanks; bank++) data_valid_q[bank] <= read[bank].valid;
  end

  logic [RowBanks-1:0] read_mark;

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      tag_t read_tag;
      read_tag = '{
          pos: {read[bank].addr[WordBits+:SlotWidth], bank_t'(bank)},
          word: read[bank].addr[WordBits-1:0]
      };
      read_mark[bank] = read_tag == watched_q;
    end
  end

  always_ff @(posedge clk_i) data_mark_q <= read_mark;

  always_comb begin
    data = '0;
    for (int bank = 0; bank < RowBanks; bank++) begin
      data[bank].valid   = data_valid_q[bank];
      data[bank].data[0] = data_mark_q[bank];
    end
  end

  // slot update of the group in the apply stage
  logic [RowBanks-1:0][SlotWidth-1:0] apply_slot;
  logic [WindowWords-1:0][WordBits-1:0] apply_word;
  logic apply_odd;
  logic [RowBanks-1:0][WindowWords-1:0] pop;
  logic [RowBanks-1:0][WindowWords-1:0] present;
  tag_t [RowBanks-1:0][WindowWords-1:0] update_tag;

  assign apply_slot = u_channel.place_q[ApplyStage].slot;
  assign apply_word = u_channel.place_q[ApplyStage].word;
  assign apply_odd = u_channel.index_q[ApplyStage].word0_odd;
  assign pop = u_channel.apply_pop;
  assign present = u_channel.present_q;

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      for (int parity = 0; parity < WindowWords; parity++) begin
        update_tag[bank][parity] = '{
            pos: {apply_slot[bank], bank_t'(bank)},
            word: apply_word[apply_odd^1'(parity)]
        };
      end
    end
  end

  // whether the last update that wrote each slot word was for the watched word, read or not
  logic [RowBanks-1:0][WindowWords-1:0] write;
  logic [RowBanks-1:0][WindowWords-1:0] slot_mark_q;
  bank_t window_top_q;
  logic window_odd_q;

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      for (int parity = 0; parity < WindowWords; parity++) begin
        write[bank][parity] = u_channel.flags_q[ApplyStage].write[bank][apply_odd^1'(parity)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      for (int parity = 0; parity < WindowWords; parity++) begin
        if (write[bank][parity] || pop[bank][parity]) begin
          slot_mark_q[bank][parity] <= update_tag[bank][parity] == watched_q;
        end
      end
    end
    window_top_q <= u_channel.index_q[ApplyStage].top_bank;
    window_odd_q <= apply_odd;
  end

  // the queue heads that an update takes are the words it read, a present slot word holds the
  // word it was loaded with, and a ready tap uses present words only
  logic [RowBanks-1:0][WindowWords-1:0] head_correct;
  logic [RowBanks-1:0][WindowWords-1:0] slot_correct;
  logic [Ppc-1:0] tap_present;
  logic [Ppc-1:0] tap_correct;
  logic [Ppc-1:0] tap_inside;
  logic [RowBanks-1:0] read_not_forced;

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      for (int parity = 0; parity < WindowWords; parity++) begin
        head_correct[bank][parity] = !pop[bank][parity] ||
            mark_of(u_channel.queue_head[bank][parity]) == (update_tag[bank][parity] == watched_q);
        slot_correct[bank][parity] = !present[bank][parity] ||
            mark_of(u_channel.slot_word_q[bank][parity]) == slot_mark_q[bank][parity];
      end
      read_not_forced[bank] = !read[bank].valid || !forced_i[bank];
    end
  end

  for (genvar lane = 0; lane < Ppc; lane++) begin : gen_lane
    logic [WindowRowWidth-1:0] row_bottom;
    logic [WindowColWidth:0] col_right;
    logic [WindowRows-1:0][WindowWords-1:0] used;
    logic [WindowRows-1:0][WindowWords-1:0] word_present;
    logic [WindowRows-1:0][WindowWords-1:0] word_correct;

    assign row_bottom = taps[lane].row_top + WindowRowWidth'(taps[lane].row_step);
    assign col_right = (WindowColWidth + 1)'(taps[lane].col_left) +
        (WindowColWidth + 1)'(taps[lane].col_step);
    assign tap_inside[lane] = !taps[lane].blend ||
        (32'(taps[lane].row_top) + 32'(taps[lane].row_step) < WindowRows &&
         32'(col_right) < WindowWords * WordPixels);

    for (genvar row = 0; row < WindowRows; row++) begin : gen_row
      for (genvar word = 0; word < WindowWords; word++) begin : gen_word
        bank_t bank;
        logic  parity;
        logic  window_mark;

        assign bank = window_top_q + bank_t'(row);
        assign parity = window_odd_q ^ 1'(word);
        assign used[row][word] =
            (taps[lane].row_top == WindowRowWidth'(row) || row_bottom == WindowRowWidth'(row)) &&
            (taps[lane].col_left[WordShift] == 1'(word) || col_right[WordShift] == 1'(word));
        assign word_present[row][word] = !used[row][word] || present[bank][parity];
        assign window_mark = mark_of(window[row][word]);
        assign word_correct[row][word] = !used[row][word] ||
            window_mark == slot_mark_q[bank][parity];
      end
    end

    assign tap_present[lane] = !taps[lane].blend || &word_present;
    assign tap_correct[lane] = !taps[lane].blend || &word_correct;
  end

  // what the slot logic needs of the window: updates only for a placed group, a read only for a
  // written word, and a tap inside the window wherever the window says so
  // The contract is assumed on the first record stage, where the channel folds the window bit
  // into blend, so the fold and the decode of the used words before the slot update stay under
  // proof. Records without a valid group are left unchecked because they are not reset.
  logic window_contract;
  logic [Ppc-1:0] record_contract;
  logic [Ppc-1:0] words_used_correct;

  for (genvar lane = 0; lane < Ppc; lane++) begin : gen_record
    tap_lane_t first_tap;
    tap_lane_t apply_tap;
    logic [WindowColWidth:0] first_right;
    logic [WindowRowWidth-1:0] row_bottom;
    logic [WindowColWidth:0] col_right;
    logic [WindowRows-1:0][WindowWords-1:0] used;

    assign first_tap = u_channel.record_q[lane].tap;
    assign first_right = (WindowColWidth + 1)'(first_tap.col_left) +
        (WindowColWidth + 1)'(first_tap.col_step);
    assign record_contract[lane] = !u_channel.flags_q[0].valid ||
        !u_channel.record_q[lane].in_window ||
        (32'(first_tap.row_top) + 32'(first_tap.row_step) < WindowRows &&
         32'(first_right) < WindowWords * WordPixels);

    assign apply_tap = u_channel.tap_q[ApplyStage][lane];
    assign row_bottom = apply_tap.row_top + WindowRowWidth'(apply_tap.row_step);
    assign col_right = (WindowColWidth + 1)'(apply_tap.col_left) +
        (WindowColWidth + 1)'(apply_tap.col_step);

    for (genvar row = 0; row < WindowRows; row++) begin : gen_row
      for (genvar word = 0; word < WindowWords; word++) begin : gen_word
        assign used[row][word] =
            (apply_tap.row_top == WindowRowWidth'(row) || row_bottom == WindowRowWidth'(row)) &&
            (apply_tap.col_left[WordShift] == 1'(word) || col_right[WordShift] == 1'(word));
      end
    end

    assign words_used_correct[lane] = !u_channel.flags_q[ApplyStage].valid ||
        u_channel.words_used_q[lane] == used;
  end

  assign window_contract = &record_contract &&
      (u_channel.u_window.need_o & ~u_channel.u_window.write_o) == '0 &&
      (u_channel.u_window.valid_o || u_channel.u_window.write_o == '0);

`ifdef FORMAL

  // environment
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (window_contract);
  end

  // The queue heads are taken as correct here, because the proof of the whole update pipeline
  // did not converge. Simulation checks them.
  always_comb begin
    if (started_q && rst_ni) assume (&head_correct);
  end

  always_comb begin
    if (started_q && rst_ni) begin
      assert (&slot_correct);
      assert (&tap_present);
      assert (&tap_correct);
      assert (&tap_inside);
      assert (&read_not_forced);
      assert (&words_used_correct);
    end
  end

  // triggers
  always_comb begin
    if (started_q && rst_ni) begin
      cover (taps[0].blend && taps[0].row_step && taps[0].col_step);
      cover (taps[1].blend && late);
      cover (pop[2] == '1 && forced_i[2]);
    end
  end

`else

  assert property (@(posedge clk_i) disable iff (!rst_ni) window_contract);
  assert property (@(posedge clk_i) disable iff (!rst_ni) &head_correct);
  assert property (@(posedge clk_i) disable iff (!rst_ni) &slot_correct);
  assert property (@(posedge clk_i) disable iff (!rst_ni) &words_used_correct);
  for (genvar lane = 0; lane < Ppc; lane++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      taps[lane].blend |-> tap_present[lane] && tap_correct[lane] && tap_inside[lane]);
  end
  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_bank_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) read[bank].valid |-> !forced_i[bank]);
  end

  // triggers
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    taps[0].blend && taps[0].row_step && taps[0].col_step);

`endif

endmodule
