module gfbc_decoder_cache
  import gfbc_pkg::*;
#(
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // frame control
    input logic                 frame_start_i,
    input logic                 enable_i,
    input logic [SizeWidth-1:0] width_i,
    input logic                 second_row_i,

    // scan side
    input  logic                  scan_bank_i,
    input  logic                  handover_i,
    input  logic                  release_i,
    input  logic                  release_fetch_i,
    input  logic  [SizeWidth-1:0] column_i,
    output logic                  column_valid_o,
    input  logic                  read_i,
    output word_t                 word_o,
    output logic                  underrun_o,

    // fetch port
    output logic                       fetch_valid_o,
    input  logic                       fetch_ready_i,
    output fetch_cmd_t                 fetch_o,
    output logic        [RowBanks-1:0] cancel_o,
    input  logic                       data_valid_i,
    input  fetch_data_t                data_i
);

  localparam int unsigned Pitch = row_pitch(Cfg);
  localparam int unsigned CacheAddrWidth = $clog2(Pitch);
  localparam mem_addr_t RowStep = mem_addr_t'(Pitch);
  localparam mem_addr_t PairStep = mem_addr_t'(2 * Pitch);

  // copies of the bank select of the read word
  localparam int unsigned WordSlices = 4;
  localparam int unsigned WordSliceWidth = WordWidth / WordSlices;

  typedef logic [BlockCoordWidth-1:0] word_count_t;
  typedef logic [CacheAddrWidth-1:0] cache_addr_t;

  typedef enum logic [1:0] {
    BankFree,
    BankFill,
    BankScan
  } bank_state_e;

  bank_state_e [  RowBanks-1:0] state_q;
  bank_state_e [  RowBanks-1:0] state_d;
  word_count_t [  RowBanks-1:0] count_q;
  word_count_t [  RowBanks-1:0] count_d;
  mem_addr_t   [  RowBanks-1:0] base_q;
  mem_addr_t   [  RowBanks-1:0] base_d;
  mem_addr_t   [  RowBanks-1:0] next_base_q;
  logic        [  RowBanks-1:0] pending_q;
  logic        [  RowBanks-1:0] pending_d;
  logic        [  RowBanks-1:0] taken_q;
  logic        [  RowBanks-1:0] taken_d;
  logic        [  RowBanks-1:0] stale_q;
  logic        [  RowBanks-1:0] stale_d;
  logic        [  RowBanks-1:0] incomplete_q;
  logic        [  RowBanks-1:0] incomplete_d;
  word_count_t                  blocks_q;
  word_count_t                  last_word_q;
  logic                         older_bank_q;
  logic                         older_bank_d;

  logic                         data_valid_q;
  fetch_data_t                  data_q;
  word_count_t                  data_count_q;

  logic                         fetch_valid_q;
  fetch_cmd_t                   fetch_q;
  logic        [  RowBanks-1:0] cancel_q;
  logic                         underrun_q;
  logic        [WordSlices-1:0] read_bank_q;

  logic        [  RowBanks-1:0] handover;
  logic        [  RowBanks-1:0] release_bank;
  logic        [  RowBanks-1:0] incomplete;
  logic        [  RowBanks-1:0] stored;
  logic        [  RowBanks-1:0] abandon;
  logic        [  RowBanks-1:0] presented;
  logic        [  RowBanks-1:0] stale_cancel;
  logic        [  RowBanks-1:0] cancel;
  logic        [  RowBanks-1:0] candidate;
  logic        [  RowBanks-1:0] write;
  logic        [  RowBanks-1:0] read;
  logic                         fetch_accept;
  logic                         output_free;
  logic                         load;
  logic                         load_bank;
  word_count_t                  frame_blocks;
  word_t       [  RowBanks-1:0] bank_rdata;

  assign frame_blocks = word_count_t'((width_i + SizeWidth'(BlockCols - 1)) >> $clog2(BlockCols));

  // arriving words are registered before they are stored
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= data_valid_i;
    end
  end

  // no load enable, data_valid_q alone decides a bank write
  // the count after a word is formed here, so that a write only selects it
  always_ff @(posedge clk_i) begin
    data_q       <= data_i;
    data_count_q <= data_i.word + word_count_t'(1);
  end

  // scan side events
  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      handover[bank] = handover_i && scan_bank_i == bank[0];
      release_bank[bank] = release_i && scan_bank_i == bank[0];
      read[bank] = read_i && scan_bank_i == bank[0];
      incomplete[bank] = incomplete_q[bank];
      abandon[bank] = frame_start_i || (handover[bank] && incomplete[bank]);
    end
  end

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      stored[bank] = column_i < SizeWidth'(count_q[bank]);
    end
  end

  assign column_valid_o = stored[scan_bank_i];

  // fetch commands and cancels
  assign fetch_accept = fetch_valid_q && fetch_ready_i;
  assign output_free = !fetch_valid_q || fetch_ready_i;

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      presented[bank] = fetch_valid_q && fetch_q.bank == bank[0];
      stale_cancel[bank] = fetch_accept && presented[bank] && stale_q[bank];
      cancel[bank] = abandon[bank] || stale_cancel[bank];
      candidate[bank] = pending_q[bank] && !cancel[bank] && !frame_start_i;
    end
  end

  // rows go out in order, and a bank held back by its own cancel also holds back the other
  always_comb begin
    if (&pending_q) begin
      load_bank = older_bank_q;
    end else begin
      load_bank = pending_q[1];
    end
    load = output_free && candidate[load_bank];
  end

  // words are stored only while the bank is filled by an accepted command
  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      write[bank] = data_valid_q && data_q.bank == bank[0] && state_q[bank] == BankFill &&
          taken_q[bank] && incomplete[bank] && !handover[bank] && !frame_start_i;
    end
  end

  // bank state
  // a bank is incomplete while its count is below BPR, kept as a flag so that no compare of the
  // count stands in front of the writes, and the older row is the one released less recently
  always_comb begin
    state_d      = state_q;
    count_d      = count_q;
    base_d       = base_q;
    pending_d    = pending_q;
    taken_d      = taken_q;
    stale_d      = stale_q;
    incomplete_d = incomplete_q;
    older_bank_d = older_bank_q;

    for (int bank = 0; bank < RowBanks; bank++) begin
      if (stale_cancel[bank]) begin
        stale_d[bank] = 1'b0;
      end
      if (abandon[bank] && presented[bank] && !fetch_ready_i) begin
        stale_d[bank] = 1'b1;
      end

      if (fetch_accept && presented[bank] && !stale_q[bank]) begin
        taken_d[bank] = 1'b1;
      end
      if (load && load_bank == bank[0]) begin
        pending_d[bank] = 1'b0;
      end
      if (write[bank]) begin
        count_d[bank] = data_count_q;
        incomplete_d[bank] = count_q[bank] != last_word_q;
      end

      if (frame_start_i) begin
        if (enable_i && (bank == 0 || second_row_i)) begin
          state_d[bank]   = BankFill;
          pending_d[bank] = 1'b1;
        end else begin
          state_d[bank]   = BankFree;
          pending_d[bank] = 1'b0;
        end
        count_d[bank] = '0;
        base_d[bank] = bank == 0 ? '0 : RowStep;
        taken_d[bank] = 1'b0;
        incomplete_d[bank] = frame_blocks != '0;
        older_bank_d = 1'b0;
      end else if (handover[bank]) begin
        state_d[bank] = BankScan;
        if (abandon[bank]) begin
          pending_d[bank] = 1'b0;
        end
      end else if (release_bank[bank]) begin
        state_d[bank]   = release_fetch_i ? BankFill : BankFree;
        pending_d[bank] = release_fetch_i;
        count_d[bank]   = '0;
        base_d[bank]    = next_base_q[bank];
        taken_d[bank]   = 1'b0;
        incomplete_d[bank] = blocks_q != '0;
        older_bank_d = !bank[0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= {RowBanks{BankFree}};
      count_q      <= '0;
      base_q       <= '0;
      pending_q    <= '0;
      taken_q      <= '0;
      stale_q      <= '0;
      incomplete_q <= '0;
      older_bank_q <= 1'b0;
      blocks_q     <= '0;
      last_word_q  <= '1;
    end else begin
      state_q      <= state_d;
      count_q      <= count_d;
      base_q       <= base_d;
      pending_q    <= pending_d;
      taken_q      <= taken_d;
      stale_q      <= stale_d;
      incomplete_q <= incomplete_d;
      older_bank_q <= older_bank_d;
      if (frame_start_i) begin
        blocks_q    <= frame_blocks;
        last_word_q <= frame_blocks - word_count_t'(1);
      end
    end
  end

  // base of the next row of each bank, formed a clock ahead from the registered base
  // a bank's base is stable in the clock before its release, because a release follows a line
  // with beats and so never comes in the clock after a frame start or after another release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_base_q <= '0;
    end else begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        next_base_q[bank] <= base_q[bank] + PairStep;
      end
    end
  end

  // fetch port registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_q       <= '0;
      cancel_q      <= '0;
      underrun_q    <= 1'b0;
    end else begin
      if (load) begin
        fetch_valid_q <= 1'b1;
        fetch_q.bank  <= load_bank;
        fetch_q.base  <= base_q[load_bank];
        fetch_q.count <= blocks_q;
      end else if (fetch_accept) begin
        fetch_valid_q <= 1'b0;
      end
      cancel_q   <= cancel;
      underrun_q <= handover_i && incomplete[scan_bank_i];
    end
  end

  assign fetch_valid_o = fetch_valid_q;
  assign fetch_o       = fetch_q;
  assign cancel_o      = cancel_q;
  assign underrun_o    = underrun_q;

  // banks
  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_bank
    cache_addr_t address;

    assign address = write[bank] ? cache_addr_t'(data_q.word) : cache_addr_t'(column_i);

    gfbc_ram_sp #(
        .Depth(Pitch),
        .Width(WordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (write[bank] || read[bank]),
        .write_i(write[bank]),
        .addr_i (address),
        .wdata_i(data_q.data),
        .wmask_i({WordWidth{1'b1}}),
        .rdata_o(bank_rdata[bank])
    );
  end

  // read word, one bank select for every slice
  for (genvar slice = 0; slice < WordSlices; slice++) begin : gen_word
    localparam int unsigned Low = slice * WordSliceWidth;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q[slice] <= 1'b0;
      end else begin
        read_bank_q[slice] <= scan_bank_i;
      end
    end

    assign word_o[Low+:WordSliceWidth] = bank_rdata[read_bank_q[slice]][Low+:WordSliceWidth];
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_bank_checks
    WriteByFillSide :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write[bank] |-> state_q[bank] == BankFill && !read[bank]);
    ReadByScanSide :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read[bank] |-> state_q[bank] == BankScan || handover[bank]);
    WordsInOrder :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write[bank] |-> data_q.word == count_q[bank]);
    CountInRow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[bank] <= blocks_q);
    HandoverOfFilledBank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        handover[bank] |-> state_q[bank] == BankFill);
    ReleaseOfScannedBank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_bank[bank] |-> state_q[bank] == BankScan);
    AcceptForFilledBank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fetch_accept && presented[bank] && !stale_q[bank] && !frame_start_i && !handover[bank]
        |-> state_q[bank] == BankFill && !taken_q[bank]);
    NoCommandBesideCancel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load && load_bank == bank[0] |-> !cancel[bank]);
    StaleOnlyPresented :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stale_q[bank] |-> presented[bank]);
    PendingOnlyWhileFilling :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_q[bank] |-> state_q[bank] == BankFill);
    NextBaseOnRelease :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_bank[bank] |-> next_base_q[bank] == base_q[bank] + PairStep);
    CountAfterWrite :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write[bank] |-> data_count_q == count_q[bank] + word_count_t'(1));
    IncompleteFlag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        incomplete_q[bank] == (count_q[bank] < blocks_q));
    TakenOnlyWhileNotFree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        taken_q[bank] |-> state_q[bank] != BankFree);
  end

  logic fetch_stall;
  assign fetch_stall = fetch_valid_o && !fetch_ready_i;

  CommandHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_stall |=> fetch_valid_o);
  CommandUnchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_stall |=> $stable(fetch_o));
  CommandCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid_o |-> fetch_o.count != '0);
  ReadInRow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> 32'(column_i) < Pitch);
  OlderBankByBase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) older_bank_q == (base_q[1] < base_q[0]));
  LastWordOfRow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_word_q == blocks_q - word_count_t'(1));
  ReadBankCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_bank_q == {WordSlices{read_bank_q[0]}});

  // one command per row
  logic [RowBanks-1:0] requested_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= '0;
    end else begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        if (frame_start_i || release_bank[bank]) begin
          requested_q[bank] <= 1'b0;
        end else if (load && load_bank == bank[0]) begin
          requested_q[bank] <= 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_row_checks
    CommandOncePerRow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load && load_bank == bank[0] |-> !requested_q[bank]);
    ReadOfStoredWord :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read[bank] |-> column_i < SizeWidth'(count_q[bank]));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
