module gfbc_reproject_ring
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // input line
    input in_beat_t                          in_beat_i,
    input pixel_t   [Cfg.pixels_per_clk-1:0] in_pixel_i,

    // output line being drawn, read by the ownership assertions only
    input line_info_t line_i,

    // window reads
    input  ring_read_t [Channels-1:0][RowBanks-1:0] read_i,
    output ring_data_t [Channels-1:0][RowBanks-1:0] data_o,
    output logic       [Channels-1:0][RowBanks-1:0] forced_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned LaneBits = Ppc * ChannelWidth;
  localparam int unsigned BeatsPerWord = WordPixels / Ppc;
  localparam int unsigned PlaceWidth = $clog2(BeatsPerWord);
  localparam int unsigned PosWidth = ring_pos_width(Cfg);
  localparam int unsigned SlotWidth = PosWidth - BankSelWidth;
  localparam int unsigned WordBits = word_index_width(Cfg);
  localparam int unsigned BankDepth = bank_depth(Cfg);
  localparam int unsigned AddrWidth = $clog2(BankDepth);
  localparam int unsigned CountWidth = $clog2(WriteBufferDepth + 1);

  typedef logic [LaneBits-1:0] lanes_t;
  typedef logic [PlaceWidth-1:0] place_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [WriteBufferDepth-1:0] buffer_entry_t;

  // bank and address of a buffered word, the same in every channel
  typedef struct packed {
    logic [BankSelWidth-1:0] bank;
    addr_t addr;
  } target_t;

  if (SlotWidth + WordBits != AddrWidth || AddrWidth > BankAddrWidth) begin : gen_bad_shape
    $error("gfbc_reproject_ring: bank address of %0d bits does not fit", AddrWidth);
  end

  // word assembly
  lanes_t [Channels-1:0][BeatsPerWord-2:0] gather_q;
  lanes_t [Channels-1:0] beat_lanes;
  word_t [Channels-1:0] word;
  place_t place;
  logic word_done;
  target_t write_target;

  // write buffers and banks
  // The channels push every word together, so the buffers hold only the words and one array
  // holds their targets. Each channel reads that array at its own head entry, which advances
  // with its pops.
  target_t [WriteBufferDepth-1:0] target_q;
  buffer_entry_t target_write_q;
  buffer_entry_t [Channels-1:0] target_read_q;
  target_t [Channels-1:0] head;
  word_t [Channels-1:0] head_data;
  logic [Channels-1:0] empty;
  count_t [Channels-1:0] count;
  // a push into a full buffer is checked inside the fifo
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Channels-1:0] full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Channels-1:0] forced_q;
  logic [Channels-1:0] pop;
  count_t [Channels-1:0] count_next;
  logic [Channels-1:0][RowBanks-1:0] write_bank;
  logic [Channels-1:0][RowBanks-1:0] read_taken;
  logic [Channels-1:0][RowBanks-1:0] data_valid_q;
  word_t [Channels-1:0][RowBanks-1:0] rdata;

  // channel 0 is red, 1 green and 2 blue
  function automatic channel_t channel_of(pixel_t pixel, int unsigned channel);
    case (channel)
      0: return pixel.red;
      1: return pixel.green;
      default: return pixel.blue;
    endcase
  endfunction

  assign place = in_beat_i.beat[PlaceWidth-1:0];
  assign word_done = in_beat_i.valid && (place == place_t'(BeatsPerWord - 1) || in_beat_i.last);

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int lane = 0; lane < Ppc; lane++) begin
        beat_lanes[channel][lane*ChannelWidth+:ChannelWidth] =
            channel_of(in_pixel_i[lane], channel);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int part = 0; part < BeatsPerWord - 1; part++) begin
        if (in_beat_i.valid && place == place_t'(part)) begin
          gather_q[channel][part] <= beat_lanes[channel];
        end
      end
    end
  end

  // the beat that completes a word joins it on the way into the buffer, and the last part of a
  // short word repeats the beat, which the specification leaves unspecified
  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int part = 0; part < BeatsPerWord - 1; part++) begin
        word[channel][part*LaneBits+:LaneBits] = place == place_t'(part) ?
            beat_lanes[channel] : gather_q[channel][part];
      end
      word[channel][(BeatsPerWord-1)*LaneBits+:LaneBits] = beat_lanes[channel];
    end
  end

  always_comb begin
    write_target.bank = in_beat_i.ring_pos[BankSelWidth-1:0];
    write_target.addr = addr_t'({
      in_beat_i.ring_pos[PosWidth-1:BankSelWidth], in_beat_i.beat[PlaceWidth+:WordBits]
    });
  end

  // targets of the buffered words
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < WriteBufferDepth; entry++) begin
      if (word_done && target_write_q[entry]) begin
        target_q[entry] <= write_target;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      target_write_q <= buffer_entry_t'(1);
      for (int channel = 0; channel < Channels; channel++) begin
        target_read_q[channel] <= buffer_entry_t'(1);
      end
    end else begin
      if (word_done) begin
        target_write_q <= {
          target_write_q[WriteBufferDepth-2:0], target_write_q[WriteBufferDepth-1]
        };
      end
      for (int channel = 0; channel < Channels; channel++) begin
        if (pop[channel]) begin
          target_read_q[channel] <= {
            target_read_q[channel][WriteBufferDepth-2:0], target_read_q[channel][WriteBufferDepth-1]
          };
        end
      end
    end
  end

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      head[channel] = '0;
      for (int entry = 0; entry < WriteBufferDepth; entry++) begin
        head[channel] = head[channel] |
            (target_q[entry] & {$bits(target_t) {target_read_q[channel][entry]}});
      end
    end
  end

  for (genvar channel = 0; channel < Channels; channel++) begin : gen_channel
    gfbc_fifo #(
        .data_t(word_t),
        .Depth (WriteBufferDepth)
    ) u_write_buffer (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .push_i (word_done),
        .data_i (word[channel]),
        .full_o (full[channel]),
        .pop_i  (pop[channel]),
        .data_o (head_data[channel]),
        .empty_o(empty[channel]),
        .count_o(count[channel])
    );

    // bank arbitration, reads first unless the buffer is one short of full
    // The forced flag is registered from the count of the next clock, so that the forced bank,
    // the fetcher's issue and the write select start from flops.
    assign pop[channel] = |write_bank[channel];
    assign count_next[channel] = count[channel] + count_t'(word_done) - count_t'(pop[channel]);

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        forced_q[channel] <= 1'b0;
      end else begin
        forced_q[channel] <= count_next[channel] >= count_t'(WriteForcedCount);
      end
    end

    for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_bank
      logic  head_here;
      logic  ram_request;
      addr_t ram_addr;

      assign head_here = !empty[channel] && head[channel].bank == BankSelWidth'(bank);
      assign write_bank[channel][bank] = head_here &&
          (forced_q[channel] || !read_i[channel][bank].valid);
      assign read_taken[channel][bank] = read_i[channel][bank].valid && !write_bank[channel][bank];
      assign forced_o[channel][bank] = forced_q[channel] && head_here;

      assign ram_request = read_i[channel][bank].valid || write_bank[channel][bank];
      assign ram_addr = write_bank[channel][bank] ? addr_t'(head[channel].addr) :
          addr_t'(read_i[channel][bank].addr);

      gfbc_ram_sp #(
          .Depth(BankDepth),
          .Width(WordWidth)
      ) u_bank (
          .clk_i  (clk_i),
          .req_i  (ram_request),
          .write_i(write_bank[channel][bank]),
          .addr_i (ram_addr),
          .wdata_i(head_data[channel]),
          .wmask_i('1),
          .rdata_o(rdata[channel][bank])
      );

      always_ff @(posedge clk_i or negedge rst_n) begin
        if (!rst_n) begin
          data_valid_q[channel][bank] <= 1'b0;
        end else begin
          data_valid_q[channel][bank] <= read_taken[channel][bank];
        end
      end

      assign data_o[channel][bank].valid = data_valid_q[channel][bank];
      assign data_o[channel][bank].data  = rdata[channel][bank];
    end
  end

  // assertions
`ifndef SYNTHESIS
  localparam int unsigned RingLines = Cfg.ring_lines;
  localparam int unsigned Reach = reach(Cfg);
  localparam int unsigned WordsPerRow = 1 << WordBits;
  // the line setup leads the earliest window read by the prelude, the coordinate latency and
  // the two clocks from a group to its first read
  localparam int unsigned DrawLead = PreludeClocks + CoordLatency + 2;

  typedef logic [PosWidth-1:0] pos_t;

  line_info_t [DrawLead-1:0] setup_q;
  line_info_t drawn_q;
  logic kept;
  logic [WordsPerRow-1:0] written_q[Channels][RingLines];
  int unsigned pushed_q;
  int unsigned popped_q[Channels];

  // output line whose window reads may run, from its first read on
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= '0;
      drawn_q <= '0;
    end else begin
      setup_q <= {setup_q[DrawLead-2:0], line_i};
      if (setup_q[DrawLead-1].valid) begin
        drawn_q <= setup_q[DrawLead-1];
      end
    end
  end

  // a frame that breaks the timing rules may write a row while it is read, and the drawn line
  // is checked only while its frame has kept them, as known at its setup and now
  assign kept = drawn_q.rules_kept && line_i.rules_kept;

  // words written since their row position last started a line
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < Channels; channel++) begin
        for (int pos = 0; pos < RingLines; pos++) begin
          written_q[channel][pos] <= '0;
        end
      end
    end else begin
      for (int channel = 0; channel < Channels; channel++) begin
        if (in_beat_i.valid && in_beat_i.first) begin
          written_q[channel][pos_t'(in_beat_i.ring_pos)] <= '0;
        end
        if (pop[channel]) begin
          written_q[channel][bank_pos(head[channel].bank, bank_addr_t'(head[channel].addr))][
              word_of(bank_addr_t'(head[channel].addr))] <= 1'b1;
        end
      end
    end
  end

  // each check reads only some bits of an address or a line
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pos_t bank_pos(logic [BankSelWidth-1:0] bank, bank_addr_t addr);
    return pos_t'({addr[AddrWidth-1:WordBits], bank});
  endfunction

  function automatic int unsigned word_of(bank_addr_t addr);
    return int'(addr[WordBits-1:0]);
  endfunction

  // a ring position holds a row of the drawn frame within the reach of the drawn line
  function automatic logic in_reach(line_info_t line, pos_t pos);
    int row;
    int offset;
    offset = int'(pos_t'(pos - line.ring_base - pos_t'(line.y)));
    row = offset <= int'(Reach) + 1 ? int'(line.y) + offset : int'(line.y) + offset -
        int'(RingLines);
    return offset <= int'(Reach) + 1 || offset >= int'(RingLines - Reach) ?
        row >= 0 && row < int'(line.height) : 1'b0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  ReadNeverOnForcedBank :
  assert property (@(posedge clk_i) disable iff (!rst_n) (forced_o & read_valid(read_i)) == '0);

  ReadDataOnlyForTakenRead :
  assert property (@(posedge clk_i) disable iff (!rst_n) read_valid_data(
      data_o
  ) == $past(
      read_taken
  ));

  // words pushed and popped since reset, for the target entries
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= 0;
      for (int channel = 0; channel < Channels; channel++) begin
        popped_q[channel] <= 0;
      end
    end else begin
      pushed_q <= pushed_q + 32'(word_done);
      for (int channel = 0; channel < Channels; channel++) begin
        popped_q[channel] <= popped_q[channel] + 32'(pop[channel]);
      end
    end
  end

  TargetWriteFollowsPushes :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    target_write_q == buffer_entry_t'(1) << (pushed_q % WriteBufferDepth));

  for (genvar channel = 0; channel < Channels; channel++) begin : gen_channel_checks
    TargetReadFollowsPops :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      target_read_q[channel] == buffer_entry_t'(1) << (popped_q[channel] % WriteBufferDepth) &&
        32'(count[channel]) == pushed_q - popped_q[channel]);

    ForcedMatchesCount :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      forced_q[channel] == (count[channel] >= count_t'(WriteForcedCount)));

    // The forced write is legal outside the geometry limits, which the unit cannot see, so it
    // is covered here and checked against the limits by the testbench.
    ForcedWrite :
    cover property (@(posedge clk_i) disable iff (!rst_n) forced_q[channel]);

    for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_bank_checks
      WriteNeverInReach :
      assert property (@(posedge clk_i) disable iff (!rst_n)
        write_bank[channel][bank] && drawn_q.valid && kept |-> !in_reach(
          drawn_q, bank_pos(BankSelWidth'(bank), bank_addr_t'(head[channel].addr))
      ));

      ReadNeverBeforeWritten :
      assert property (@(posedge clk_i) disable iff (!rst_n)
        read_i[channel][bank].valid && drawn_q.valid && kept && in_reach(
          drawn_q, bank_pos(BankSelWidth'(bank), read_i[channel][bank].addr)
      ) |-> written_q[channel][bank_pos(
          BankSelWidth'(bank), read_i[channel][bank].addr
      )][word_of(
          read_i[channel][bank].addr
      )]);
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic [Channels-1:0][RowBanks-1:0] read_valid(
      ring_read_t [Channels-1:0][RowBanks-1:0] requests);
    logic [Channels-1:0][RowBanks-1:0] valid;
    for (int channel = 0; channel < Channels; channel++) begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        valid[channel][bank] = requests[channel][bank].valid;
      end
    end
    return valid;
  endfunction

  function automatic logic [Channels-1:0][RowBanks-1:0] read_valid_data(
      ring_data_t [Channels-1:0][RowBanks-1:0] responses);
    logic [Channels-1:0][RowBanks-1:0] valid;
    for (int channel = 0; channel < Channels; channel++) begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        valid[channel][bank] = responses[channel][bank].valid;
      end
    end
    return valid;
  endfunction
`endif

endmodule
