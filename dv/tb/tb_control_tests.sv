module tb_control_tests
  import gfbc_pkg::*;
  import tb_pkg::*;
();

  localparam logic [ApbAddrWidth-1:0] Unmapped[5] = '{12'h03C, 12'h040, 12'h100, 12'h7FC, 12'hFFC};
  localparam logic [ApbAddrWidth-1:0] Counters[4] = '{
      RegInputFrames,
      RegScanFrames,
      RegUnderruns,
      RegOverruns
  };

  typedef struct {
    logic [ApbAddrWidth-1:0] address;
    logic [ApbDataWidth-1:0] mask;
  } register_t;

  task automatic clocks(int unsigned count);
    repeat (count) @(posedge tb_gfbc.clk);
  endtask

  function automatic logic [ApbDataWidth-1:0] frame_size(int unsigned width, int unsigned height);
    return {4'b0, 12'(height), 4'b0, 12'(width)};
  endfunction

  function automatic logic [ApbDataWidth-1:0] clamped_size(int unsigned width, int unsigned height);
    return frame_size(tb_gfbc.clamp(width, tb_gfbc.MAX_WIDTH),
                      tb_gfbc.clamp(height, tb_gfbc.MAX_HEIGHT));
  endfunction

  // The enable flag of the testbench drops one clock after the write, because irq_o may still be
  // high in the clock in which the write ends.
  task automatic write_irq_enable(logic [ApbDataWidth-1:0] value);
    if (value[StatusEvents-1:0] != 0) tb_gfbc.irq_enabled = 1;
    tb_gfbc.u_apb.write(RegIrqEnable, value);
    clocks(1);
    tb_gfbc.irq_enabled = value[StatusEvents-1:0] != 0;
  endtask

  task automatic check_irq(logic expected, string context_name);
    clocks(1);
    if (tb_gfbc.irq !== expected)
      fail($sformatf("irq_o %b, expected %b, %s", tb_gfbc.irq, expected, context_name));
  endtask

  task automatic input_vsync_at(int unsigned delay);
    tb_gfbc.u_video.idle(delay);
    tb_gfbc.u_video.vsync_pulse();
  endtask

  task automatic scan_vsync_at(int unsigned delay);
    tb_gfbc.u_scan.idle(delay);
    tb_gfbc.u_scan.vsync_pulse();
  endtask

  task automatic vsync_at(bit scan_side, int unsigned delay);
    if (scan_side) scan_vsync_at(delay);
    else input_vsync_at(delay);
  endtask

  function automatic void count_vsync(bit scan_side);
    if (scan_side) tb_gfbc.control_scan_vsync();
    else tb_gfbc.control_input_vsync();
  endfunction

  // offsets, reset values and field masks of the C register header, after a reset of its own
  task automatic header_registers(string path);
    int fd;
    int registers;
    string kind;
    string name;
    logic [ApbAddrWidth-1:0] offset;
    logic [ApbDataWidth-1:0] reset_value;
    logic [ApbDataWidth-1:0] writable;
    logic [ApbDataWidth-1:0] status;
    stage = "register header";
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    tb_gfbc.apply_reset(4);
    registers = 0;
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "reg") begin
        if ($fscanf(fd, "%h %h %h %s", offset, reset_value, writable, name) != 4)
          fail($sformatf("bad register line in %s", path));
        registers++;
        tb_gfbc.u_apb.read(offset, status);
        if (status !== reset_value)
          fail($sformatf(
               "%s at %03h reads %08h, the header gives %08h after reset",
               name,
               offset,
               status,
               reset_value
               ));
        if (writable != 0) begin
          if (offset == RegIrqEnable) tb_gfbc.irq_enabled = 1;
          tb_gfbc.u_apb.write(offset, 32'hffff_ffff);
          tb_gfbc.u_apb.read_check(offset, writable);
          tb_gfbc.u_apb.write(offset, reset_value);
          tb_gfbc.u_apb.read_check(offset, reset_value);
          clocks(1);
          tb_gfbc.irq_enabled = 0;
        end
      end else begin
        if ($fscanf(fd, "%h", writable) != 1) fail($sformatf("bad line in %s", path));
        vsync_at(kind == "scan_vsync", 0);
        count_vsync(kind == "scan_vsync");
        clocks(2);
        tb_gfbc.u_apb.read(RegStatus, status);
        if ((status & 32'h1f) !== writable)
          fail($sformatf("STATUS %08h after one %s, the header gives %08h", status, kind, writable
               ));
        tb_gfbc.u_apb.write(RegStatus, writable);
      end
    end
    $fclose(fd);
    if (registers < 15) fail($sformatf("%s lists %0d registers", path, registers));
    $display("register header: %0d registers match", registers);
  endtask

  // register access rules, run with the block idle after reset
  task automatic registers_at_start();
    register_t writable[6];
    register_t read_only[7];
    logic [ApbDataWidth-1:0] data;
    logic [ApbDataWidth-1:0] patterns[4];
    logic [ApbDataWidth-1:0] maximum;
    stage = "register access";
    maximum = frame_size(tb_gfbc.MAX_WIDTH, tb_gfbc.MAX_HEIGHT);
    patterns = '{32'hffff_ffff, 32'h0000_0000, 32'ha5a5_a5a5, 32'h5a5a_5a5a};
    writable = '{
        '{RegCtrl, 32'h0000_0003},
        '{RegWindowX, 32'h03ff_03ff},
        '{RegWindowY, 32'h03ff_03ff},
        '{RegFill, 32'h00ff_ffff},
        '{RegIrqEnable, 32'h0000_001f},
        '{RegCommit, 32'h0000_0000}
    };
    read_only = '{
        '{RegId, 32'hffff_ffff},
        '{RegConfig, 32'hffff_ffff},
        '{RegMaxSize, 32'hffff_ffff},
        '{RegInputFrames, 32'hffff_ffff},
        '{RegScanFrames, 32'hffff_ffff},
        '{RegUnderruns, 32'hffff_ffff},
        '{RegOverruns, 32'hffff_ffff}
    };

    // address bits 1:0 are ignored
    for (int unsigned low = 1; low < 4; low++) tb_gfbc.u_apb.read_check(RegId | low, BlockId);

    // read-write fields and reserved bits, COMMIT last because it reads as zero
    for (int index = 0; index < 5; index++) begin
      foreach (patterns[pattern]) begin
        if (writable[index].address == RegIrqEnable) write_irq_enable(patterns[pattern]);
        else tb_gfbc.u_apb.write(writable[index].address, patterns[pattern]);
        tb_gfbc.u_apb.read_check(writable[index].address, patterns[pattern] & writable[index].mask);
      end
    end
    tb_gfbc.u_apb.write(RegCtrl | 12'h3, 32'h2);
    tb_gfbc.u_apb.read_check(RegCtrl, 32'h2);

    // FRAME_SIZE clamps each field to 1 to its maximum
    tb_gfbc.u_apb.write(RegFrameSize, 32'hffff_ffff);
    tb_gfbc.u_apb.read_check(RegFrameSize, maximum);
    tb_gfbc.u_apb.write(RegFrameSize, 32'h0000_0000);
    tb_gfbc.u_apb.read_check(RegFrameSize, frame_size(1, 1));
    tb_gfbc.u_apb.write(RegFrameSize, frame_size(tb_gfbc.MAX_WIDTH + 1, tb_gfbc.MAX_HEIGHT + 1));
    tb_gfbc.u_apb.read_check(RegFrameSize, maximum);
    tb_gfbc.u_apb.write(RegFrameSize, frame_size(tb_gfbc.MAX_WIDTH, tb_gfbc.MAX_HEIGHT));
    tb_gfbc.u_apb.read_check(RegFrameSize, maximum);
    tb_gfbc.u_apb.write(RegFrameSize, 32'hf003_f005);
    tb_gfbc.u_apb.read_check(RegFrameSize, clamped_size(5, 3));
    tb_gfbc.u_apb.write(RegFrameSize, frame_size(tb_gfbc.MAX_WIDTH - 1, 0));
    tb_gfbc.u_apb.read_check(RegFrameSize, frame_size(tb_gfbc.MAX_WIDTH - 1, 1));
    tb_gfbc.u_apb.write(RegCommit, 32'hffff_fffc);
    tb_gfbc.u_apb.read_check(RegCommit, 32'h0);
    tb_gfbc.u_apb.read_check(RegStatus, 32'h0, 32'h0000_0700);

    // read-only registers refuse writes and keep their value
    foreach (read_only[index]) begin
      logic [ApbDataWidth-1:0] previous;
      tb_gfbc.u_apb.read(read_only[index].address, previous);
      tb_gfbc.u_apb.write(read_only[index].address, ~previous, 1);
      tb_gfbc.u_apb.read_check(read_only[index].address, previous);
    end

    // unlisted offsets
    foreach (Unmapped[index]) begin
      tb_gfbc.u_apb.write(Unmapped[index], 32'hffff_ffff, 1);
      tb_gfbc.u_apb.read(Unmapped[index], data, 1);
      if (data !== 32'h0) fail($sformatf("offset %03h reads %08h", Unmapped[index], data));
    end

    // pending copies back to their reset values, none of it committed
    tb_gfbc.u_apb.write(RegCtrl, 32'h0);
    tb_gfbc.u_apb.write(RegFrameSize, maximum);
    tb_gfbc.u_apb.write(RegWindowX, 32'h03ff_0000);
    tb_gfbc.u_apb.write(RegWindowY, 32'h03ff_0000);
    tb_gfbc.u_apb.write(RegFill, 32'h0);
    write_irq_enable(32'h0);
    tb_gfbc.check_status_flags(1, 1);

    // a linked commit, then both bits, which act as COMMIT_NOW
    tb_gfbc.u_apb.write(RegCommit, 32'h1);
    tb_gfbc.control_commit(0);
    tb_gfbc.check_status_flags(1, 1);
    tb_gfbc.u_apb.write(RegCommit, 32'h3);
    tb_gfbc.control_commit(1);
    tb_gfbc.check_status_flags(1, 1);

    status_meets_vsync(0);
    status_meets_vsync(1);
    counter_meets_vsync(0);
    counter_meets_vsync(1);
    frame_interrupt(0);
    frame_interrupt(1);
    tb_gfbc.u_apb.write(RegStatus, 32'h0000_001f);
  endtask

  // A VSYNC in the setup clock of a W1C write sets the bit before the clear, one in the access
  // clock meets the clear, and one in the clock after sets it again.
  task automatic status_meets_vsync(bit scan_side);
    int unsigned bit_index;
    logic [ApbDataWidth-1:0] status;
    bit_index = scan_side ? StatusScanFrame : StatusInputFrame;
    stage = $sformatf("STATUS bit %0d cleared in the clock of its VSYNC", bit_index);
    for (int offset = 0; offset < 3; offset++) begin
      tb_gfbc.u_apb.write(RegStatus, 32'h1 << bit_index);
      tb_gfbc.u_apb.read_check(RegStatus, 32'h0, 32'h1 << bit_index);
      fork
        tb_gfbc.u_apb.write(RegStatus, 32'h1 << bit_index);
        vsync_at(scan_side, offset);
      join
      count_vsync(scan_side);
      clocks(2);
      tb_gfbc.u_apb.read(RegStatus, status);
      if (status[bit_index] !== (offset != 0))
        fail($sformatf(
             "STATUS %08h: VSYNC %0d clocks after the setup phase of a clear of bit %0d",
             status,
             offset,
             bit_index
             ));
    end
  endtask

  // a counter read in the clock of its increment returns the value before it
  task automatic counter_meets_vsync(bit scan_side);
    logic [ApbAddrWidth-1:0] address;
    logic [ApbDataWidth-1:0] previous;
    logic [ApbDataWidth-1:0] data;
    address = scan_side ? RegScanFrames : RegInputFrames;
    stage   = $sformatf("counter %03h read in the clock of its increment", address);
    for (int offset = 0; offset < 3; offset++) begin
      tb_gfbc.u_apb.read(address, previous);
      fork
        tb_gfbc.u_apb.read(address, data);
        vsync_at(scan_side, offset);
      join
      count_vsync(scan_side);
      if (data !== previous + (offset == 0 ? 1 : 0))
        fail($sformatf(
             "counter %03h read %0d with a VSYNC %0d clocks after the setup phase, before %0d",
             address,
             data,
             offset,
             previous
             ));
      clocks(2);
      tb_gfbc.u_apb.read_check(address, previous + 1);
    end
  endtask

  // interrupt of a frame bit raised by its VSYNC, masked by IRQ_EN and cleared by W1C
  task automatic frame_interrupt(bit scan_side);
    int unsigned bit_index;
    bit_index = scan_side ? StatusScanFrame : StatusInputFrame;
    stage = $sformatf("interrupt of STATUS bit %0d", bit_index);
    tb_gfbc.u_apb.write(RegStatus, 32'h0000_001f);
    write_irq_enable(32'h1 << bit_index);
    check_irq(1'b0, "frame bits clear");
    vsync_at(scan_side, 0);
    count_vsync(scan_side);
    check_irq(1'b1, "after a VSYNC with its enable set");
    write_irq_enable(32'h1f & ~(32'h1 << bit_index));
    check_irq(1'b0, "frame bit masked");
    write_irq_enable(32'h1 << bit_index);
    check_irq(1'b1, "frame bit enabled again");
    tb_gfbc.u_apb.write(RegStatus, 32'h1 << bit_index);
    check_irq(1'b0, "frame bit cleared");
    write_irq_enable(32'h0);
  endtask

  // every event bit is set by the frames of the case, then masked, raised and cleared in turn
  task automatic registers_at_end();
    logic [ApbDataWidth-1:0] status;
    logic [ApbDataWidth-1:0] expected;
    stage = "status bits and interrupts after the frames";
    tb_gfbc.u_apb.read(RegStatus, status);
    if (status[StatusEvents-1:0] !== 5'h1f && status[StatusEvents-1:0] !== 5'h17)
      fail($sformatf("STATUS %08h: the frames of the case did not set every event bit", status));

    // the end checks cleared IN_FRAME, so a VSYNC sets it again
    input_vsync_at(0);
    tb_gfbc.control_input_vsync();
    clocks(2);
    expected = {21'b0, tb_gfbc.linked, tb_gfbc.scan_armed, tb_gfbc.input_armed, 8'h1f};
    tb_gfbc.u_apb.read_check(RegStatus, expected);

    // W1C of the read-only bits has no effect
    tb_gfbc.u_apb.write(RegStatus, 32'hffff_ffe0);
    tb_gfbc.u_apb.read_check(RegStatus, expected);

    for (int unsigned bit_index = 0; bit_index < StatusEvents; bit_index++) begin
      write_irq_enable((32'h1 << bit_index) - 1);
      check_irq(1'b0, $sformatf("bits %0d to 4 set and masked", bit_index));
      write_irq_enable(32'h1 << bit_index);
      check_irq(1'b1, $sformatf("bit %0d set and enabled", bit_index));
      tb_gfbc.u_apb.write(RegStatus, 32'h1 << bit_index);
      check_irq(1'b0, $sformatf("bit %0d cleared", bit_index));
      expected[bit_index] = 1'b0;
      tb_gfbc.u_apb.read_check(RegStatus, expected);
    end
    write_irq_enable(32'h0);

    // counters refuse writes and keep their value
    foreach (Counters[index]) begin
      logic [ApbDataWidth-1:0] previous;
      tb_gfbc.u_apb.read(Counters[index], previous);
      tb_gfbc.u_apb.write(Counters[index], 32'h0, 1);
      tb_gfbc.u_apb.read_check(Counters[index], previous);
    end
  endtask

  // ready withheld from the first beat of an active line
  task automatic stall_input(int unsigned line, int unsigned count);
    while (!(tb_gfbc.u_video.busy && tb_gfbc.u_video.active_line == line && tb_gfbc.vid_de))
      clocks(1);
    $display("ready withheld for %0d clocks from input line %0d, write latency not checked", count,
             line);
    tb_gfbc.u_writes.check_latency = 0;
    tb_gfbc.u_memory.force_low = 1;
    clocks(count);
    tb_gfbc.u_memory.force_low = 0;
  endtask

  // the stall must catch a read presented and hold it, so the read is taken after its row was
  // abandoned
  task automatic stall_scan(int unsigned line, int unsigned count);
    while (!(tb_gfbc.u_scan.busy && tb_gfbc.u_scan.active_line == line && tb_gfbc.scan_de))
      clocks(1);
    $display("ready withheld for %0d clocks from scan line %0d", count, line);
    tb_gfbc.u_memory.force_low = 1;
    clocks(count);
    if (!(tb_gfbc.mem_req.valid && !tb_gfbc.mem_req.write))
      fail($sformatf("no read presented at the end of the stall from scan line %0d", line));
    $display("read %05h held to the end of the stall", tb_gfbc.mem_req.addr);
    tb_gfbc.u_memory.force_low = 0;
  endtask

  // Row r is fetched from the end of line 2r - 3 and handed over at line 2r, so any row whose
  // fetch can overlap the stall may be late.
  function automatic void allow_late_rows(int unsigned frame, frame_timing_t timing,
                                          int unsigned line, int unsigned count);
    int unsigned last_line;
    int unsigned first_row;
    int unsigned last_row;
    last_line = line + div_up(count, line_clocks(timing)) + 2;
    first_row = line / 2;
    last_row  = last_line / 2 + 1;
    if (last_row >= div_up(tb_gfbc.scan_active.height, 2))
      last_row = div_up(tb_gfbc.scan_active.height, 2) - 1;
    tb_gfbc.u_scan_checker.allow_late_rows(frame, first_row, last_row);
  endfunction

  // Ready is withheld from "lead" clocks before the scan VSYNC of a frame while the input runs, so
  // the write FIFO fills and the rows handed over during the stall are late.
  task automatic stall_across_scan(int unsigned frame, int unsigned clocks_to_vsync,
                                   frame_timing_t previous);
    fork
      stall_scan_vsync(frame, clocks_to_vsync, previous);
    join_none
  endtask

  task automatic stall_scan_vsync(int unsigned frame, int unsigned clocks_to_vsync,
                                  frame_timing_t previous);
    longint unsigned lead;
    longint unsigned length;
    longint unsigned handovers;
    longint unsigned completed;
    int unsigned scan_frames;
    int unsigned video_frames;
    lead   = tb_gfbc.u_memory.scan_stall_lead;
    length = tb_gfbc.u_memory.stall_length;
    if (lead > clocks_to_vsync || length <= lead + tb_gfbc.u_writes.latency_bound)
      fail($sformatf(
           "a stall of %0d clocks from %0d before scan VSYNC %0d does not fit the timing",
           length,
           lead,
           frame
           ));
    clocks(clocks_to_vsync - lead);

    // rows of the frame before that are handed over from here on may be late
    if (frame > 0) begin
      int unsigned elapsed;
      int unsigned active_start;
      int unsigned line;
      int unsigned rows;
      elapsed = line_clocks(previous) * frame_lines(previous) - lead;
      active_start = (previous.v_sync + previous.v_back) * line_clocks(previous);
      line = (elapsed > active_start) ? (elapsed - active_start) / line_clocks(previous) : 0;
      rows = div_up(tb_gfbc.frame_scan_settings[frame-1].height, 2);
      if (line / 2 < rows) tb_gfbc.u_scan_checker.allow_late_rows(frame - 1, line / 2, rows - 1);
    end

    $display("ready withheld for %0d clocks from %0d clocks before scan VSYNC %0d", length, lead,
             frame);
    tb_gfbc.u_writes.check_latency = 0;
    handovers = tb_gfbc.u_block_checker.handovers;
    scan_frames = tb_gfbc.u_block_checker.scan_frame;
    completed = tb_gfbc.u_writes.blocks_completed;
    tb_gfbc.u_memory.force_low = 1;
    clocks(length - tb_gfbc.u_writes.latency_bound);
    completed = tb_gfbc.u_writes.blocks_completed - completed;
    clocks(tb_gfbc.u_writes.latency_bound);
    tb_gfbc.u_memory.force_low = 0;
    handovers = tb_gfbc.u_block_checker.handovers - handovers;
    scan_frames = tb_gfbc.u_block_checker.scan_frame - scan_frames;
    $display("stall over: %0d scan VSYNC, %0d row hand-overs, %0d blocks delivered into it",
             scan_frames, handovers, completed);

    // the words delivered while ready is low overflow the FIFO
    if (scan_frames == 0 || handovers < 2 || completed <= tb_gfbc.FIFO_DEPTH)
      fail("the stall must span a scan VSYNC and two row hand-overs and overflow the write FIFO");

    // latency is checked again from the first input VSYNC after the queued words are written
    clocks(tb_gfbc.u_writes.latency_bound + 2 * tb_gfbc.FIFO_DEPTH);
    video_frames = tb_gfbc.u_video.frames_started;
    while (tb_gfbc.u_video.frames_started == video_frames) clocks(1);
    tb_gfbc.u_writes.check_latency = 1;
    $display("write latency checked again from input frame %0d", video_frames);
  endtask

  // Reset for one clock right after read "count" of the scan frame is taken. The read data returns
  // in the last clock of reset, and the first clock after it has a scan VSYNC, an APB setup phase
  // and read data with no read taken.
  task automatic reset_after_read(int unsigned frame, int unsigned count);
    int unsigned reads;
    reads = 0;
    while (reads < count) begin
      clocks(1);
      if (tb_gfbc.rst_n && tb_gfbc.mem_req.valid && tb_gfbc.mem_rsp.ready && !tb_gfbc.mem_req.write)
        reads++;
      if (!tb_gfbc.u_scan.busy)
        fail($sformatf("scan frame %0d ended before %0d reads", frame, count));
    end
    stage = $sformatf("reset after read %0d of scan frame %0d", count, frame);
    $display("reset in the clock after read %05h was taken", tb_gfbc.mem_req.addr);
    tb_gfbc.rst_n <= 1'b0;
    tb_gfbc.u_scan.stop = 1;
    clocks(1);
    tb_gfbc.u_memory.stray_cycle = cycle + 1 + ResetLag;
    release_with_read_data();
    wait (!tb_gfbc.u_scan.busy);
    tb_gfbc.u_scan.stop = 0;
    fork
      tb_gfbc.u_scan.vsync_pulse();
      tb_gfbc.access_after_reset(RegId, BlockId);
      stray_read_data();
    join
    tb_gfbc.control_scan_vsync();
    tb_gfbc.u_apb.read_check(RegScanFrames, 32'h1);
    tb_gfbc.u_apb.read_check(RegStatus, 32'h1 << StatusScanFrame);
  endtask

  // the data of the read taken in the clock before the reset returns in the last clock of reset
  task automatic release_with_read_data();
    tb_gfbc.release_reset();
    if (tb_gfbc.mem_rsp.rvalid !== 1'b1) fail("no read data in the last clock of reset");
  endtask

  task automatic stray_read_data();
    clocks(1);
    if (tb_gfbc.mem_rsp.rvalid !== 1'b1) fail("no read data in the first clock after the reset");
  endtask

  // The next scan VSYNC rises in the clock in which the last read of the row is taken, so two
  // reads are in flight and the read of that clock returns with the cancel. With ready held the
  // reads of a row are taken back to back, which places the edge from a read a few words before.
  task automatic cut_scan(int unsigned frame, int unsigned row);
    localparam int unsigned Lead = 4;
    int unsigned words;
    mem_addr_t   last;
    mem_addr_t   trigger;
    words = div_up(tb_gfbc.scan_active.width, BlockCols);
    if (words <= Lead || !tb_gfbc.u_memory.ready_held())
      fail($sformatf(
           "scan frame %0d: a cut needs more than %0d words a row and ready held", frame, Lead));
    last = mem_addr_t'(row * div_up(tb_gfbc.MAX_WIDTH, BlockCols) + words - 1);
    trigger = last - mem_addr_t'(Lead);
    do begin
      clocks(1);
      if (!tb_gfbc.u_scan.busy) fail($sformatf("scan frame %0d ended before row %0d", frame, row));
    end while (!(tb_gfbc.mem_req.valid && !tb_gfbc.mem_req.write && tb_gfbc.mem_rsp.ready &&
                 tb_gfbc.mem_req.addr == trigger));

    tb_gfbc.u_scan.stop = 1;
    clocks(Lead - 1);
    if (tb_gfbc.u_scan.busy) fail("scan source still running at the cut");
    tb_gfbc.u_scan.stop = 0;
    stage = $sformatf("scan frame %0d run again after the cut in row %0d", frame, row);
    tb_gfbc.start_scan_frame(frame);
    fork
      tb_gfbc.u_scan.run_frame(tb_gfbc.scan_timing(tb_gfbc.scan_active));
      begin
        clocks(1);
        if (!(tb_gfbc.mem_req.valid && !tb_gfbc.mem_req.write && tb_gfbc.mem_rsp.ready &&
              tb_gfbc.mem_req.addr == last && tb_gfbc.scan_vsync))
          fail($sformatf("read %05h was not taken in the clock of the scan VSYNC", last));
        $display("scan frame %0d cut by a scan VSYNC in the clock of read %05h, run again", frame,
                 last);
      end
    join
  endtask

  // Reset while the video and the scan are in mid-line, a read was taken in the clock before,
  // words wait in the write FIFO if the input is enabled and an APB write is in its access phase.
  // Every port then sees an access in the first clock after the reset.
  task automatic reset_all_ports(int unsigned frame);
    frame_timing_t video_timing;
    frame_timing_t panel_timing;
    bit drops_allowed;
    video_timing = tb_gfbc.input_timing(frame);
    drops_allowed = tb_gfbc.u_writes.allow_drops;
    tb_gfbc.u_writes.allow_drops = 1;
    tb_gfbc.u_writes.check_latency = 0;
    fork
      begin
        stage = $sformatf("input frame %0d with the scan running", frame);
        tb_gfbc.start_input_frame(frame);
        tb_gfbc.u_video.run_frame(video_timing);
      end
      begin
        clocks(3 * line_clocks(video_timing));
        tb_gfbc.start_scan_frame(frame);
        tb_gfbc.u_scan_checker.skip(frame, "reset in mid-frame");
        panel_timing = tb_gfbc.scan_timing(tb_gfbc.scan_active);
        tb_gfbc.u_scan.run_frame(panel_timing);
      end
      arrange_reset(frame);
    join
    tb_gfbc.u_writes.allow_drops = drops_allowed;
    tb_gfbc.u_writes.drops = 0;
    tb_gfbc.u_writes.check_latency = tb_gfbc.u_memory.ready_held();
    clocks(ScanLatency + 4);
  endtask

  function automatic bit mid_line(bit scan_side);
    if (scan_side) return tb_gfbc.u_scan.busy && tb_gfbc.scan_de && tb_gfbc.u_scan.beats_left >= 6;
    return tb_gfbc.u_video.busy && tb_gfbc.vid_de && tb_gfbc.u_video.beats_left >= 6;
  endfunction

  task automatic arrange_reset(int unsigned frame);
    longint unsigned deadline;
    longint unsigned pulse;
    bit presented_read;
    deadline = cycle + 4 * longint'(line_clocks(tb_gfbc.input_timing(frame))) *
        longint'(frame_lines(tb_gfbc.input_timing(frame)));
    pulse = 0;

    // ready is given one clock at a time, to writes as they come and to a read only when
    // everything else is in place
    clocks(4 * line_clocks(tb_gfbc.input_timing(frame)));
    tb_gfbc.u_memory.force_low = 1;
    forever begin
      clocks(1);
      if (cycle > deadline) fail($sformatf("frame %0d: no clock found for the reset", frame));
      if (pulse >= cycle) continue;
      presented_read = tb_gfbc.mem_req.valid && !tb_gfbc.mem_req.write;
      if (tb_gfbc.mem_req.valid && tb_gfbc.mem_req.write) begin
        pulse = cycle + 2;
        tb_gfbc.u_memory.pulse_cycle = pulse;
      end else if (presented_read && mid_line(
              0
          ) && mid_line(
              1
          ) && (tb_gfbc.u_writes.words_waiting(
              2 * tb_gfbc.u_writes.latency_bound
          ) > 0 || !tb_gfbc.input_active.in_enable))
        break;
    end

    // the read is taken in clock cycle + 2, the APB access phase and the reset are in the clock
    // after it
    stage = $sformatf("reset in every port in frame %0d", frame);
    tb_gfbc.u_memory.pulse_cycle = cycle + 2;
    clocks(1);
    fork
      tb_gfbc.u_apb.transfer_into_reset(1'b1, RegFill, 32'h00ab_cdef);
      begin
        clocks(1);
        if (!(tb_gfbc.mem_req.valid && !tb_gfbc.mem_req.write && tb_gfbc.mem_rsp.ready))
          fail("the held read was not taken before the reset");
        $display(
            "reset with read %05h in flight, %0d words waiting, video line %0d, scan line %0d",
            tb_gfbc.mem_req.addr, tb_gfbc.u_writes.words_waiting(2 * tb_gfbc.u_writes.latency_bound
            ), tb_gfbc.u_video.active_line, tb_gfbc.u_scan.active_line);
        tb_gfbc.rst_n <= 1'b0;
        tb_gfbc.u_video.stop = 1;
        tb_gfbc.u_scan.stop = 1;
        tb_gfbc.u_memory.force_low = 0;
        clocks(1);
        tb_gfbc.u_memory.stray_cycle = cycle + 1 + ResetLag;
      end
    join
    tb_gfbc.u_writes.abandon(frame);
    release_with_read_data();
    wait (!tb_gfbc.u_video.busy && !tb_gfbc.u_scan.busy);
    tb_gfbc.u_video.stop = 0;
    tb_gfbc.u_scan.stop  = 0;

    // first clock after reset: APB setup phase, both VSYNCs, and read data with no read taken
    fork
      tb_gfbc.u_video.vsync_pulse();
      tb_gfbc.u_scan.vsync_pulse();
      tb_gfbc.access_after_reset(RegFill, 32'h0);
      stray_read_data();
    join
    tb_gfbc.control_input_vsync();
    tb_gfbc.control_scan_vsync();
    tb_gfbc.u_apb.read_check(RegInputFrames, 32'h1);
    tb_gfbc.u_apb.read_check(RegScanFrames, 32'h1);
    tb_gfbc.u_apb.read_check(RegUnderruns, 32'h0);
    tb_gfbc.u_apb.read_check(RegOverruns, 32'h0);
    tb_gfbc.u_apb.read_check(RegStatus, 32'h18);
  endtask

  // A W1C of UNDERRUN, OVERRUN or GEOMETRY placed against the clock of its event. A frame with
  // status_clear_clock 0 finds the event clock from the rise of irq_o, counted from the VSYNC of
  // the side that raises the bit. Later frames with the same stimulus end the access phase of the
  // clear one clock before (1), in (2) or one clock after (3) that clock.
  longint unsigned event_offset  [StatusEvents];
  bit              event_measured[StatusEvents];

  initial begin
    @(posedge tb_gfbc.clk);
    for (int unsigned frame = 0; frame < tb_gfbc.frames; frame++) begin
      string prefix;
      prefix = $sformatf("f%0d_status_clear_", frame);
      if (tb_gfbc.plusarg_given({prefix, "bit"}))
        clear_at_event(frame, tb_gfbc.plusarg_int({prefix, "bit"}, 0), tb_gfbc.plusarg_int(
                       {prefix, "clock"}, 0));
    end
  end

  function automatic bit source_busy(bit scan_side);
    return scan_side ? tb_gfbc.u_scan.busy : tb_gfbc.u_video.busy;
  endfunction

  function automatic int unsigned source_frames(bit scan_side);
    return scan_side ? tb_gfbc.u_scan.frames_started : tb_gfbc.u_video.frames_started;
  endfunction

  function automatic logic source_vsync(bit scan_side);
    return scan_side ? tb_gfbc.scan_vsync : tb_gfbc.vid_vsync;
  endfunction

  // Signals are sampled at the falling edge, where cycle is the number of the clock in progress,
  // and every task returns right after a rising edge so that an APB transfer can start there.
  task automatic wait_clock(longint unsigned clock);
    do @(negedge tb_gfbc.clk); while (cycle < clock);
  endtask

  task automatic frame_vsync(bit scan_side, int unsigned frame, output longint unsigned clock);
    logic previous;
    previous = 1'b1;
    forever begin
      @(negedge tb_gfbc.clk);
      if (source_frames(scan_side) > frame) break;
      previous = source_vsync(scan_side);
    end
    if (source_frames(scan_side) != frame + 1 || source_vsync(scan_side) !== 1'b1 || previous)
      fail($sformatf("the VSYNC of frame %0d was not seen in its first clock", frame));
    clock = cycle;
    @(posedge tb_gfbc.clk);
  endtask

  task automatic irq_around(longint unsigned event_clock, output logic [2:0] seen);
    for (int unsigned clock = 0; clock < 3; clock++) begin
      wait_clock(event_clock + clock);
      seen[clock] = tb_gfbc.irq;
    end
  endtask

  task automatic clear_at_event(int unsigned frame, int unsigned bit_index, int unsigned step);
    bit                                 scan_side;
    bit                                 counted;
    string                              side;
    logic            [ApbAddrWidth-1:0] counter;
    logic            [ApbDataWidth-1:0] mask;
    logic            [ApbDataWidth-1:0] previous;
    logic            [ApbDataWidth-1:0] updated;
    logic            [ApbDataWidth-1:0] status;
    logic            [             2:0] seen;
    longint unsigned                    vsync_clock;
    longint unsigned                    event_clock;
    longint unsigned                    access_clock;
    string                              placement;
    if (bit_index > StatusGeometry || step > 3)
      fail($sformatf(
           "frame %0d: status_clear_bit %0d and status_clear_clock %0d", frame, bit_index, step));
    if (step != 0 && !event_measured[bit_index])
      fail($sformatf("frame %0d: no event clock of STATUS bit %0d measured before", frame, bit_index
           ));
    scan_side = bit_index == StatusUnderrun;
    side = scan_side ? "scan" : "input";
    counted = bit_index != StatusGeometry;
    counter = bit_index == StatusUnderrun ? RegUnderruns : RegOverruns;
    mask = 32'h1 << bit_index;

    frame_vsync(scan_side, frame, vsync_clock);
    stage = $sformatf("STATUS bit %0d cleared against its event in %s frame %0d", bit_index, side,
                      frame);
    tb_gfbc.u_apb.write(RegStatus, mask);
    write_irq_enable(mask);
    previous = 0;
    if (counted) tb_gfbc.u_apb.read(counter, previous);
    if (tb_gfbc.irq !== 1'b0) fail("the event came before the clear was placed");

    // measure
    if (step == 0) begin
      do begin
        @(negedge tb_gfbc.clk);
        if (!source_busy(scan_side))
          fail($sformatf(
               "%s frame %0d ended without an event of STATUS bit %0d", side, frame, bit_index));
      end while (tb_gfbc.irq !== 1'b1);
      event_offset[bit_index]   = cycle - 1 - vsync_clock;
      event_measured[bit_index] = 1;
      $display("STATUS bit %0d set in clock %0d after %s VSYNC %0d", bit_index,
               event_offset[bit_index], side, frame);
      @(posedge tb_gfbc.clk);
    end else begin

      // place the access phase
      event_clock = vsync_clock + event_offset[bit_index];
      access_clock = event_clock + step - 2;
      placement = step == 1 ? "one clock before" : step == 2 ? "in the clock of" : "one clock after";
      if (cycle + 2 >= access_clock)
        fail($sformatf(
             "clock %0d after %s VSYNC %0d is too early for the clear",
             access_clock - vsync_clock,
             side,
             frame
             ));
      wait_clock(access_clock - 2);
      @(posedge tb_gfbc.clk);
      fork
        tb_gfbc.u_apb.write(RegStatus, mask);
        irq_around(event_clock, seen);
      join
      @(posedge tb_gfbc.clk);
      if (seen != {step != 3, 2'b10})
        fail($sformatf(
             "irq_o %b, %b, %b from the event clock on, clear ending %s the event",
             seen[0],
             seen[1],
             seen[2],
             placement
             ));

      // outcome
      tb_gfbc.u_apb.read(RegStatus, status);
      if (status[bit_index] !== (step != 3))
        fail(
            $sformatf(
            "STATUS %08h after a clear ending %s the event of bit %0d", status, placement, bit_index
            ));
      if (counted) begin
        tb_gfbc.u_apb.read(counter, updated);
        if (updated !== previous + 1)
          fail($sformatf(
               "counter %03h went from %0d to %0d over one event", counter, previous, updated));
      end
      $display("STATUS bit %0d reads %0d after a clear ending %s its event in %s frame %0d",
               bit_index, status[bit_index], placement, side, frame);
    end

    write_irq_enable(32'h0);
    if (!source_busy(scan_side))
      fail($sformatf(
           "the clear of STATUS bit %0d ran past the end of %s frame %0d", bit_index, side, frame));
  endtask

endmodule
