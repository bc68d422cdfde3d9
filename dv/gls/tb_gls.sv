`timescale 1ns / 10ps

module tb_gls;

  // default build, the only one that make synth produces
  localparam int Ppc = 4;
  localparam int LloydIters = 3;
  localparam int MaxWidth = 1920;
  localparam int MaxHeight = 1200;
  localparam int WriteFifoDepth = 16;
  localparam int Pitch = (MaxWidth + 7) / 8;
  localparam int Words = Pitch * ((MaxHeight + 1) / 2);
  localparam int WriteLatencyLimit = 64 + 16 * (LloydIters > 3 ? LloydIters - 3 : 0);
  localparam int ScanLatency = 8;

  // With ready withheld, a word may also wait behind a full write FIFO.
  localparam int WithheldLatencyLimit = WriteLatencyLimit + 2 * WriteFifoDepth;

  localparam int PixelWidth = 24;
  localparam int WordWidth = 128;
  localparam int AddrWidth = 18;
  localparam int ApbAddrWidth = 12;
  localparam int ApbDataWidth = 32;

  // packed port structs, first field in the top bits
  localparam int MemReqWidth = 2 + AddrWidth + WordWidth;
  localparam int MemRspWidth = 2 + WordWidth;
  localparam int ApbReqWidth = 3 + ApbAddrWidth + ApbDataWidth;
  localparam int ApbRspWidth = 2 + ApbDataWidth;

  // registers
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegConfig = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegMaxSize = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegFrameSize = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegWindowX = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegWindowY = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegFill = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegCommit = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegInputFrames = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegScanFrames = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegUnderruns = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegOverruns = 12'h038;

  localparam logic [ApbDataWidth-1:0] BlockId = 32'h4746_4243;
  localparam logic [ApbDataWidth-1:0] ConfigValue = 32'h0000_1034;
  localparam logic [ApbDataWidth-1:0] MaxSizeValue = 32'h04B0_0780;
  localparam logic [ApbDataWidth-1:0] CommitNow = 32'h2;
  localparam logic [ApbDataWidth-1:0] StatusErrors = 32'h7;
  localparam logic [ApbDataWidth-1:0] StatusInputFrame = 32'h8;
  localparam logic [ApbDataWidth-1:0] StatusScanFrame = 32'h10;
  localparam logic [ApbDataWidth-1:0] StatusFrames = 32'h18;
  localparam logic [ApbDataWidth-1:0] StatusArmed = 32'h700;
  localparam logic [ApbDataWidth-1:0] StatusBothArmed = 32'h300;

  // stimulus timing
  localparam real ClockPeriod = 12.5;
  localparam real InputDelay = 1.0;
  localparam real SampleLead = 1.0;
  localparam int UnknownClocks = 3;
  localparam int ResetClocks = 6;
  localparam int TrafficResetClocks = 3;
  localparam int PendingClocks = 2;
  localparam int PendingTimeout = 2000;
  localparam int SyncClocks = 2;
  localparam int RowLead = 48;
  localparam int ReadyPeriod = 8;
  localparam int MaxFrames = 4;
  localparam int MaxLines = 64;
  localparam int MaxBeats = 64;
  localparam int MaxPixels = MaxLines * MaxBeats * Ppc;
  localparam int MaxWrites = 1024;

  // case options that the testbench refuses, and those that must be zero
  string frame_options[$] = '{
      "program_line",
      "scan_reset_line",
      "in_lines",
      "in_beats",
      "input_run",
      "commit_at_vsync",
      "commit_at_scan_vsync",
      "reset_all",
      "scan_reset_after_reads",
      "scan_cut_row",
      "stray_vsync",
      "stray_win_x0",
      "in_stall_line",
      "scan_stall_line"
  };
  string zero_options[$] = '{
      "mem_init",
      "de_gaps_pct",
      "scan_gaps_pct",
      "expect_overruns",
      "expect_underruns",
      "expect_geometry"
  };

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;

  always #(ClockPeriod / 2) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ports
  logic                      vid_de = 1'b0;
  logic                      vid_hsync = 1'b0;
  logic                      vid_vsync = 1'b0;
  logic [Ppc*PixelWidth-1:0] vid_pixel = '0;
  logic                      scan_de = 1'b0;
  logic                      scan_hsync = 1'b0;
  logic                      scan_vsync = 1'b0;
  wire                       out_de;
  wire                       out_hsync;
  wire                       out_vsync;
  wire  [Ppc*PixelWidth-1:0] out_pixel;
  wire  [   MemReqWidth-1:0] mem_req;
  wire  [   MemRspWidth-1:0] mem_rsp;
  wire  [   ApbReqWidth-1:0] apb_req;
  wire  [   ApbRspWidth-1:0] apb_rsp;
  wire                       irq;

  gfbc_top u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .vid_de_i    (vid_de),
      .vid_hsync_i (vid_hsync),
      .vid_vsync_i (vid_vsync),
      .vid_pixel_i (vid_pixel),
      .scan_de_i   (scan_de),
      .scan_hsync_i(scan_hsync),
      .scan_vsync_i(scan_vsync),
      .out_de_o    (out_de),
      .out_hsync_o (out_hsync),
      .out_vsync_o (out_vsync),
      .out_pixel_o (out_pixel),
      .mem_req_o   (mem_req),
      .mem_rsp_i   (mem_rsp),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .irq_o       (irq)
  );

  // port fields
  wire                  mem_valid = mem_req[MemReqWidth-1];
  wire                  mem_write = mem_req[MemReqWidth-2];
  wire  [AddrWidth-1:0] mem_addr = mem_req[WordWidth+:AddrWidth];
  wire  [WordWidth-1:0] mem_wdata = mem_req[WordWidth-1:0];

  logic                 mem_ready = 1'b1;
  logic                 mem_rvalid = 1'b0;
  logic [WordWidth-1:0] mem_rdata = '0;
  assign mem_rsp = {mem_ready, mem_rvalid, mem_rdata};

  logic                    psel = 1'b0;
  logic                    penable = 1'b0;
  logic                    pwrite = 1'b0;
  logic [ApbAddrWidth-1:0] paddr = '0;
  logic [ApbDataWidth-1:0] pwdata = '0;
  assign apb_req = {psel, penable, pwrite, paddr, pwdata};

  wire pready = apb_rsp[ApbRspWidth-1];
  wire [ApbDataWidth-1:0] prdata = apb_rsp[1+:ApbDataWidth];
  wire pslverr = apb_rsp[0];

  // every output that steers a transfer or a sync, as opposed to data
  wire [7:0] control = {mem_valid, mem_write, out_de, out_hsync, out_vsync, pready, pslverr, irq};

  // case
  string case_dir;
  string build;
  string ready_mode;
  int frames;
  int line_blank;
  bit ready_withheld;
  int frame_width[MaxFrames];
  int frame_height[MaxFrames];
  int frame_window_x0[MaxFrames];
  int frame_window_x1[MaxFrames];
  int frame_window_y0[MaxFrames];
  int frame_window_y1[MaxFrames];
  logic [PixelWidth-1:0] frame_fill[MaxFrames];
  int frame_input_enable[MaxFrames];
  int frame_scan_enable[MaxFrames];
  int frame_writes[MaxFrames];
  int frame_reset_writes[MaxFrames];

  // frame in progress
  int width;
  int height;
  int beats;
  logic [PixelWidth-1:0] scan_fill;
  int expected_writes;
  int expected_reads;
  logic [PixelWidth-1:0] frame_pixel[MaxPixels];
  logic [PixelWidth-1:0] scan_pixel[MaxPixels];
  logic [AddrWidth-1:0] write_addr[MaxWrites];
  logic [WordWidth-1:0] write_data[MaxWrites];

  // progress
  bit reset_asserted = 1'b0;
  bit reset_released = 1'b0;
  int unsigned release_cycle = 0;
  bit input_abandon = 1'b0;
  bit hold_enable = 1'b0;
  int unsigned hold_writes = 0;
  bit write_pending_held = 1'b0;
  int input_line = -1;
  int unsigned input_vsyncs = 0;
  int unsigned scan_vsyncs = 0;
  int unsigned known_clocks = 0;
  int unsigned writes_taken = 0;
  int unsigned reads_taken = 0;
  int unsigned total_writes = 0;
  int unsigned total_reads = 0;
  int unsigned total_beats = 0;
  int unsigned write_wait_clocks = 0;
  int unsigned read_wait_clocks = 0;
  int unsigned hold_wait_clocks = 0;
  int unsigned write_latency_max = 0;
  int unsigned out_beats = 0;
  int unsigned beat_clock[MaxLines * MaxBeats];
  logic [WordWidth-1:0] memory[Words];

  task automatic fail(input string message);
    $display("FAIL gls: %s (clock %0d, %0t)", message, cycle, $time);
    $fatal(1);
  endtask

  // pre-edge samples
  logic scan_history_de[ScanLatency+1];
  logic scan_history_hsync[ScanLatency+1];
  logic scan_history_vsync[ScanLatency+1];
  logic read_taken = 1'b0;
  logic [WordWidth-1:0] read_word = '0;
  logic read_pending = 1'b0;
  logic [WordWidth-1:0] read_pending_word = '0;
  logic request_held = 1'b0;
  logic [MemReqWidth-1:0] held_request = '0;

  always @(negedge clk) begin
    #(ClockPeriod / 2 - SampleLead);
    check_control();
    check_request_hold();
    take_request();
    check_scan_out();
  end

  function automatic string control_text();
    return $sformatf(
        "valid %b write %b de %b hsync %b vsync %b pready %b pslverr %b irq %b",
        mem_valid,
        mem_write,
        out_de,
        out_hsync,
        out_vsync,
        pready,
        pslverr,
        irq
    );
  endfunction

  // The clock that ends at the first edge with rst_n high still counts as reset, because the
  // units leave reset one edge after their reset stages.
  function automatic bit in_reset();
    return !rst_n || cycle == release_cycle;
  endfunction

  // reset values in reset, and 0 or 1 in every clock after the first reset
  task automatic check_control();
    if (!reset_asserted) return;
    if (^control === 1'bx) fail({"control output unknown, ", control_text()});
    if (in_reset()) begin
      if (mem_valid || out_de || out_hsync || out_vsync || pready || irq)
        fail({"control output set in reset, ", control_text()});
    end else if (reset_released) begin
      known_clocks++;
    end
  endtask

  // a request held by ready low must stay unchanged until it is taken
  task automatic check_request_hold();
    if (!reset_asserted || !rst_n) begin
      request_held = 1'b0;
      return;
    end
    if (request_held && (!mem_valid || mem_write !== held_request[MemReqWidth-2] ||
                         mem_addr !== held_request[WordWidth+:AddrWidth] ||
                         (mem_write && mem_wdata !== held_request[WordWidth-1:0])))
      fail($sformatf(
           "request at %05h changed to valid %b write %b at %05h before it was taken",
           held_request[WordWidth+:AddrWidth],
           mem_valid,
           mem_write,
           mem_addr
           ));
    request_held = mem_valid && !mem_ready;
    held_request = mem_req;
    if (!request_held) return;
    if (mem_write && hold_enable && writes_taken >= hold_writes) begin
      write_pending_held = 1'b1;
      hold_wait_clocks++;
    end else if (mem_write) begin
      write_wait_clocks++;
    end else begin
      read_wait_clocks++;
    end
  endtask

  // frame memory, read data two clocks after the take
  task automatic take_request();
    int unsigned index;
    read_taken = 1'b0;
    if (!reset_asserted || !(mem_valid && mem_ready)) return;
    if (in_reset()) fail("frame memory request taken in reset");
    if (^mem_addr === 1'bx) fail($sformatf("request address unknown: %h", mem_addr));
    if (mem_addr >= Words) fail($sformatf("request address %h beyond the frame store", mem_addr));
    if (mem_write) begin
      index = writes_taken;
      if (index >= expected_writes)
        fail($sformatf("write %0d at %05h beyond the %0d expected", index, mem_addr, expected_writes
             ));
      if (mem_addr !== write_addr[index] || mem_wdata !== write_data[index])
        fail($sformatf(
             "write %0d: %05h %032h, expected %05h %032h",
             index,
             mem_addr,
             mem_wdata,
             write_addr[index],
             write_data[index]
             ));
      check_write_latency(mem_addr);
      memory[mem_addr] = mem_wdata;
      writes_taken++;
      total_writes++;
    end else begin
      check_read_order(mem_addr);
      read_taken = 1'b1;
      read_word  = memory[mem_addr];
      reads_taken++;
      total_reads++;
    end
  endtask

  // clocks from the beat with the block's last pixel to the take, that clock counted as zero
  task automatic check_write_latency(input logic [AddrWidth-1:0] address);
    int unsigned column;
    int unsigned line;
    int unsigned latency;
    int unsigned limit;
    column = (address % Pitch) * 8 + 7;
    if (column > width - 1) column = width - 1;
    line = (address / Pitch) * 2 + 1;
    if (line > height - 1) line = height - 1;
    latency = cycle - beat_clock[line*MaxBeats+column/Ppc];
    limit   = ready_withheld ? WithheldLatencyLimit : WriteLatencyLimit;
    if (latency > write_latency_max) write_latency_max = latency;
    if (latency > limit)
      fail($sformatf(
           "write at %05h taken %0d clocks after its last pixel, limit %0d", address, latency, limit
           ));
  endtask

  // rows in order from row 0, each from its first block to its last
  task automatic check_read_order(input logic [AddrWidth-1:0] address);
    int unsigned blocks;
    int unsigned expected;
    blocks = (width + 7) / 8;
    if (reads_taken >= expected_reads)
      fail($sformatf(
           "read %0d at %05h beyond the %0d expected", reads_taken, address, expected_reads));
    expected = (reads_taken / blocks) * Pitch + reads_taken % blocks;
    if (address !== expected)
      fail($sformatf("read %0d at %05h, expected %05h", reads_taken, address, expected));
  endtask

  // scan output against the model, syncs against the scan inputs ScanLatency clocks before
  task automatic check_scan_out();
    int unsigned line;
    int unsigned column;
    logic [PixelWidth-1:0] pixel;
    logic [PixelWidth-1:0] expected;
    for (int i = ScanLatency; i > 0; i--) begin
      scan_history_de[i] = scan_history_de[i-1];
      scan_history_hsync[i] = scan_history_hsync[i-1];
      scan_history_vsync[i] = scan_history_vsync[i-1];
    end
    scan_history_de[0] = scan_de;
    scan_history_hsync[0] = scan_hsync;
    scan_history_vsync[0] = scan_vsync;
    if (in_reset()) begin
      for (int i = 0; i <= ScanLatency; i++) begin
        scan_history_de[i] = 1'b0;
        scan_history_hsync[i] = 1'b0;
        scan_history_vsync[i] = 1'b0;
      end
    end
    if (in_reset() || !reset_released) return;
    if ({out_de, out_hsync, out_vsync} !==
        {scan_history_de[ScanLatency], scan_history_hsync[ScanLatency],
         scan_history_vsync[ScanLatency]})
      fail($sformatf(
           "scan syncs out %b%b%b, expected the inputs of %0d clocks before, %b%b%b",
           out_de,
           out_hsync,
           out_vsync,
           ScanLatency,
           scan_history_de[ScanLatency],
           scan_history_hsync[ScanLatency],
           scan_history_vsync[ScanLatency]
           ));
    if (!out_de) return;
    line = out_beats / beats;
    if (line >= height) fail($sformatf("output beat %0d beyond the frame", out_beats));
    for (int lane = 0; lane < Ppc; lane++) begin
      column = (out_beats % beats) * Ppc + lane;
      pixel = out_pixel[lane*PixelWidth+:PixelWidth];
      expected = column < width ? scan_pixel[line*width+column] : scan_fill;
      if (pixel !== expected)
        fail($sformatf("scan line %0d column %0d: %h, expected %h", line, column, pixel, expected));
    end
    out_beats++;
    total_beats++;
  endtask

  // read data return
  always @(posedge clk) begin
    #(InputDelay);
    mem_rvalid <= read_pending;
    mem_rdata <= read_pending ? read_pending_word : '0;
    read_pending <= read_taken;
    read_pending_word <= read_word;
  end

  // ready low in one clock of every ReadyPeriod, and low once hold_writes writes are taken
  always @(posedge clk) begin
    #(InputDelay);
    if (hold_enable && writes_taken >= hold_writes) mem_ready = 1'b0;
    else mem_ready = !(ready_withheld && cycle % ReadyPeriod == ReadyPeriod - 1);
  end

  // stimulus steps
  task automatic step(input int clocks = 1);
    repeat (clocks) begin
      @(posedge clk);
      #(InputDelay);
    end
  endtask

  task automatic apb_transfer(input bit write, input logic [ApbAddrWidth-1:0] address,
                              input logic [ApbDataWidth-1:0] data,
                              output logic [ApbDataWidth-1:0] read_data, output logic error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : '0;
    step();
    penable = 1'b1;
    @(negedge clk);
    #(ClockPeriod / 2 - SampleLead);
    if (pready !== 1'b1) fail($sformatf("apb access to %03h with pready %b", address, pready));
    read_data = prdata;
    error = pslverr;
    step();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
  endtask

  task automatic apb_write(input logic [ApbAddrWidth-1:0] address,
                           input logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] unused;
    logic error;
    apb_transfer(1'b1, address, data, unused, error);
    if (error !== 1'b0) fail($sformatf("apb write %03h: pslverr %b", address, error));
  endtask

  task automatic apb_check(input logic [ApbAddrWidth-1:0] address,
                           input logic [ApbDataWidth-1:0] expected,
                           input logic [ApbDataWidth-1:0] mask);
    logic [ApbDataWidth-1:0] data;
    logic error;
    apb_transfer(1'b0, address, '0, data, error);
    if (error !== 1'b0) fail($sformatf("apb read %03h: pslverr %b", address, error));
    if (^data === 1'bx) fail($sformatf("apb read %03h: unknown bits %h", address, data));
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "apb read %03h: %08h, expected %08h under mask %08h", address, data, expected, mask));
  endtask

  task automatic program_frame(input int frame);
    apb_write(RegCtrl, (frame_scan_enable[frame] << 1) | frame_input_enable[frame]);
    apb_write(RegFrameSize, (frame_height[frame] << 16) | frame_width[frame]);
    apb_write(RegWindowX, (frame_window_x1[frame] << 16) | frame_window_x0[frame]);
    apb_write(RegWindowY, (frame_window_y1[frame] << 16) | frame_window_y0[frame]);
    apb_write(RegFill, frame_fill[frame]);
    apb_write(RegCommit, CommitNow);
    apb_check(RegStatus, StatusBothArmed, StatusArmed);
    $display("gls: frame %0d programmed and committed (clock %0d)", frame, cycle);
  endtask

  // video frame from frame_<k>.hex, lanes past the width at zero, idle once the frame is abandoned
  task automatic drive_input_frame();
    int unsigned column;
    vid_vsync = 1'b1;
    input_vsyncs++;
    step(SyncClocks);
    vid_vsync = 1'b0;
    step(line_blank);
    for (int line = 0; line < height && !input_abandon; line++) begin
      input_line = line;
      vid_hsync  = 1'b1;
      step();
      vid_hsync = 1'b0;
      step(line_blank);
      for (int beat = 0; beat < beats && !input_abandon; beat++) begin
        vid_de = 1'b1;
        for (int lane = 0; lane < Ppc; lane++) begin
          column = beat * Ppc + lane;
          vid_pixel[lane*PixelWidth+:PixelWidth] =
              column < width ? frame_pixel[line*width+column] : '0;
        end
        beat_clock[line*MaxBeats+beat] = cycle;
        step();
      end
      vid_de = 1'b0;
      vid_pixel = '0;
    end
    input_line = -1;
    if (input_abandon) return;
    vid_hsync = 1'b1;
    step();
    vid_hsync = 1'b0;
  endtask

  // row 0 gets RowLead clocks, far more than the fetch of one short row needs
  task automatic drive_scan_frame();
    scan_vsync = 1'b1;
    scan_vsyncs++;
    step(SyncClocks);
    scan_vsync = 1'b0;
    step(RowLead);
    for (int line = 0; line < height; line++) begin
      scan_hsync = 1'b1;
      step();
      scan_hsync = 1'b0;
      step(line_blank);
      scan_de = 1'b1;
      step(beats);
      scan_de = 1'b0;
    end
    scan_hsync = 1'b1;
    step();
    scan_hsync = 1'b0;
    step(ScanLatency + line_blank);
  endtask

  // The first access is placed in the clock after the one that ends at the first edge with rst_n
  // high, so that it is the first clock after reset whether or not the units lag rst_n.
  task automatic release_reset();
    rst_n = 1'b1;
    release_cycle = cycle;
    reset_released = 1'b1;
    input_vsyncs = 0;
    scan_vsyncs = 0;
    step();
  endtask

  // reset while the write after the first hold_writes writes of the frame is presented
  task automatic reset_with_write_pending(input int frame);
    int unsigned waited;
    waited = 0;
    while (!write_pending_held) begin
      waited++;
      if (waited > PendingTimeout)
        fail($sformatf("frame %0d has no write pending after %0d writes", frame, hold_writes));
      step();
    end
    step(PendingClocks);
    if (writes_taken != hold_writes) fail("write taken while ready was withheld");
    if (input_line >= 0)
      $display("gls: reset during input line %0d (clock %0d)", input_line, cycle);
    else $display("gls: reset after the input frame (clock %0d)", cycle);
    rst_n = 1'b0;
    input_abandon = 1'b1;
    step();
    vid_de = 1'b0;
    vid_hsync = 1'b0;
    vid_vsync = 1'b0;
    vid_pixel = '0;
    step(TrafficResetClocks - 1);
    hold_enable = 1'b0;
    write_pending_held = 1'b0;
    release_reset();
    apb_check(RegId, BlockId, '1);
    apb_check(RegCtrl, 0, '1);
    apb_check(RegStatus, 0, '1);
    $display(
        "gls: reset with write %0d of frame %0d pending, registers at reset values (clock %0d)",
        hold_writes, frame, cycle);
  endtask

  function automatic int plusarg_int(input string name);
    int value;
    if (!$value$plusargs({name, "=%d"}, value)) begin
      $display("FAIL gls: no +%s", name);
      $fatal(1);
    end
    return value;
  endfunction

  task automatic read_case();
    string prefix;
    string commit;
    string text;
    int value;
    logic [PixelWidth-1:0] fill;
    if (!$value$plusargs("case_dir=%s", case_dir)) fail("no +case_dir");
    if (!$value$plusargs("build=%s", build)) fail("no +build");
    if (build != "ppc4_i3") fail($sformatf("case build %s is not the synthesized default", build));
    if (!$value$plusargs("ready=%s", ready_mode)) fail("no +ready");
    if (ready_mode == "one_in_eight") ready_withheld = 1'b1;
    else if (ready_mode == "always") ready_withheld = 1'b0;
    else fail($sformatf("ready mode %s is not run at gate level", ready_mode));
    if (!$value$plusargs("mode=%s", text) || text != "serial") fail("the case is not serial");
    foreach (zero_options[i])
      if (plusarg_int(zero_options[i]) != 0)
        fail($sformatf("+%s is not zero, which is not run at gate level", zero_options[i]));
    line_blank = plusarg_int("h_blank");
    frames = plusarg_int("frames");
    if (frames < 1 || frames > MaxFrames) fail($sformatf("%0d frames", frames));

    for (int frame = 0; frame < frames; frame++) begin
      prefix = $sformatf("f%0d_", frame);
      frame_width[frame] = plusarg_int({prefix, "width"});
      frame_height[frame] = plusarg_int({prefix, "height"});
      frame_window_x0[frame] = plusarg_int({prefix, "win_x0"});
      frame_window_x1[frame] = plusarg_int({prefix, "win_x1"});
      frame_window_y0[frame] = plusarg_int({prefix, "win_y0"});
      frame_window_y1[frame] = plusarg_int({prefix, "win_y1"});
      if (!$value$plusargs({prefix, "fill=%h"}, fill)) fail({"no +", prefix, "fill"});
      frame_fill[frame] = fill;
      frame_input_enable[frame] = plusarg_int({prefix, "in_enable"});
      frame_scan_enable[frame] = plusarg_int({prefix, "scan_enable"});
      frame_writes[frame] = plusarg_int($sformatf("expect_f%0d_writes", frame));
      if (!$value$plusargs({prefix, "commit=%s"}, commit) || commit != "now")
        fail($sformatf("frame %0d must be committed with COMMIT_NOW", frame));
      if (!$value$plusargs({prefix, "reset_after_writes=%d"}, value)) value = -1;
      frame_reset_writes[frame] = value;
      foreach (frame_options[i])
      if ($value$plusargs({prefix, frame_options[i], "=%d"}, value))
        fail($sformatf("+%s%s is not run at gate level", prefix, frame_options[i]));
      if (frame_height[frame] > MaxLines || (frame_width[frame] + Ppc - 1) / Ppc > MaxBeats)
        fail($sformatf("frame %0d too large for the testbench", frame));
      if (frame_writes[frame] > MaxWrites) fail($sformatf("frame %0d has too many writes", frame));
      if (frame_reset_writes[frame] >= frame_writes[frame])
        fail($sformatf("frame %0d has no write left to be pending at the reset", frame));
      if (frame_input_enable[frame] == 0 || frame_scan_enable[frame] == 0)
        fail($sformatf("frame %0d has a side disabled", frame));
    end
  endtask

  // per-frame files, whose pixels beyond the frame stay unknown
  task automatic load_frame(input int frame);
    int file;
    int count;
    width = frame_width[frame];
    height = frame_height[frame];
    beats = (width + Ppc - 1) / Ppc;
    scan_fill = frame_fill[frame];
    for (int i = 0; i < MaxPixels; i++) begin
      frame_pixel[i] = 'x;
      scan_pixel[i]  = 'x;
    end
    $readmemh($sformatf("%s/frame_%0d.hex", case_dir, frame), frame_pixel, 0, width * height - 1);
    $readmemh($sformatf("%s/scan_%0d.hex", case_dir, frame), scan_pixel, 0, width * height - 1);
    if (^frame_pixel[width*height-1] === 1'bx || ^scan_pixel[width*height-1] === 1'bx)
      fail($sformatf("frame_%0d.hex or scan_%0d.hex is short", frame, frame));

    file = $fopen($sformatf("%s/writes_%0d.hex", case_dir, frame), "r");
    if (file == 0) fail($sformatf("cannot open writes_%0d.hex", frame));
    for (int i = 0; i < frame_writes[frame]; i++) begin
      count = $fscanf(file, "%h %h\n", write_addr[i], write_data[i]);
      if (count != 2)
        fail($sformatf("writes_%0d.hex has %0d lines, expected %0d", frame, i, frame_writes[frame]
             ));
    end
    $fclose(file);
  endtask

  task automatic run_frame(input int frame);
    load_frame(frame);
    program_frame(frame);

    // input frame and its writes
    writes_taken = 0;
    expected_writes = frame_writes[frame];
    if (frame_reset_writes[frame] >= 0) begin
      expected_writes = frame_reset_writes[frame];
      hold_writes = frame_reset_writes[frame];
      hold_enable = 1'b1;
    end
    input_abandon = 1'b0;
    fork
      drive_input_frame();
      if (frame_reset_writes[frame] >= 0) reset_with_write_pending(frame);
    join
    if (frame_reset_writes[frame] >= 0) program_frame(frame);
    while (writes_taken < expected_writes) step();
    step(line_blank);
    if (writes_taken != expected_writes)
      fail($sformatf(
           "frame %0d: %0d writes taken, expected %0d", frame, writes_taken, expected_writes));
    $display("gls: frame %0d, %0d of %0d writes bit-exact, maximum latency %0d clocks (clock %0d)",
             frame, writes_taken, frame_writes[frame], write_latency_max, cycle);

    // scan frame
    reads_taken = 0;
    out_beats = 0;
    expected_reads = ((width + 7) / 8) * ((height + 1) / 2);
    drive_scan_frame();
    if (out_beats != height * beats)
      fail($sformatf("frame %0d: %0d output beats, expected %0d", frame, out_beats, height * beats
           ));
    if (reads_taken != expected_reads)
      fail($sformatf("frame %0d: %0d reads taken, expected %0d", frame, reads_taken, expected_reads
           ));
    $display("gls: frame %0d, %0d scan beats bit-exact after %0d reads (clock %0d)", frame,
             out_beats, reads_taken, cycle);
  endtask

  // watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 20000;
    step(limit);
    fail($sformatf("watchdog after %0d clocks", limit));
  end

  initial begin
    logic [ApbDataWidth-1:0] frame_flags;
    for (int i = 0; i < Words; i++) memory[i] = '0;
    for (int i = 0; i <= ScanLatency; i++) begin
      scan_history_de[i] = 1'b0;
      scan_history_hsync[i] = 1'b0;
      scan_history_vsync[i] = 1'b0;
    end
    read_case();
    $display("gls: %s, frames %0d, ready %s", case_dir, frames, ready_mode);

    // every flop starts unknown and is clocked before the reset, inputs idle
    step(UnknownClocks);
    rst_n = 1'b0;
    reset_asserted = 1'b1;
    step(ResetClocks);
    release_reset();

    // identification, its first access in the first clock after reset
    apb_check(RegId, BlockId, '1);
    apb_check(RegConfig, ConfigValue, '1);
    apb_check(RegMaxSize, MaxSizeValue, '1);
    $display("gls: identification read from the first clock after reset (clock %0d)", cycle);

    for (int frame = 0; frame < frames; frame++) run_frame(frame);
    if (ready_withheld && write_wait_clocks + read_wait_clocks == 0)
      fail("ready was never withheld from a request");

    // status, counters and the interrupt
    frame_flags = (input_vsyncs != 0 ? StatusInputFrame : 0) | (scan_vsyncs != 0 ? StatusScanFrame : 0);
    apb_check(RegStatus, frame_flags, StatusErrors | StatusFrames | StatusArmed);
    apb_check(RegInputFrames, input_vsyncs, '1);
    apb_check(RegScanFrames, scan_vsyncs, '1);
    apb_check(RegUnderruns, 0, '1);
    apb_check(RegOverruns, 0, '1);
    if (irq !== 1'b0) fail("interrupt raised with every source disabled");
    apb_write(RegIrqEnable, StatusFrames);
    step();
    if (irq !== 1'b1) fail("interrupt not raised by an enabled frame event");
    apb_write(RegStatus, StatusFrames);
    step();
    if (irq !== 1'b0) fail("interrupt not lowered after the status clear");
    step(line_blank);

    $display("gls: %0d writes, %0d reads and %0d scan beats in all", total_writes, total_reads,
             total_beats);
    if (ready_withheld)
      $display(
          "gls: ready withheld from a write in %0d clocks and from a read in %0d clocks",
          write_wait_clocks,
          read_wait_clocks
      );
    if (hold_wait_clocks != 0)
      $display("gls: a write held pending for a reset in %0d clocks", hold_wait_clocks);
    $display("gls: control outputs known for %0d clocks, end at clock %0d", known_clocks, cycle);
    $display("PASS gls");
    $finish;
  end

endmodule
