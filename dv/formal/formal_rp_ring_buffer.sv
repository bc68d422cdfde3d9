module formal_rp_ring_buffer
  import gfbc_reproject_pkg::*;
  import formal_rp_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = FormalRpCfg
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input in_beat_t                                          in_beat_i,
    input pixel_t     [Cfg.pixels_per_clk-1:0]               in_pixel_i,
    input line_info_t                                        line_i,
    input ring_read_t [          Channels-1:0][RowBanks-1:0] read_i,
    input logic                                              watch_i
);

  localparam int unsigned CountWidth = $clog2(WriteBufferDepth + 1);
  localparam int unsigned AddrWidth = $clog2(bank_depth(Cfg));
  localparam int unsigned PosWidth = ring_pos_width(Cfg);
  localparam int unsigned PlaceWidth = $clog2(WordPixels / Cfg.pixels_per_clk);
  localparam int unsigned WordBits = word_index_width(Cfg);

  typedef logic [BankSelWidth-1:0] bank_t;
  typedef logic [AddrWidth-1:0] addr_t;

  ring_data_t [Channels-1:0][RowBanks-1:0] data;
  logic [Channels-1:0][RowBanks-1:0] forced;

  gfbc_reproject_ring #(
      .Cfg(Cfg)
  ) u_ring (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_beat_i (in_beat_i),
      .in_pixel_i(in_pixel_i),
      .line_i    (line_i),
      .read_i    (read_i),
      .data_o    (data),
      .forced_o  (forced)
  );

  logic released;
  logic push;

  assign released = u_ring.rst_n;
  assign push = u_ring.word_done;

  // bank and address of a pushed word, from its beat
  bank_t push_bank;
  addr_t push_addr;

  assign push_bank = in_beat_i.ring_pos[BankSelWidth-1:0];
  assign push_addr = addr_t'({
    in_beat_i.ring_pos[PosWidth-1:BankSelWidth], in_beat_i.beat[PlaceWidth+:WordBits]
  });

  // buffer and bank ports of each channel
  logic [Channels-1:0] full;
  logic [Channels-1:0] pop;
  logic [Channels-1:0] forced_due;
  logic [Channels-1:0] count_legal;
  logic [Channels-1:0] pop_written;
  logic [Channels-1:0] reads_served;
  logic [Channels-1:0] forced_taken;
  logic [Channels-1:0] head_target;
  logic [Channels-1:0] followed_due;

  for (genvar channel = 0; channel < Channels; channel++) begin : gen_channel
    bank_t head_bank;
    addr_t head_addr;
    word_t head_data;
    logic [CountWidth-1:0] count;
    logic [RowBanks-1:0] written;
    logic [RowBanks-1:0] served;

    assign head_bank = u_ring.head[channel].bank;
    assign head_addr = u_ring.head[channel].addr;
    assign head_data = u_ring.head_data[channel];
    assign count = u_ring.count[channel];
    assign full[channel] = u_ring.full[channel];
    assign pop[channel] = u_ring.pop[channel];

    // The channels share one array of targets, so one pushed word is followed in each channel
    // until it leaves, and its pop must take the bank and address it was pushed with.
    logic followed_q;
    logic [CountWidth-1:0] ahead_q;
    bank_t followed_bank_q;
    addr_t followed_addr_q;

    always_ff @(posedge clk_i or negedge released) begin
      if (!released) begin
        followed_q <= 1'b0;
        ahead_q <= '0;
      end else if (!followed_q) begin
        if (push && watch_i) begin
          followed_q <= 1'b1;
          ahead_q <= count - CountWidth'(pop[channel]);
        end
      end else if (pop[channel]) begin
        if (ahead_q == '0) followed_q <= 1'b0;
        else ahead_q <= ahead_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!followed_q && push && watch_i) begin
        followed_bank_q <= push_bank;
        followed_addr_q <= push_addr;
      end
    end

    assign followed_due[channel] = followed_q && ahead_q == '0 && pop[channel];
    assign head_target[channel] = !followed_due[channel] ||
        (head_bank == followed_bank_q && head_addr == followed_addr_q);

    for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_bank
      logic ram_request;
      logic ram_write;
      logic [AddrWidth-1:0] ram_addr;
      word_t ram_data;

      assign ram_request = u_ring.gen_channel[channel].gen_bank[bank].u_bank.req_i;
      assign ram_write = u_ring.gen_channel[channel].gen_bank[bank].u_bank.write_i;
      assign ram_addr = u_ring.gen_channel[channel].gen_bank[bank].u_bank.addr_i;
      assign ram_data = u_ring.gen_channel[channel].gen_bank[bank].u_bank.wdata_i;

      // the head leaves exactly when its bank is written with it
      assign written[bank] = (ram_request && ram_write) == (pop[channel] &&
          head_bank == bank_t'(bank)) && (!(ram_request && ram_write) ||
          (ram_addr == head_addr && ram_data == head_data));

      // a read not displaced by a write is served at its address
      assign served[bank] = !read_i[channel][bank].valid || ram_write ||
          (ram_request && ram_addr == AddrWidth'(read_i[channel][bank].addr));
    end

    assign pop_written[channel]  = &written;
    assign reads_served[channel] = &served;
    assign count_legal[channel]  = count <= CountWidth'(WriteForcedCount);
    assign forced_due[channel]   = count >= CountWidth'(WriteForcedCount);
    assign forced_taken[channel] = !forced_due[channel] || pop[channel];
  end

`ifdef FORMAL

  // environment
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // no word is refused or lost, whatever the reads
  always_comb begin
    if (started_q && released) begin
      for (int channel = 0; channel < Channels; channel++) begin
        if (push) assert (!full[channel]);
        assert (count_legal[channel]);
        assert (forced_taken[channel]);
        assert (pop_written[channel]);
        assert (reads_served[channel]);
        assert (head_target[channel]);
      end
    end
  end

  // triggers
  always_comb begin
    if (started_q && released) begin
      cover (forced_due[0] && push && read_i[0][u_ring.head[0].bank].valid);
      cover (forced_due[2] && !u_ring.empty[1] && u_ring.count[1] < 2);
      cover (followed_due[1] && gen_channel[1].followed_addr_q != '0 && u_ring.count[1] > 2);
    end
  end

`else

  // no word is refused or lost, whatever the reads
  for (genvar channel = 0; channel < Channels; channel++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!released) push |-> !full[channel]);
    assert property (@(posedge clk_i) disable iff (!released) count_legal[channel]);
    assert property (@(posedge clk_i) disable iff (!released) forced_due[channel] |-> pop[channel]);
    assert property (@(posedge clk_i) disable iff (!released) pop_written[channel]);
    assert property (@(posedge clk_i) disable iff (!released) reads_served[channel]);
    assert property (@(posedge clk_i) disable iff (!released)
      followed_due[channel] |-> head_target[channel]);
  end

  // triggers
  cover property (@(posedge clk_i) disable iff (!released)
    forced_due[0] && push && read_i[0][u_ring.head[0].bank].valid);
  cover property (@(posedge clk_i) disable iff (!released) followed_due[1] && u_ring.count[1] > 2);

`endif

endmodule
