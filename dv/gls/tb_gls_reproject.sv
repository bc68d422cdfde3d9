`timescale 1ns / 10ps

module tb_gls_reproject;

  // default build, the only one that make synth produces
  localparam int Ppc = 4;
  localparam int MaxWidth = 1920;
  localparam int MaxHeight = 1200;
  localparam int RingLines = 32;

  localparam int PixelWidth = 24;
  localparam int ChannelWidth = 8;
  localparam int Channels = 3;
  localparam int BeatWidth = Ppc * PixelWidth;
  localparam int ApbAddrWidth = 12;
  localparam int ApbDataWidth = 32;
  localparam longint OffsetLimit = 8191;

  // packed port structs, first field in the top bits
  localparam int ApbReqWidth = 3 + ApbAddrWidth + ApbDataWidth;
  localparam int ApbRspWidth = 2 + ApbDataWidth;

  // stimulus timing
  localparam real ClockPeriod = 12.5;
  localparam real InputDelay = 1.0;
  localparam int UnknownClocks = 3;
  localparam int ResetEdges = 4;
  localparam int MaxReported = 20;

  // clock t runs from edge t to edge t + 1, and the initial reset falls in ResetFall and rises
  // in clock -1, so clock 0 is the first clock after it
  localparam longint ResetFall = -longint'(ResetEdges) - 1;
  localparam longint FirstClock = ResetFall - UnknownClocks;

  // output record pixel kinds
  localparam int NoPixels = 0;
  localparam int Checked = 1;
  localparam int NotSpecified = 2;

  // clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint clock = FirstClock;

  always #(ClockPeriod / 2) clk = ~clk;

  always @(posedge clk) clock <= clock + 1;

  // ports
  logic                   vid_de = 1'b0;
  logic                   vid_hsync = 1'b0;
  logic                   vid_vsync = 1'b0;
  logic [  BeatWidth-1:0] vid_pixel = '0;
  wire                    out_de;
  wire                    out_hsync;
  wire                    out_vsync;
  wire  [  BeatWidth-1:0] out_pixel;
  wire  [ApbReqWidth-1:0] apb_req;
  wire  [ApbRspWidth-1:0] apb_rsp;
  wire                    irq;

  gfbc_reproject u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .vid_de_i   (vid_de),
      .vid_hsync_i(vid_hsync),
      .vid_vsync_i(vid_vsync),
      .vid_pixel_i(vid_pixel),
      .out_de_o   (out_de),
      .out_hsync_o(out_hsync),
      .out_vsync_o(out_vsync),
      .out_pixel_o(out_pixel),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .irq_o      (irq)
  );

  // port fields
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
  wire [5:0] control = {out_de, out_hsync, out_vsync, irq, pready, pslverr};

  // case
  string case_name;
  string case_dir;
  longint clocks;
  longint reset_fall[$];
  longint reset_rise[$];
  bit loaded = 1'b0;

  // results
  int unsigned errors = 0;
  string first_error = "";
  longint unsigned known_clocks = 0;
  longint unsigned unknown_before_reset = 0;
  longint unsigned sampled_before_reset = 0;
  longint unsigned reset_clocks = 0;

  function automatic void fail(input string reason);
    $display("FAIL gls: %s (clock %0d)", reason, clock);
    $fatal(1);
  endfunction

  // a mismatch is printed and counted, and the run stops at MaxReported
  function automatic void mismatch(input string reason);
    errors++;
    if (errors == 1) first_error = $sformatf("clock %0d: %s", clock, reason);
    $display("gls: mismatch at clock %0d: %s", clock, reason);
    if (errors >= MaxReported) fail($sformatf("%0d mismatches, first at %s", errors, first_error));
  endfunction

  function automatic int open_file(input string name);
    int file;
    file = $fopen({case_dir, "/", name}, "r");
    if (file == 0) fail({"cannot open ", case_dir, "/", name});
    return file;
  endfunction

  function automatic longint plusarg_count(input string name);
    longint value;
    if (!$value$plusargs({name, "=%d"}, value)) fail({"no +", name});
    return value;
  endfunction

  function automatic bit in_reset(input longint t);
    if (t >= ResetFall && t < -1) return 1'b1;
    foreach (reset_fall[i]) if (t >= reset_fall[i] && t < reset_rise[i]) return 1'b1;
    return 1'b0;
  endfunction

  // video source
  int              video_line_file = 0;
  int              video_beat_file = 0;
  bit              line_valid = 1'b0;
  longint          line_start = 0;
  longint          line_end = 0;
  int              line_length;
  int              line_hsync;
  int              line_vsync;
  int              line_vsync_at;
  int              line_de_start;
  int              line_de_end;
  int              line_gap_start;
  int              line_gap_end;
  longint unsigned lines_read = 0;
  longint unsigned beats_read = 0;
  longint unsigned lines_expected;
  longint unsigned beats_expected;

  function automatic void next_input_line();
    longint start;
    int count;
    count = $fscanf(
        video_line_file,
        "%d %d %d %d %d %d %d %d %d\n",
        start,
        line_length,
        line_hsync,
        line_vsync,
        line_vsync_at,
        line_de_start,
        line_de_end,
        line_gap_start,
        line_gap_end
    );
    line_valid = count == 9;
    if (!line_valid) begin
      if (count > 0 || !$feof(video_line_file))
        fail($sformatf("video_in.txt: record %0d does not parse", lines_read + 1));
      return;
    end
    if (start < line_end || line_length < 1)
      fail($sformatf(
           "video_in.txt: record %0d at clock %0d overlaps the one before or is empty",
           lines_read + 1,
           start
           ));
    lines_read++;
    line_start = start;
    line_end   = start + line_length;
  endfunction

  function automatic logic [BeatWidth-1:0] next_input_beat();
    logic [BeatWidth-1:0] beat;
    if ($fscanf(video_beat_file, "%h\n", beat) != 1)
      fail($sformatf("video_in.hex ends after %0d beats", beats_read));
    beats_read++;
    return beat;
  endfunction

  task automatic drive_video();
    int offset;
    bit de;
    while (line_valid && clock >= line_end) next_input_line();
    if (clock >= 0 && line_valid && clock >= line_start) begin
      offset = int'(clock - line_start);
      de = offset >= line_de_start && offset < line_de_end &&
          !(offset >= line_gap_start && offset < line_gap_end);
      vid_hsync = offset < line_hsync;
      vid_vsync = offset < line_vsync_at ? line_vsync[0] : !line_vsync[0];
      vid_de = de;
      vid_pixel = de ? next_input_beat() : '0;
    end else begin
      vid_de = 1'b0;
      vid_hsync = 1'b0;
      vid_vsync = 1'b0;
      vid_pixel = '0;
    end
  endtask

  // apb master, one transfer at a time from apb.txt and apb_expect.txt
  localparam int Idle = 0;
  localparam int Setup = 1;
  localparam int Access = 2;

  int                                 apb_file = 0;
  int                                 apb_expect_file = 0;
  int                                 phase = Idle;
  bit                                 next_valid = 1'b0;
  longint                             next_setup;
  int                                 next_write;
  logic            [ApbAddrWidth-1:0] next_address;
  logic            [ApbDataWidth-1:0] next_data;
  longint                             next_complete = -1;
  int                                 next_error;
  logic            [ApbDataWidth-1:0] next_read_data;
  logic            [ApbDataWidth-1:0] next_mask;
  longint                             current_setup;
  int                                 current_write;
  logic            [ApbAddrWidth-1:0] current_address;
  logic            [ApbDataWidth-1:0] current_data;
  longint                             current_complete;
  int                                 current_error;
  logic            [ApbDataWidth-1:0] current_read_data;
  logic            [ApbDataWidth-1:0] current_mask;
  longint unsigned                    transfers_read = 0;
  longint unsigned                    transfers_done = 0;
  longint unsigned                    transfers_expected;
  longint unsigned                    reads_checked = 0;

  function automatic void next_transfer();
    longint setup;
    longint complete;
    int script_count;
    int expect_count;
    script_count = $fscanf(apb_file, "%d %d %h %h\n", setup, next_write, next_address, next_data);
    expect_count =
        $fscanf(apb_expect_file, "%d %d %h %h\n", complete, next_error, next_read_data, next_mask);
    next_valid = script_count == 4 && expect_count == 4;
    if (next_valid) begin
      if (setup < 0 || (transfers_read != 0 && setup <= next_complete) || complete < setup + 1)
        fail($sformatf(
             "apb.txt: transfer %0d at clock %0d out of order or completing at %0d",
             transfers_read + 1,
             setup,
             complete
             ));
      transfers_read++;
      next_setup = setup;
      next_complete = complete;
      return;
    end
    if (script_count > 0 || expect_count > 0 || !$feof(apb_file) || !$feof(apb_expect_file))
      fail($sformatf(
           "apb.txt and apb_expect.txt disagree or do not parse at transfer %0d", transfers_read + 1
           ));
  endfunction

  function automatic string transfer_text();
    if (current_write)
      return $sformatf(
          "apb write %03h data %08h set up at clock %0d",
          current_address,
          current_data,
          current_setup
      );
    return $sformatf("apb read %03h set up at clock %0d", current_address, current_setup);
  endfunction

  task automatic drive_apb();
    if (phase == Idle && next_valid && clock > next_setup)
      fail($sformatf("apb transfer set up at clock %0d could not start in its clock", next_setup));
    if (phase == Idle && next_valid && clock == next_setup) begin
      current_setup = next_setup;
      current_write = next_write;
      current_address = next_address;
      current_data = next_data;
      current_complete = next_complete;
      current_error = next_error;
      current_read_data = next_read_data;
      current_mask = next_mask;
      phase = Setup;
      next_transfer();
    end else if (phase == Setup) begin
      phase = Access;
    end
    psel = phase != Idle;
    penable = phase == Access;
    pwrite = phase != Idle && current_write != 0;
    paddr = phase != Idle ? current_address : '0;
    pwdata = phase != Idle && current_write != 0 ? current_data : '0;
  endtask

  // response in the access phase, and PRDATA and PSLVERR zero in every other clock
  task automatic check_apb();
    if (phase == Access) begin
      if (pready === 1'b1) begin
        if (clock != current_complete)
          mismatch($sformatf(
                   "%s: pready in clock %0d, expected in clock %0d",
                   transfer_text(),
                   clock,
                   current_complete
                   ));
        if (pslverr !== current_error[0])
          mismatch($sformatf("%s: pslverr %b, expected %0d", transfer_text(), pslverr, current_error
                   ));
        if ((prdata & current_mask) !== (current_read_data & current_mask))
          mismatch($sformatf(
                   "%s: prdata %08h, expected %08h under mask %08h",
                   transfer_text(),
                   prdata,
                   current_read_data,
                   current_mask
                   ));
        if (!current_write && current_mask != 0) reads_checked++;
        transfers_done++;
        phase = Idle;
      end else if (clock >= current_complete) begin
        // the transfer is dropped so that the transfers after it keep their clocks
        mismatch($sformatf(
                 "%s: pready %b in clock %0d, where it must complete; abandoned",
                 transfer_text(),
                 pready,
                 clock
                 ));
        transfers_done++;
        phase = Idle;
      end
    end else if (prdata !== '0 || pslverr !== 1'b0) begin
      mismatch($sformatf("prdata %08h pslverr %b outside an access phase", prdata, pslverr));
    end
  endtask

  // video output against video_out.txt and video_out.hex
  int              output_file = 0;
  int              output_beat_file = 0;
  bit              record_valid = 1'b0;
  longint          record_start;
  longint          record_stop;
  longint          record_hsync;
  int              record_vsync;
  longint          record_de_start;
  longint          record_de_end;
  int              record_pixels;
  longint          covered = 0;
  int              last_vsync = 0;
  int              output_frame = -1;
  int              active_line = -1;
  int              beat = 0;
  longint unsigned records_read = 0;
  longint unsigned records_expected;
  longint unsigned output_beats_read = 0;
  longint unsigned output_beats_expected;
  longint unsigned pixels_checked = 0;
  longint unsigned pixels_skipped = 0;
  longint unsigned lines_checked = 0;

  function automatic void next_output_record();
    int count;
    count = $fscanf(
        output_file,
        "%d %d %d %d %d %d %d\n",
        record_start,
        record_stop,
        record_hsync,
        record_vsync,
        record_de_start,
        record_de_end,
        record_pixels
    );
    if (count != 7) begin
      if (count > 0 || !$feof(output_file))
        fail($sformatf("video_out.txt: record %0d does not parse", records_read + 1));
      fail($sformatf("video_out.txt ends at clock %0d", covered));
    end
    if (record_start != covered || record_stop <= record_start || record_pixels < NoPixels ||
        record_pixels > NotSpecified)
      fail($sformatf(
           "video_out.txt: record %0d from %0d to %0d is malformed or leaves a gap",
           records_read + 1,
           record_start,
           record_stop
           ));
    records_read++;
    covered = record_stop;
    if (record_vsync != 0 && last_vsync == 0) begin
      output_frame++;
      active_line = -1;
      $display("gls: output frame %0d starts at clock %0d", output_frame, record_start);
    end
    last_vsync = record_vsync;
    if (record_de_end > record_de_start) begin
      active_line++;
      if (record_pixels == Checked) lines_checked++;
    end
    beat = 0;
    record_valid = 1'b1;
  endfunction

  function automatic string place(input longint offset);
    return $sformatf(
        "output frame %0d, line record at %0d (active line %0d), offset %0d",
        output_frame,
        record_start,
        active_line,
        offset
    );
  endfunction

  task automatic check_output_pixels(input longint offset);
    logic [BeatWidth-1:0] expected;
    logic [ChannelWidth-1:0] want;
    logic [ChannelWidth-1:0] seen;
    if ($fscanf(output_beat_file, "%h\n", expected) != 1)
      fail($sformatf("video_out.hex ends after %0d beats", output_beats_read));
    output_beats_read++;
    for (int lane = 0; lane < Ppc; lane++) begin
      for (int channel = 0; channel < Channels; channel++) begin
        want = expected[lane*PixelWidth+(Channels-1-channel)*ChannelWidth+:ChannelWidth];
        seen = out_pixel[lane*PixelWidth+(Channels-1-channel)*ChannelWidth+:ChannelWidth];
        if (seen !== want)
          mismatch($sformatf(
                   "%s: x %0d channel %0d expected %02h seen %02h",
                   place(
                       offset
                   ),
                   beat * Ppc + lane,
                   channel,
                   want,
                   seen
                   ));
      end
    end
    pixels_checked += Ppc;
  endtask

  task automatic check_output();
    longint offset;
    logic   hsync;
    logic   de;
    while (!record_valid || clock >= record_stop) next_output_record();
    offset = clock - record_start;
    if (offset > OffsetLimit) offset = OffsetLimit;
    hsync = offset < record_hsync;
    de = offset >= record_de_start && offset < record_de_end;
    if (out_hsync !== hsync || out_vsync !== record_vsync[0] || out_de !== de)
      mismatch($sformatf(
               "%s: de %b hsync %b vsync %b, expected de %b hsync %b vsync %0d",
               place(
                   offset
               ),
               out_de,
               out_hsync,
               out_vsync,
               de,
               hsync,
               record_vsync
               ));
    if (de && record_pixels == Checked) check_output_pixels(offset);
    else if (de) pixels_skipped += Ppc;
    if (de) beat++;
  endtask

  // interrupt levels of irq.txt, x not checked
  int              irq_file = 0;
  logic            irq_level = 1'bx;
  bit              irq_next_valid = 1'b0;
  longint          irq_next_start = 0;
  logic            irq_next_level;
  longint          irq_last_start = -1;
  longint unsigned irq_records_read = 0;
  longint unsigned irq_records_expected;
  longint unsigned irq_checked = 0;

  function automatic void next_irq_record();
    int count;
    longint start;
    logic level;
    count = $fscanf(irq_file, "%d %b\n", start, level);
    irq_next_valid = count == 2;
    if (!irq_next_valid) begin
      if (count > 0 || !$feof(irq_file))
        fail($sformatf("irq.txt: record %0d does not parse", irq_records_read + 1));
      return;
    end
    if (irq_records_read == 0 ? start != 0 : start <= irq_last_start)
      fail($sformatf("irq.txt: record at clock %0d out of order", start));
    irq_records_read++;
    irq_last_start = start;
    irq_next_start = start;
    irq_next_level = level;
  endfunction

  task automatic check_irq();
    while (irq_next_valid && irq_next_start <= clock) begin
      irq_level = irq_next_level;
      next_irq_record();
    end
    if (irq_level !== 1'bx) begin
      irq_checked++;
      if (irq !== irq_level) mismatch($sformatf("irq_o %b, expected %b", irq, irq_level));
    end
  endtask

  // known from the clock in which the first reset falls, and idle in every reset
  task automatic check_control();
    if (^control === 1'bx)
      mismatch($sformatf(
               "control output unknown: de %b hsync %b vsync %b irq %b pready %b pslverr %b",
               out_de,
               out_hsync,
               out_vsync,
               irq,
               pready,
               pslverr
               ));
    else known_clocks++;
    if (in_reset(clock)) begin
      reset_clocks++;
      if ({out_de, out_hsync, out_vsync, irq} !== '0 || apb_rsp !== '0 || out_pixel !== '0)
        mismatch($sformatf(
                 "output not idle in reset: de %b hsync %b vsync %b irq %b apb %h pixel %h",
                 out_de,
                 out_hsync,
                 out_vsync,
                 irq,
                 apb_rsp,
                 out_pixel
                 ));
    end
    if (out_de === 1'b0 && out_pixel !== '0)
      mismatch($sformatf("out_pixel_o %h with out_de_o low", out_pixel));
  endtask

  // case files
  task automatic check_build();
    string build;
    if (!$value$plusargs("build=%s", build)) fail("no +build");
    if (plusarg_count(
            "ppc"
        ) != Ppc || plusarg_count(
            "max_width"
        ) != MaxWidth || plusarg_count(
            "max_height"
        ) != MaxHeight || plusarg_count(
            "ring_lines"
        ) != RingLines)
      fail($sformatf("case build %s is not the synthesized default", build));
  endtask

  task automatic load_resets(input longint unsigned count);
    int file;
    longint fall;
    longint rise;
    longint last_rise;
    file = open_file("reset.txt");
    last_rise = -1;
    while ($fscanf(
        file, "%d %d\n", fall, rise
    ) == 2) begin
      if (fall <= last_rise || rise <= fall)
        fail($sformatf("reset.txt: reset %0d to %0d out of order", fall, rise));
      reset_fall.push_back(fall);
      reset_rise.push_back(rise);
      last_rise = rise;
    end
    if (!$feof(file))
      fail($sformatf("reset.txt: record %0d does not parse", reset_fall.size() + 1));
    if (reset_fall.size() != count)
      fail($sformatf("reset.txt has %0d resets, args.txt says %0d", reset_fall.size(), count));
    $fclose(file);
  endtask

  // Forced ring writes are a port of the ring unit, which the flat netlist does not keep, so
  // limits.txt is only read for its form and the check is left to the RTL run.
  longint unsigned limit_spans = 0;

  task automatic load_limits(input longint unsigned count);
    int file;
    longint start;
    longint stop;
    file = open_file("limits.txt");
    while ($fscanf(file, "%d %d\n", start, stop) == 2) limit_spans++;
    if (!$feof(file)) fail($sformatf("limits.txt: record %0d does not parse", limit_spans + 1));
    if (limit_spans != count)
      fail($sformatf("limits.txt has %0d spans, expect.txt says %0d", limit_spans, count));
    $fclose(file);
  endtask

  task automatic load_case();
    if (!$value$plusargs("case=%s", case_name)) fail("no +case");
    if (!$value$plusargs("case_dir=%s", case_dir)) fail("no +case_dir");
    check_build();
    clocks = plusarg_count("clocks");
    load_resets(plusarg_count("resets"));
    load_limits(plusarg_count("limit_records"));

    lines_expected  = plusarg_count("in_lines");
    beats_expected  = plusarg_count("in_beats");
    video_line_file = open_file("video_in.txt");
    video_beat_file = open_file("video_in.hex");
    next_input_line();

    transfers_expected = plusarg_count("transfers");
    apb_file = open_file("apb.txt");
    apb_expect_file = open_file("apb_expect.txt");
    next_transfer();

    records_expected = plusarg_count("out_records");
    output_beats_expected = plusarg_count("out_beats");
    output_file = open_file("video_out.txt");
    output_beat_file = open_file("video_out.hex");

    irq_records_expected = plusarg_count("irq_records");
    irq_file = open_file("irq.txt");
    next_irq_record();
  endtask

  // every file read to its end
  task automatic finish_run();
    longint start;
    longint stop;
    logic [BeatWidth-1:0] extra;
    if (line_valid && line_end > clocks)
      fail($sformatf("video_in.txt: line at clock %0d runs past the end", line_start));
    if (line_valid) next_input_line();
    if (line_valid) fail($sformatf("video_in.txt: line at clock %0d never driven", line_start));
    if (lines_read != lines_expected || beats_read != beats_expected)
      fail($sformatf(
           "%0d input lines and %0d beats driven, args.txt says %0d and %0d",
           lines_read,
           beats_read,
           lines_expected,
           beats_expected
           ));
    if ($fscanf(video_beat_file, "%h\n", extra) == 1) fail("video_in.hex has beats left");

    if (phase != Idle) fail($sformatf("%s still open at the end", transfer_text()));
    if (next_valid) fail($sformatf("apb transfer set up at clock %0d never started", next_setup));
    if (transfers_done != transfers_expected)
      fail($sformatf(
           "%0d transfers completed, args.txt says %0d", transfers_done, transfers_expected));

    if (covered != clocks)
      fail($sformatf("video_out.txt covers clocks to %0d of %0d", covered, clocks));
    if ($fscanf(output_file, "%d %d", start, stop) > 0 || !$feof(output_file))
      fail("video_out.txt has records past the end");
    if ($fscanf(output_beat_file, "%h\n", extra) == 1) fail("video_out.hex has beats left");
    if (records_read != records_expected || output_beats_read != output_beats_expected)
      fail($sformatf(
           "%0d output records and %0d beats read, expect.txt says %0d and %0d",
           records_read,
           output_beats_read,
           records_expected,
           output_beats_expected
           ));

    if (irq_next_valid)
      fail($sformatf("irq.txt: record at clock %0d past the end", irq_next_start));
    if (irq_records_read != irq_records_expected)
      fail($sformatf(
           "irq.txt has %0d records, expect.txt says %0d", irq_records_read, irq_records_expected));

    $display("gls: %0d output lines and %0d pixels checked, %0d pixels not specified",
             lines_checked, pixels_checked, pixels_skipped);
    $display("gls: %0d apb transfers, %0d reads checked, irq_o checked in %0d clocks",
             transfers_done, reads_checked, irq_checked);
    $display("gls: control outputs unknown in %0d of the %0d clocks sampled before the first reset",
             unknown_before_reset, sampled_before_reset);
    $display("gls: control outputs known in %0d of %0d clocks from clock %0d, %0d clocks in reset",
             known_clocks, clocks - ResetFall, ResetFall, reset_clocks);
    $display("gls: forced ring writes not watched, %0d spans of limits.txt left to the RTL run",
             limit_spans);
    if (errors != 0) fail($sformatf("%0d mismatches, first at %s", errors, first_error));
    $display("PASS gls");
    $finish;
  endtask

  initial begin
    load_case();
    loaded = 1'b1;
    $display("gls: case %s, %0d clocks, %0d resets", case_name, clocks, reset_fall.size());
  end

  // inputs of clock t, 1 ns after its edge as if from flops
  always @(posedge clk) begin
    #(InputDelay);
    if (loaded) begin
      if (clock >= ResetFall) rst_n = !in_reset(clock);
      drive_video();
      drive_apb();
    end
  end

  // outputs of clock t, in the middle of the clock
  always @(negedge clk) begin
    if (loaded && clock < ResetFall) begin
      sampled_before_reset++;
      if (^control === 1'bx) unknown_before_reset++;
    end
    if (loaded && clock >= ResetFall) begin
      check_control();
      check_apb();
      if (clock >= 0) begin
        check_output();
        check_irq();
      end
      if (clock == clocks - 1) finish_run();
    end
  end

endmodule
