module gfbc_arbiter
  import gfbc_pkg::*;
#(
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault,
    parameter type mem_req_t = gfbc_mem_req_t,
    parameter type mem_rsp_t = gfbc_mem_rsp_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       write_valid_i,
    input  write_t                     write_i,
    output logic                       overrun_o,
    input  logic                       fetch_valid_i,
    output logic                       fetch_ready_o,
    input  fetch_cmd_t                 fetch_i,
    input  logic        [RowBanks-1:0] cancel_i,
    output logic                       data_valid_o,
    output fetch_data_t                data_o,
    output mem_req_t                   mem_req_o,
    input  mem_rsp_t                   mem_rsp_i
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned FifoDepth = Cfg.write_fifo_depth;
  localparam int unsigned CountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned TrackStages = 2;

  // copies of the write data load, one for every slice of the word
  localparam int unsigned WordSlices = 4;
  localparam int unsigned WordSliceWidth = WordWidth / WordSlices;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BlockCoordWidth-1:0] word_index_t;

  typedef struct packed {
    logic active;
    mem_addr_t addr;
    word_index_t word;
    word_index_t remaining;
  } fetch_slot_t;

  typedef struct packed {
    logic valid;
    logic bank;
    word_index_t word;
    logic dropped;
  } read_record_t;

  logic request_valid_q;
  logic request_write_q;
  logic port_valid_q;
  logic port_write_q;
  mem_addr_t request_addr_q;
  word_t request_wdata_q;
  logic [WordSlices-1:0] wdata_idle_q;
  logic [WordSlices-1:0] wdata_load;
  logic read_bank_q;
  word_index_t read_word_q;
  logic read_dropped_q;

  logic request_taken;
  logic request_free;
  logic read_taken;
  logic read_ready;
  logic next_valid;
  logic next_write;

  logic fifo_push;
  logic fifo_pop;
  // a push into a full fifo is checked inside the fifo
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fifo_empty;
  write_t fifo_head;
  count_t fifo_count;
  count_t pending_writes;
  logic writes_full;
  logic write_accept;
  logic write_waiting;

  fetch_slot_t [RowBanks-1:0] slot_q;
  fetch_slot_t [RowBanks-1:0] slot_d;
  fetch_slot_t [RowBanks-1:0] slot;
  logic [RowBanks-1:0] advance_q;
  logic [RowBanks-1:0] advance_d;
  logic [RowBanks-1:0] last_read_q;
  logic [RowBanks-1:0] issue_now;
  logic [RowBanks-1:0] issuable;
  logic first_bank_q;
  logic first_bank_d;
  logic issue_bank;
  logic read_load;
  logic fetch_open_q;
  logic fetch_accept;

  read_record_t [TrackStages-1:0] track_q;
  read_record_t [TrackStages-1:0] track_d;
  logic return_live;
  logic data_valid_q;
  fetch_data_t data_q;
  logic overrun_q;

  // port handshake
  assign request_taken = request_valid_q && mem_rsp_i.ready;
  assign request_free = !request_valid_q || mem_rsp_i.ready;
  assign read_taken = request_taken && !request_write_q;

  // write fifo, the presented write counted against the depth
  assign pending_writes = fifo_count + count_t'(request_valid_q && request_write_q);
  assign writes_full = pending_writes == count_t'(FifoDepth);
  assign write_accept = write_valid_i && !writes_full;
  assign write_waiting = !fifo_empty || write_accept;

  // every accepted word is pushed, and one that finds the fifo empty and the request register
  // free passes through in the same clock, so ready never reaches the storage enables
  assign fifo_push = write_accept;
  assign fifo_pop = write_waiting && request_free;

  gfbc_fifo #(
      .data_t(write_t),
      .Depth (FifoDepth)
  ) u_write_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (fifo_push),
      .data_i (write_i),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (fifo_head),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      overrun_q <= 1'b0;
    end else begin
      overrun_q <= write_valid_i && writes_full;
    end
  end

  assign overrun_o = overrun_q;

  // fetch slots
  // a read loaded into the request register advances its slot one clock later through
  // advance_q, so ready reaches two flops here instead of every slot field, and every decision
  // reads the view below, which is the slot as if it had advanced at once
  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      slot[bank] = slot_q[bank];
      if (advance_q[bank]) begin
        slot[bank].addr = slot_q[bank].addr + mem_addr_t'(1);
        slot[bank].word = slot_q[bank].word + word_index_t'(1);
        slot[bank].remaining = slot_q[bank].remaining - word_index_t'(1);
        if (last_read_q[bank]) begin
          slot[bank].active = 1'b0;
        end
      end
      issuable[bank] = slot[bank].active && !cancel_i[bank];
    end
  end

  assign issue_bank = issuable[1] && (!issuable[0] || first_bank_q);
  assign read_ready = fifo_empty && !write_valid_i && |issuable;
  assign read_load  = request_free && read_ready;

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      issue_now[bank] = read_ready && issue_bank == 1'(bank);
      advance_d[bank] = request_free && issue_now[bank];
    end
  end

  // command port, closed in reset and in the first clock after it
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fetch_open_q <= 1'b0;
    end else begin
      fetch_open_q <= 1'b1;
    end
  end

  assign fetch_ready_o = fetch_open_q && (!slot[fetch_i.bank].active || cancel_i[fetch_i.bank]);
  assign fetch_accept  = fetch_valid_i && fetch_ready_o;

  // a slot that issues in this clock is neither cancelled nor given a command in it
  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      slot_d[bank] = slot[bank];
      if (cancel_i[bank]) begin
        slot_d[bank].active = 1'b0;
      end
      if (fetch_accept && fetch_i.bank == 1'(bank)) begin
        slot_d[bank].active = fetch_i.count != '0;
        slot_d[bank].addr = fetch_i.base;
        slot_d[bank].word = '0;
        slot_d[bank].remaining = fetch_i.count;
      end
    end
  end

  // older command issues first
  // the other slot is taken before a read of this clock, which differs only when that read is
  // its last one, and then the flag is not read before the next command rewrites it
  always_comb begin
    first_bank_d = first_bank_q;
    if (fetch_accept) begin
      first_bank_d = slot_d[!fetch_i.bank].active ? !fetch_i.bank : fetch_i.bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      last_read_q <= '0;
      first_bank_q <= 1'b0;
    end else begin
      slot_q <= slot_d;
      for (int bank = 0; bank < RowBanks; bank++) begin
        last_read_q[bank] <= slot_d[bank].remaining == word_index_t'(1);
      end
      first_bank_q <= first_bank_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      advance_q <= '0;
    end else begin
      advance_q <= advance_d;
    end
  end

  // request register
  // the next request is chosen without ready, which then only selects between it and the
  // request held
  assign next_valid = write_waiting || read_ready;
  assign next_write = write_waiting || (!read_ready && request_write_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_write_q <= 1'b0;
    end else if (request_free) begin
      request_valid_q <= next_valid;
      request_write_q <= next_write;
    end
  end

  // port copies of valid and write
  // rst_ni clears these directly to withdraw the request in the clock it falls, and they stay
  // clear until the reset stage releases, and a held request is taken from the copies above, so
  // the port flops drive nothing but the port, not even their own hold
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      port_write_q <= 1'b0;
    end else if (!rst_n) begin
      port_valid_q <= 1'b0;
      port_write_q <= 1'b0;
    end else begin
      port_valid_q <= request_free ? next_valid : request_valid_q;
      port_write_q <= request_free ? next_write : request_write_q;
    end
  end

  // request address and read record
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      request_addr_q <= '0;
      read_bank_q <= 1'b0;
      read_word_q <= '0;
      read_dropped_q <= 1'b0;
    end else if (request_free) begin
      if (write_waiting) begin
        request_addr_q <= fifo_head.addr;
      end else if (read_ready) begin
        request_addr_q <= slot[issue_bank].addr;
        read_bank_q <= issue_bank;
        read_word_q <= slot[issue_bank].word;
        read_dropped_q <= 1'b0;
      end
    end else if (!request_write_q && cancel_i[read_bank_q]) begin
      read_dropped_q <= 1'b1;
    end
  end

  // write data
  // each slice loads under its own copy of the pop and of the idle flag to keep the late ready
  // input within a few gates of the enables
  for (genvar slice = 0; slice < WordSlices; slice++) begin : gen_wdata
    localparam int unsigned Low = slice * WordSliceWidth;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        wdata_idle_q[slice] <= 1'b1;
      end else if (request_free) begin
        wdata_idle_q[slice] <= !next_valid;
      end
    end

    assign wdata_load[slice] = write_waiting && (wdata_idle_q[slice] || mem_rsp_i.ready);

    always_ff @(posedge clk_i) begin
      if (wdata_load[slice]) begin
        request_wdata_q[Low+:WordSliceWidth] <= fifo_head.data[Low+:WordSliceWidth];
      end
    end
  end

  always_comb begin
    mem_req_o = '0;
    mem_req_o.valid = port_valid_q;
    mem_req_o.write = port_write_q;
    mem_req_o.addr = request_addr_q;
    mem_req_o.wdata = request_wdata_q;
  end

  // read tracking
  always_comb begin
    track_d[0].valid = read_taken;
    track_d[0].bank = read_bank_q;
    track_d[0].word = read_word_q;
    track_d[0].dropped = read_dropped_q || cancel_i[read_bank_q];
    track_d[1] = track_q[0];
    track_d[1].dropped = track_q[0].dropped || cancel_i[track_q[0].bank];
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= '0;
    end else begin
      track_q <= track_d;
    end
  end

  // read data
  // a cancel also masks the word leaving in its own clock
  assign return_live = mem_rsp_i.rvalid && track_q[1].valid && !track_q[1].dropped &&
      !cancel_i[track_q[1].bank];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= return_live;
    end
  end

  // no load enable, which keeps rvalid on a single flop
  always_ff @(posedge clk_i) begin
    data_q.bank <= track_q[1].bank;
    data_q.word <= track_q[1].word;
    data_q.data <= mem_rsp_i.rdata;
  end

  assign data_valid_o = data_valid_q && !cancel_i[data_q.bank];
  assign data_o = data_q;

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  RequestHeldUntilTaken :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    mem_req_o.valid && !mem_rsp_i.ready |=> mem_req_o.valid && $stable(
      mem_req_o
  ));

  ReadOnlyBehindWrites :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    mem_req_o.valid && !mem_req_o.write &&
      !$past(
      mem_req_o.valid && !mem_req_o.write && !mem_rsp_i.ready
  ) |-> fifo_empty);

  PendingWithinDepth :
  assert property (@(posedge clk_i) disable iff (!rst_n) pending_writes <= count_t'(FifoDepth));

  ReadDataWithRecord :
  assert property (@(posedge clk_i) disable iff (!rst_n) track_q[1].valid |-> mem_rsp_i.rvalid);

  FetchOnFreeSlot :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    fetch_accept |-> !slot[fetch_i.bank].active || cancel_i[fetch_i.bank]);

  NoReadFromCancelledBank :
  assert property (@(posedge clk_i) disable iff (!rst_n) read_load |-> !cancel_i[issue_bank]);

  PortCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    mem_req_o.valid == request_valid_q && mem_req_o.write == request_write_q);

  AdvanceOneBank :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(&advance_q));

  RequestIdleInReset :
  assert property (@(posedge clk_i) !rst_ni || !rst_n |-> !mem_req_o.valid);

  WdataCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    wdata_idle_q == {WordSlices{!request_valid_q}} && wdata_load == {WordSlices{fifo_pop}});

  FetchClosedAfterReset :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$past(rst_n) |-> !fetch_ready_o);

  // port kept busy while work waits
  NoIdleWhileWritesWait :
  assert property (@(posedge clk_i) disable iff (!rst_n) pending_writes != '0 |-> request_valid_q);

  NoIdleWhileReadsDue :
  assert property (@(posedge clk_i) disable iff (!rst_n) |issuable |=> request_valid_q);

  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_slot_checks
    ActiveSlotHasReads :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      slot[bank].active |-> slot[bank].remaining != '0);
    LastReadFlag :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      last_read_q[bank] == (slot_q[bank].remaining == word_index_t'(1)));
    AdvanceOnlyActive :
    assert property (@(posedge clk_i) disable iff (!rst_n) advance_q[bank] |-> slot_q[bank].active);
  end

  // reference of the drop rule, from the port view of each read
  typedef struct packed {
    logic valid;
    logic bank;
    word_index_t word;
    logic cancelled;
    word_t data;
  } drop_record_t;

  logic read_presented;
  logic read_held_q;
  drop_record_t presented_read;
  logic presented_cancelled_q;
  drop_record_t [TrackStages:0] drop_stage_q;
  drop_record_t [TrackStages:0] drop_stage;
  logic data_expected;

  assign read_presented = mem_req_o.valid && !mem_req_o.write;

  always_comb begin
    presented_read = '0;
    if (read_presented) begin
      presented_read.valid = 1'b1;
      presented_read.bank = read_bank_q;
      presented_read.word = read_word_q;
      presented_read.cancelled = read_held_q && presented_cancelled_q;
      presented_read.cancelled = presented_read.cancelled || cancel_i[read_bank_q];
    end

    for (int stage = 0; stage <= TrackStages; stage++) begin
      drop_stage[stage] = drop_stage_q[stage];
      drop_stage[stage].cancelled = drop_stage_q[stage].cancelled ||
          cancel_i[drop_stage_q[stage].bank];
    end
    drop_stage[TrackStages-1].data = mem_rsp_i.rdata;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_held_q <= 1'b0;
      presented_cancelled_q <= 1'b0;
      drop_stage_q <= '0;
    end else begin
      read_held_q <= read_presented && !mem_rsp_i.ready;
      presented_cancelled_q <= presented_read.cancelled;
      drop_stage_q[0] <= read_taken ? presented_read : '0;
      for (int stage = 1; stage <= TrackStages; stage++) begin
        drop_stage_q[stage] <= drop_stage[stage-1];
      end
    end
  end

  assign data_expected = drop_stage[TrackStages].valid && !drop_stage[TrackStages].cancelled;

  DataOnlyForReadsNotCancelled :
  assert property (@(posedge clk_i) disable iff (!rst_n) data_valid_o == data_expected);

  DataTaggedWithItsRead :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    data_valid_o |-> data_o.bank == drop_stage_q[TrackStages].bank &&
      data_o.word == drop_stage_q[TrackStages].word &&
      data_o.data == drop_stage_q[TrackStages].data);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
