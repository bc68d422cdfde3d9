module formal_decoder_cache
  import gfbc_pkg::*;
  import formal_decoder_pkg::*;
#(
    parameter gfbc_cfg_t Cfg = FormalDecoderCfg
) (
    input logic              clk_i,
    input logic              rst_ni,
    input decoder_stimulus_t stimulus_i
);

  localparam int unsigned Pitch = row_pitch(Cfg);
  localparam int unsigned StoredWidth = $clog2(Pitch + 1);
  localparam int unsigned RowWidth = $clog2(block_rows(Cfg) + 2);
  localparam int unsigned BlockShift = $clog2(BlockCols);

  typedef logic [StoredWidth-1:0] stored_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [BlockCoordWidth-1:0] word_index_t;

  // settings widened to the port
  scan_settings_t settings;
  word_index_t    frame_blocks;
  row_t           frame_rows;

  always_comb begin
    settings = '0;
    settings.enable = stimulus_i.enable;
    settings.width = SizeWidth'(stimulus_i.width);
    settings.height = SizeWidth'(stimulus_i.height);
  end

  assign frame_blocks = (word_index_t'(stimulus_i.width) + word_index_t'(BlockCols - 1)) >> BlockShift;
  assign frame_rows = row_t'((stimulus_i.height + HeightBits'(1)) >> 1);

  logic                       fetch_valid;
  logic                       fetch_ready;
  fetch_cmd_t                 fetch;
  logic        [RowBanks-1:0] cancel;
  logic                       data_valid;
  fetch_data_t                data;

  gfbc_decoder #(
      .Cfg(Cfg)
  ) u_decoder (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .settings_i   (settings),
      .scan_de_i    (stimulus_i.scan_de),
      .scan_hsync_i (stimulus_i.scan_hsync),
      .scan_vsync_i (stimulus_i.scan_vsync),
      .fetch_valid_o(fetch_valid),
      .fetch_ready_i(fetch_ready),
      .fetch_o      (fetch),
      .cancel_o     (cancel),
      .data_valid_i (data_valid),
      .data_i       (data),
      .out_de_o     (),
      .out_hsync_o  (),
      .out_vsync_o  (),
      .out_pixel_o  (),
      .underrun_o   ()
  );

  // scan events and bank ports, seen inside the cache
  logic                       frame_start;
  logic        [RowBanks-1:0] handover;
  logic        [RowBanks-1:0] released;
  logic        [RowBanks-1:0] row_event;
  logic        [RowBanks-1:0] scan_read;
  logic        [RowBanks-1:0] ram_write;
  logic        [RowBanks-1:0] ram_read;
  word_index_t [RowBanks-1:0] ram_address;
  word_t       [RowBanks-1:0] ram_data;
  word_index_t                column;

  assign frame_start = u_decoder.u_cache.frame_start_i;
  assign column      = word_index_t'(u_decoder.u_cache.column_i);

  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_observe
    logic on_bank;

    assign on_bank = u_decoder.u_cache.scan_bank_i == 1'(bank);
    assign handover[bank] = u_decoder.u_cache.handover_i && on_bank;
    assign released[bank] = u_decoder.u_cache.release_i && on_bank;
    assign scan_read[bank] = u_decoder.u_cache.read_i && on_bank;
    assign row_event[bank] = frame_start || handover[bank] || released[bank];

    assign ram_write[bank] = u_decoder.u_cache.gen_bank[bank].u_ram.req_i &&
        u_decoder.u_cache.gen_bank[bank].u_ram.write_i;
    assign ram_read[bank] = u_decoder.u_cache.gen_bank[bank].u_ram.req_i &&
        !u_decoder.u_cache.gen_bank[bank].u_ram.write_i;
    assign ram_address[bank] = word_index_t'(u_decoder.u_cache.gen_bank[bank].u_ram.addr_i);
    assign ram_data[bank] = u_decoder.u_cache.gen_bank[bank].u_ram.wdata_i;
  end

  // arbiter side of the fetch port
  // A command is expired when an event of its bank (scan VSYNC, handover or
  // release) falls in any clock from its first presentation on. Its words
  // belong to an older row and must never be stored.
  typedef struct packed {
    logic active;
    logic expired;
    word_index_t next;
    word_index_t count;
  } slot_t;

  typedef struct packed {
    logic valid;
    logic bank;
    logic expired;
    word_index_t word;
    logic [1:0] data;
  } delivered_t;

  slot_t      [RowBanks-1:0] slot_q;
  slot_t      [RowBanks-1:0] slot_d;
  logic                      held_q;
  logic                      held_expired_q;
  delivered_t                delivered_q;

  logic                      first_presented;
  logic                      presented_expired;
  logic                      fetch_accept;
  logic                      fresh;
  logic                      deliver_bank;
  logic                      delivered_stale;

  assign first_presented = fetch_valid && !held_q;
  assign presented_expired = fetch_valid && ((held_q && held_expired_q) || row_event[fetch.bank]);
  assign fresh = first_presented && !presented_expired;

  // a bank takes a command when its fetch is finished or cancelled in this clock
  assign fetch_ready = stimulus_i.fetch_ready && (!slot_q[fetch.bank].active || cancel[fetch.bank]);
  assign fetch_accept = fetch_valid && fetch_ready;

  // words of a bank leave in order, none in the clock of its cancel or after it
  assign deliver_bank = stimulus_i.deliver_bank;
  assign data_valid = stimulus_i.deliver && slot_q[deliver_bank].active && !cancel[deliver_bank];

  always_comb begin
    data      = '0;
    data.bank = deliver_bank;
    data.word = slot_q[deliver_bank].next;
    data.data = word_t'(stimulus_i.data);
  end

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      slot_d[bank] = slot_q[bank];
      slot_d[bank].expired = slot_q[bank].expired || row_event[bank];
      if (cancel[bank]) begin
        slot_d[bank].active = 1'b0;
      end
      if (data_valid && deliver_bank == 1'(bank)) begin
        slot_d[bank].next = slot_q[bank].next + word_index_t'(1);
        if (slot_q[bank].next + word_index_t'(1) == slot_q[bank].count) begin
          slot_d[bank].active = 1'b0;
        end
      end
      if (fetch_accept && fetch.bank == 1'(bank)) begin
        slot_d[bank].active = fetch.count != '0;
        slot_d[bank].expired = presented_expired;
        slot_d[bank].next = '0;
        slot_d[bank].count = fetch.count;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q         <= '0;
      held_q         <= 1'b0;
      held_expired_q <= 1'b0;
      delivered_q    <= '0;
    end else begin
      slot_q              <= slot_d;
      held_q              <= fetch_valid && !fetch_ready;
      held_expired_q      <= presented_expired;
      delivered_q.valid   <= data_valid;
      delivered_q.bank    <= deliver_bank;
      delivered_q.expired <= slot_q[deliver_bank].expired || row_event[deliver_bank];
      delivered_q.word    <= slot_q[deliver_bank].next;
      delivered_q.data    <= stimulus_i.data;
    end
  end

  assign delivered_stale = delivered_q.expired || row_event[delivered_q.bank];

  // rows of the scan side
  logic        [RowBanks-1:0] owned_q;
  logic        [RowBanks-1:0] wanted_q;
  logic        [RowBanks-1:0] requested_q;
  stored_t     [RowBanks-1:0] stored_q;
  row_t        [RowBanks-1:0] row_q;
  word_index_t                blocks_q;
  row_t                       rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q     <= '0;
      wanted_q    <= '0;
      requested_q <= '0;
      stored_q    <= '0;
      row_q       <= '0;
      blocks_q    <= '0;
      rows_q      <= '0;
    end else begin
      if (frame_start) begin
        blocks_q <= frame_blocks;
        rows_q   <= frame_rows;
      end
      for (int bank = 0; bank < RowBanks; bank++) begin
        if (fresh && fetch.bank == 1'(bank)) begin
          requested_q[bank] <= 1'b1;
        end
        if (ram_write[bank]) begin
          stored_q[bank] <= stored_q[bank] + stored_t'(1);
        end
        if (frame_start) begin
          owned_q[bank]     <= 1'b0;
          wanted_q[bank]    <= settings.enable && row_t'(bank) < frame_rows;
          requested_q[bank] <= 1'b0;
          stored_q[bank]    <= '0;
          row_q[bank]       <= row_t'(bank);
        end else if (handover[bank]) begin
          owned_q[bank]  <= 1'b1;
          wanted_q[bank] <= 1'b0;
        end else if (released[bank]) begin
          owned_q[bank]     <= 1'b0;
          wanted_q[bank]    <= row_q[bank] + row_t'(2) < rows_q;
          requested_q[bank] <= 1'b0;
          stored_q[bank]    <= '0;
          row_q[bank]       <= row_q[bank] + row_t'(2);
        end
      end
    end
  end

  mem_addr_t row_base;
  logic      slot_busy;

  assign row_base  = mem_addr_t'(row_q[fetch.bank]) * mem_addr_t'(Pitch);
  assign slot_busy = slot_q[fetch.bank].active && !cancel[fetch.bank];

`ifdef FORMAL

  // environment
  logic           started_q;
  logic           running_q;
  scan_settings_t settings_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    running_q  <= rst_ni;
    settings_q <= settings;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (stimulus_i.width != '0 && 32'(stimulus_i.width) <= Cfg.max_width);
    assume (stimulus_i.height != '0 && 32'(stimulus_i.height) <= Cfg.max_height);
    if (stimulus_i.scan_de) assume (!stimulus_i.scan_hsync && !stimulus_i.scan_vsync);
    if (started_q && running_q && rst_ni && !frame_start) assume (settings == settings_q);
  end

  // ownership of each bank
  always_comb begin
    if (rst_ni) begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        if (ram_write[bank]) assert (!owned_q[bank] && !handover[bank]);
        if (ram_read[bank]) assert (owned_q[bank] || handover[bank]);
        if (scan_read[bank]) assert (owned_q[bank] || handover[bank]);
        if (scan_read[bank]) assert (column < word_index_t'(stored_q[bank]));
      end
    end
  end

  // each word once, in order, and only from a live command of the bank's row
  always_comb begin
    if (rst_ni) begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        if (ram_write[bank]) assert (delivered_q.valid && delivered_q.bank == 1'(bank));
        if (ram_write[bank]) assert (!delivered_stale);
        if (ram_write[bank]) assert (ram_address[bank] == delivered_q.word);
        if (ram_write[bank]) assert (ram_data[bank] == word_t'(delivered_q.data));
        if (ram_write[bank]) assert (ram_address[bank] == word_index_t'(stored_q[bank]));
        if (ram_write[bank]) assert (word_index_t'(stored_q[bank]) < blocks_q);
      end
    end
  end

  // one command per row, for the bank's current row, and never to a busy slot
  always_comb begin
    if (rst_ni) begin
      if (fresh) assert (wanted_q[fetch.bank] && !requested_q[fetch.bank]);
      if (fresh) assert (fetch.base == row_base && fetch.count == blocks_q);
      if (fetch_valid) assert (!slot_busy);
    end
  end

  // triggers
  always_comb begin
    if (rst_ni) begin
      cover (ram_write[1] && owned_q[0]);
      cover (ram_write[0] && ram_address[0] == word_index_t'(1) && row_q[0] == row_t'(2));
      cover (scan_read[1] && column == word_index_t'(1));
      cover (delivered_q.valid && delivered_stale && !delivered_q.expired);
      cover (delivered_q.valid && delivered_q.expired);
      cover (fresh && row_q[fetch.bank] == row_t'(2));
      cover (fetch_accept && slot_q[!fetch.bank].active);
    end
  end

`else

  // environment
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      stimulus_i.width != '0 && 32'(stimulus_i.width) <= Cfg.max_width);
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      stimulus_i.height != '0 && 32'(stimulus_i.height) <= Cfg.max_height);
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      stimulus_i.scan_de |-> !stimulus_i.scan_hsync && !stimulus_i.scan_vsync);
  assume property (@(posedge clk_i) disable iff (!rst_ni) !frame_start && $past(
      rst_ni
  ) |-> $stable(
      settings
  ));

  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_checks
    // ownership of each bank
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_write[bank] |-> !owned_q[bank] && !handover[bank]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_read[bank] |-> owned_q[bank] || handover[bank]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        scan_read[bank] |-> owned_q[bank] || handover[bank]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        scan_read[bank] |-> column < word_index_t'(stored_q[bank]));

    // each word once, in order, and only from a live command of the bank's row
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_write[bank] |-> delivered_q.valid && delivered_q.bank == 1'(bank));
    assert property (@(posedge clk_i) disable iff (!rst_ni) ram_write[bank] |-> !delivered_stale);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_write[bank] |-> ram_address[bank] == delivered_q.word);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_write[bank] |-> ram_data[bank] == word_t'(delivered_q.data));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_write[bank] |-> ram_address[bank] == word_index_t'(stored_q[bank]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_write[bank] |-> word_index_t'(stored_q[bank]) < blocks_q);
  end

  // one command per row, for the bank's current row, and never to a busy slot
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fresh |-> wanted_q[fetch.bank] && !requested_q[fetch.bank]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fresh |-> fetch.base == row_base && fetch.count == blocks_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid |-> !slot_busy);

`endif

endmodule
