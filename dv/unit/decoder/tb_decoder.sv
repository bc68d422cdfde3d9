module tb_decoder
  import gfbc_pkg::*;
#(
    parameter int unsigned PPC = 4,
    parameter int unsigned MAX_WIDTH = 720,
    parameter int unsigned MAX_HEIGHT = 64
);

  localparam gfbc_cfg_t Cfg = '{
      pixels_per_clk: PPC,
      lloyd_iters: GfbcCfgDefault.lloyd_iters,
      max_width: MAX_WIDTH,
      max_height: MAX_HEIGHT,
      write_fifo_depth: GfbcCfgDefault.write_fifo_depth
  };

  localparam int unsigned Pitch = row_pitch(Cfg);
  localparam int unsigned Rows = block_rows(Cfg);
  localparam int unsigned Words = Pitch * Rows;
  localparam int unsigned MaxErrors = 20;

  // clocks in which the unit stays in reset after rst_n rises
  localparam int unsigned ResetLag = 1;

  // reaction windows after the event, in clocks
  localparam int unsigned CancelWindow = 4;
  localparam int unsigned UnderrunWindow = 4;
  localparam int unsigned StaleCancelWindow = 3;

  typedef pixel_t [PPC-1:0] beat_t;
  typedef logic [BlockPixels*PixelWidth-1:0] block_pixels_t;

  typedef enum int unsigned {
    AbandonVsync,
    AbandonHandover
  } abandon_e;

  typedef struct {
    fetch_cmd_t  command;
    int unsigned row;
    abandon_e    reason;
  } command_t;

  typedef struct {
    logic   bank;
    longint first;
    longint last;
    logic   seen;
    string  reason;
  } window_t;

  typedef struct {
    beat_t       pixels;
    int unsigned line;
    int unsigned beat;
  } beat_record_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n;
  logic power_on_n = 1'b1;
  logic started = 1'b0;
  logic test_reset_n = 1'b1;

  always #5 clk = !clk;

  // Checks start after the first clock edge of the power-on reset. A reset stage whose random
  // initial value is zero sees no falling edge of rst_n, so in simulation its unit is cleared
  // only at that edge, although the clear is a level in silicon.
  initial begin
    #1 power_on_n = 1'b0;
    #5 started = 1'b1;
    #25 power_on_n = 1'b1;
  end

  assign rst_n = power_on_n && test_reset_n;

  // the scoreboard and the fetch stand-in leave reset with the unit
  logic [ResetLag-1:0] reset_release = '0;
  logic                unit_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_release <= '0;
    else reset_release <= ResetLag'({reset_release, 1'b1});
  end

  assign unit_rst_n = reset_release[ResetLag-1];

  // design under test
  scan_settings_t           settings = '0;
  logic                     scan_de;
  logic                     scan_hsync;
  logic                     scan_vsync;
  logic                     fetch_valid;
  logic                     fetch_ready;
  fetch_cmd_t               fetch;
  logic           [    1:0] cancel;
  logic                     data_valid;
  fetch_data_t              data;
  int unsigned              data_command;
  logic                     out_de;
  logic                     out_hsync;
  logic                     out_vsync;
  pixel_t         [PPC-1:0] out_pixel;
  logic                     underrun;

  gfbc_decoder #(
      .Cfg(Cfg)
  ) u_decoder (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .settings_i   (settings),
      .scan_de_i    (scan_de),
      .scan_hsync_i (scan_hsync),
      .scan_vsync_i (scan_vsync),
      .fetch_valid_o(fetch_valid),
      .fetch_ready_i(fetch_ready),
      .fetch_o      (fetch),
      .cancel_o     (cancel),
      .data_valid_i (data_valid),
      .data_i       (data),
      .out_de_o     (out_de),
      .out_hsync_o  (out_hsync),
      .out_vsync_o  (out_vsync),
      .out_pixel_o  (out_pixel),
      .underrun_o   (underrun)
  );

  tb_decoder_scan u_scan (
      .clk_i  (clk),
      .de_o   (scan_de),
      .hsync_o(scan_hsync),
      .vsync_o(scan_vsync)
  );

  tb_decoder_fetch #(
      .Words(Words)
  ) u_fetch (
      .clk_i         (clk),
      .rst_ni        (unit_rst_n),
      .fetch_valid_i (fetch_valid),
      .fetch_ready_o (fetch_ready),
      .fetch_i       (fetch),
      .cancel_i      (cancel),
      .data_valid_o  (data_valid),
      .data_o        (data),
      .data_command_o(data_command)
  );

  // frame store words and their decoded pixels
  word_t         image      [Words];
  block_pixels_t decoded    [Words];

  int unsigned   errors = 0;
  longint        clock = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxErrors) $display("ERROR %0t: %s", $time, message);
  endfunction

  // scan state of the frame
  logic           vsync_previous;
  logic           hsync_previous;
  logic           frame_start_q;
  logic           frame_live;
  scan_settings_t frame;
  int unsigned    blocks_per_row;
  int unsigned    block_row_count;
  int unsigned    line_number;
  int unsigned    beat_number;
  logic           line_has_beats;

  // row cache state of each bank
  int             row_of_bank                  [2];
  int             command_of_bank              [2];
  int unsigned    stored                       [2];
  logic           handed                       [2];
  int unsigned    frozen                       [2];
  longint         handover_clock               [2];

  command_t       commands_expected            [$];
  command_t       commands_abandoned           [$];
  window_t        cancel_windows               [$];
  window_t        underrun_windows             [$];
  beat_record_t   beats_expected               [$];
  int unsigned    takes;
  logic           fetch_waiting_q;
  fetch_cmd_t     fetch_q;
  logic           fetch_valid_previous;
  fetch_cmd_t     fetch_previous;

  // coverage of the scenarios
  int unsigned    beats_checked = 0;
  int unsigned    lanes_reserved = 0;
  int unsigned    lanes_outside = 0;
  int unsigned    lanes_missing = 0;
  int unsigned    underruns_seen = 0;
  int unsigned    boundary_words = 0;
  int unsigned    stale_vsync_takes = 0;
  int unsigned    stale_handover_takes = 0;
  int unsigned    stale_vsync_presented = 0;
  int unsigned    stale_handover_presented = 0;
  int unsigned    frames_started = 0;

  function automatic fetch_cmd_t row_command(int unsigned row);
    return
    '{bank: 1'(row % 2), base: mem_addr_t'(row * Pitch), count: BlockCoordWidth'(blocks_per_row)}
    ;
  endfunction

  function automatic void clear_banks();
    for (int bank = 0; bank < 2; bank++) begin
      row_of_bank[bank] = -1;
      command_of_bank[bank] = -1;
      stored[bank] = 0;
      handed[bank] = 1'b0;
      frozen[bank] = 0;
      handover_clock[bank] = -1;
    end
  endfunction

  function automatic void expect_window(ref window_t windows[$], input logic bank,
                                        input int unsigned length, input string reason);
    windows.push_back('{bank: bank, first: clock + 1, last: clock + longint'(length),
                      seen: 1'b0, reason: reason});
  endfunction

  // a command taken after it was abandoned must be the one presented since then
  function automatic void abandon(command_t command, abandon_e reason);
    logic presented;
    presented = (fetch_valid && fetch == command.command)
        || (fetch_valid_previous && fetch_previous == command.command);
    if (!presented) return;
    command.reason = reason;
    commands_abandoned.push_back(command);
    if (reason == AbandonVsync) stale_vsync_presented++;
    else stale_handover_presented++;
  endfunction

  function automatic void fill_bank(int unsigned row);
    int bank;
    bank = row % 2;
    row_of_bank[bank] = row;
    command_of_bank[bank] = -1;
    stored[bank] = 0;
    handed[bank] = 1'b0;
    frozen[bank] = 0;
    commands_expected.push_back('{command: row_command(row), row: row, reason: AbandonVsync});
  endfunction

  function automatic void begin_frame();
    foreach (commands_expected[i]) abandon(commands_expected[i], AbandonVsync);
    commands_expected.delete();
    clear_banks();
    frames_started++;
    frame = settings;
    frame_live = settings.enable;
    blocks_per_row = ceil_div(int'(settings.width), BlockCols);
    block_row_count = ceil_div(int'(settings.height), 2);
    if (frame_live) begin
      fill_bank(0);
      if (block_row_count >= 2) fill_bank(1);
    end
  endfunction

  function automatic void release_row(int unsigned row);
    int bank;
    bank = row % 2;
    if (row + 2 < block_row_count) begin
      fill_bank(row + 2);
    end else begin
      row_of_bank[bank] = -1;
      handed[bank] = 1'b0;
    end
  endfunction

  function automatic void handover(int unsigned row);
    int bank;
    bank = row % 2;
    if (row_of_bank[bank] != int'(row)) begin
      fail($sformatf(
           "scoreboard: row %0d handed over while bank %0d holds row %0d",
           row,
           bank,
           row_of_bank[bank]
           ));
      return;
    end
    handed[bank] = 1'b1;
    handover_clock[bank] = clock;
    frozen[bank] = command_of_bank[bank] >= 0 ? stored[bank] : 0;
    if (frozen[bank] < blocks_per_row) begin
      expect_window(underrun_windows, 1'b0, UnderrunWindow, $sformatf("underrun of row %0d", row));
      expect_window(cancel_windows, 1'(bank), CancelWindow, $sformatf("cancel of late row %0d", row
                    ));
      foreach (commands_expected[i]) begin
        if (commands_expected[i].row == row) begin
          abandon(commands_expected[i], AbandonHandover);
          commands_expected.delete(i);
          break;
        end
      end
    end
  endfunction

  function automatic pixel_t expected_pixel(int unsigned line, int unsigned column);
    int unsigned row;
    int unsigned block;
    int unsigned address;
    int          bank;
    if (!frame_live || line >= frame.height || column >= frame.width) begin
      lanes_outside++;
      return settings.fill;
    end
    row   = line / 2;
    bank  = row % 2;
    block = column / BlockCols;
    if (row_of_bank[bank] != int'(row) || !handed[bank]) begin
      fail(
          $sformatf(
          "scoreboard: line %0d scanned while bank %0d holds row %0d", line, bank, row_of_bank[bank]
          ));
      return settings.fill;
    end
    if (block >= frozen[bank]) begin
      lanes_missing++;
      return settings.fill;
    end
    address = row * Pitch + block;
    if (image[address][WordWidth-1]) begin
      lanes_reserved++;
      return settings.fill;
    end
    return decoded[address][((line%2)*BlockCols+column%BlockCols)*PixelWidth+:PixelWidth];
  endfunction

  function automatic void check_windows(ref window_t windows[$], input logic [1:0] pulse,
                                        input string name);
    for (int bank = 0; bank < 2; bank++) begin
      logic matched;
      if (!pulse[bank]) continue;
      matched = 1'b0;
      foreach (windows[i]) begin
        if (windows[i].bank == 1'(bank) && windows[i].first <= clock
            && clock <= windows[i].last) begin
          windows[i].seen = 1'b1;
          matched = 1'b1;
        end
      end
      if (!matched) fail($sformatf("unexpected %s of bank %0d", name, bank));
    end
    for (int i = windows.size() - 1; i >= 0; i--) begin
      if (windows[i].last <= clock) begin
        if (!windows[i].seen)
          fail($sformatf(
               "no %s within %0d clocks", windows[i].reason, windows[i].last - windows[i].first + 1
               ));
        windows.delete(i);
      end
    end
  endfunction

  function automatic void take_command();
    int unsigned command;
    int          found;
    command = takes++;
    if (commands_expected.size() != 0 && commands_expected[0].command == fetch) begin
      int bank;
      bank = fetch.bank;
      if (row_of_bank[bank] == int'(commands_expected[0].row) && !handed[bank])
        command_of_bank[bank] = int'(command);
      void'(commands_expected.pop_front());
      return;
    end
    found = -1;
    foreach (commands_abandoned[i]) if (commands_abandoned[i].command == fetch) found = i;
    if (found < 0) begin
      fail($sformatf(
           "unexpected fetch command bank %0d base %0d count %0d",
           fetch.bank,
           fetch.base,
           fetch.count
           ));
      return;
    end
    if (commands_abandoned[found].reason == AbandonVsync) stale_vsync_takes++;
    else stale_handover_takes++;
    expect_window(
        cancel_windows, fetch.bank, StaleCancelWindow, $sformatf(
        "cancel after the abandoned command of row %0d was taken", commands_abandoned[found].row));
    commands_abandoned.delete(found);
  endfunction

  // scoreboard, from the port values of each clock
  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      vsync_previous = 1'b0;
      hsync_previous = 1'b0;
      frame_start_q = 1'b0;
      frame_live = 1'b0;
      frame = '0;
      blocks_per_row = 0;
      block_row_count = 0;
      line_number = 0;
      beat_number = 0;
      line_has_beats = 1'b0;
      clear_banks();
      commands_expected.delete();
      commands_abandoned.delete();
      cancel_windows.delete();
      underrun_windows.delete();
      takes = 0;
      fetch_waiting_q = 1'b0;
      fetch_valid_previous = 1'b0;
      fetch_previous = '0;
    end else begin
      logic vsync_rise;
      logic hsync_rise;
      clock++;
      vsync_rise = scan_vsync && !vsync_previous;
      hsync_rise = scan_hsync && !hsync_previous;

      // held command
      if (fetch_waiting_q && (!fetch_valid || fetch != fetch_q))
        fail("fetch command changed or withdrawn before it was taken");

      if (frame_start_q) begin
        begin_frame();
        frame_start_q = 1'b0;
      end

      // line end
      if (vsync_rise || hsync_rise) begin
        if (line_has_beats) begin
          if (hsync_rise && !vsync_rise && frame_live && line_number < frame.height
              && (line_number % 2 == 1 || line_number == frame.height - 1))
            release_row(line_number / 2);
          line_number++;
        end
        line_has_beats = 1'b0;
        beat_number = 0;
      end
      if (vsync_rise) begin
        line_number   = 0;
        frame_start_q = 1'b1;
        expect_window(cancel_windows, 1'b0, CancelWindow, "cancel at scan VSYNC");
        expect_window(cancel_windows, 1'b1, CancelWindow, "cancel at scan VSYNC");
      end

      // beat
      if (scan_de) begin
        beat_record_t record;
        if (!line_has_beats) begin
          line_has_beats = 1'b1;
          if (frame_live && line_number < frame.height && line_number % 2 == 0)
            handover(line_number / 2);
        end
        for (int lane = 0; lane < PPC; lane++)
        record.pixels[lane] = expected_pixel(line_number, beat_number * PPC + lane);
        record.line = line_number;
        record.beat = beat_number;
        beats_expected.push_back(record);
        beat_number++;
      end

      // fetched word
      if (data_valid) begin
        int bank;
        bank = data.bank;
        if (row_of_bank[bank] >= 0 && !handed[bank] && command_of_bank[bank] == int'(data_command))
        begin
          if (int'(data.word) != int'(stored[bank]))
            fail($sformatf("word %0d of bank %0d arrived out of order", data.word, bank));
          if (stored[bank] < blocks_per_row) stored[bank]++;
        end
        if (handed[bank] && handover_clock[bank] == clock
            && command_of_bank[bank] == int'(data_command))
          boundary_words++;
      end

      if (fetch_valid && fetch_ready) take_command();

      // only the command presented now can still be taken after it was abandoned
      for (int i = commands_abandoned.size() - 1; i >= 0; i--) begin
        if (!fetch_valid || fetch_ready || fetch != commands_abandoned[i].command)
          commands_abandoned.delete(i);
      end

      check_windows(cancel_windows, cancel, "cancel");
      check_windows(underrun_windows, {1'b0, underrun}, "underrun pulse");
      if (underrun) underruns_seen++;

      fetch_waiting_q = fetch_valid && !fetch_ready;
      fetch_q = fetch;
      fetch_valid_previous = fetch_valid;
      fetch_previous = fetch;
      vsync_previous = scan_vsync;
      hsync_previous = scan_hsync;
    end
  end

  // output timing and pixels
  logic [2:0] history[ScanLatency];

  always @(posedge clk iff started) begin
    if (!unit_rst_n) begin
      if (out_de || out_hsync || out_vsync) fail("scan outputs high in reset");
      foreach (history[i]) history[i] <= '0;
      beats_expected.delete();
    end else begin
      if ({out_de, out_hsync, out_vsync} != history[ScanLatency-1])
        fail($sformatf(
             "out de, hsync, vsync %b, expected %b",
             {
               out_de, out_hsync, out_vsync
             },
             history[ScanLatency-1]
             ));
      if (out_de) begin
        if (beats_expected.size() == 0) begin
          fail("output beat with no scan beat");
        end else begin
          beat_record_t record;
          record = beats_expected.pop_front();
          beats_checked++;
          for (int lane = 0; lane < PPC; lane++) begin
            if (out_pixel[lane] !== record.pixels[lane])
              fail($sformatf(
                   "line %0d beat %0d lane %0d: pixel %06x, expected %06x",
                   record.line,
                   record.beat,
                   lane,
                   out_pixel[lane],
                   record.pixels[lane]
                   ));
          end
        end
      end
      history[0] <= {scan_de, scan_hsync, scan_vsync};
      for (int i = 1; i < ScanLatency; i++) history[i] <= history[i-1];
    end
  end

  // stimulus
  int unsigned pace_max = 1;
  int unsigned stale_delays [] = '{0, 1, 2, 3, 4, 6, 12, 40};

  function automatic scan_settings_t make_settings(logic enable, int unsigned width,
                                                   int unsigned height);
    return
    '{
        enable: enable,
        width: SizeWidth'(width),
        height: SizeWidth'(height),
        fill: pixel_t'($urandom)
    }
    ;
  endfunction

  function automatic int unsigned line_beats_of(scan_settings_t next);
    return ceil_div(int'(next.width), PPC);
  endfunction

  task automatic pace(int unsigned minimum, int unsigned maximum, int unsigned latency);
    u_fetch.pace(minimum, maximum, latency);
    pace_max = maximum;
  endtask

  // the settings change in the clock after the VSYNC rising edge, as the control unit does
  task automatic new_frame(scan_settings_t next);
    int unsigned blank;
    blank = ceil_div(int'(next.width), BlockCols) * (pace_max + 1) + 40;
    u_scan.vsync_rise();
    @(posedge clk);
    settings <= next;
    u_scan.idle(blank);
  endtask

  task automatic scan_frame(scan_settings_t next, int unsigned lines, int unsigned extra_beats,
                            int unsigned gap_percent);
    new_frame(next);
    repeat (lines) u_scan.line(line_beats_of(next) + extra_beats, gap_percent);
    u_scan.idle(6);
  endtask

  task automatic wait_beat(int unsigned line, int unsigned beat);
    do @(negedge clk); while (!(line_number == line && beat_number >= beat));
  endtask

  task automatic random_frame();
    scan_settings_t next;
    next = make_settings(1'b1, $urandom_range(MAX_WIDTH, 1), $urandom_range(24, 1));
    scan_frame(next, next.height + $urandom_range(2), $urandom_range(1), $urandom_range(30));
  endtask

  // words keep arriving one a clock across the handover of a late row
  task automatic late_row_boundary();
    scan_settings_t next;
    int unsigned    beats;
    next  = make_settings(1'b1, MAX_WIDTH, 12);
    beats = line_beats_of(next);
    pace(0, 0, 3);
    new_frame(next);
    repeat (2) u_scan.line(beats, 0);
    u_fetch.hold(1'b1);
    fork
      repeat (10) u_scan.line(beats, 0);
      begin
        wait_beat(3, beats - $urandom_range(12, 4));
        u_fetch.hold(1'b0);
      end
    join
    u_scan.idle(6);
    pace(0, 1, 3);
  endtask

  // a scan VSYNC while rows are still being fetched
  task automatic vsync_in_flight();
    scan_settings_t next;
    int unsigned    beats;
    next  = make_settings(1'b1, MAX_WIDTH, 16);
    beats = line_beats_of(next);
    pace(2, 4, 5);
    new_frame(next);
    repeat (3) u_scan.line(beats, 10);
    u_scan.line(beats / 2, 0);
    u_scan.vsync_rise();
    @(posedge clk);
    settings <= next;
    u_scan.idle(30);
    pace(0, 1, 3);
  endtask

  // the row 2 command waits with fetch_ready low while a scan VSYNC abandons it
  task automatic stale_at_vsync(scan_settings_t next, int unsigned release_delay);
    int unsigned beats;
    beats = line_beats_of(next);
    pace(0, 1, 3);
    new_frame(next);
    repeat (2) u_scan.line(beats, 0);
    u_fetch.hold(1'b1);
    u_scan.line(beats, 0);
    fork
      begin
        repeat (release_delay + 1) @(posedge clk);
        u_fetch.hold(1'b0);
      end
      scan_frame(next, next.height, 0, 0);
    join
  endtask

  // the row 2 command waits with fetch_ready low through the handover of row 2
  task automatic stale_at_handover(int unsigned release_line, int unsigned release_beat);
    scan_settings_t next;
    int unsigned    beats;
    next  = make_settings(1'b1, MAX_WIDTH, 16);
    beats = line_beats_of(next);
    pace(0, 1, 3);
    new_frame(next);
    repeat (2) u_scan.line(beats, 0);
    u_fetch.hold(1'b1);
    fork
      repeat (14) u_scan.line(beats, 0);
      begin
        wait_beat(release_line, release_beat);
        u_fetch.hold(1'b0);
      end
    join
    u_scan.idle(6);
    scan_frame(next, next.height, 0, 0);
  endtask

  task automatic reset_mid_frame();
    scan_settings_t next;
    int unsigned    beats;
    next  = make_settings(1'b1, MAX_WIDTH, 8);
    beats = line_beats_of(next);
    pace(2, 4, 4);
    new_frame(next);
    fork
      repeat (6) u_scan.line(beats, 10);
      begin
        wait_beat(2, $urandom_range(beats - 1));
        @(posedge clk);
        test_reset_n <= 1'b0;
        repeat (2) @(posedge clk);
        test_reset_n <= 1'b1;
      end
    join
    pace(0, 1, 3);
  endtask

  // a VSYNC in the first clock after reset starts a frame
  task automatic vsync_after_reset();
    scan_settings_t next;
    next = make_settings(1'b1, 200, 4);
    @(posedge clk);
    test_reset_n <= 1'b0;
    settings <= next;
    fork
      begin
        u_scan.idle(ResetLag);
        u_scan.vsync_rise();
      end
      begin
        @(posedge clk);
        test_reset_n <= 1'b1;
      end
    join
    u_scan.idle(ceil_div(200, BlockCols) * (pace_max + 1) + 40);
    repeat (4) u_scan.line(line_beats_of(next), 0);
    u_scan.idle(6);
  endtask

  initial begin
    int unsigned    seed;
    string          words_path;
    string          pixels_path;
    scan_settings_t next;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs(
            "words=%s", words_path
        ) || !$value$plusargs(
            "pixels=%s", pixels_path
        )) begin
      $display("FAIL tb_decoder: +words= and +pixels= are required");
      $finish;
    end
    void'($urandom(seed));
    $readmemh(words_path, image);
    $readmemh(pixels_path, decoded);
    u_fetch.load(words_path);
    $display("tb_decoder: PPC %0d, max width %0d, max height %0d, seed %0d", PPC, MAX_WIDTH,
             MAX_HEIGHT, seed);

    wait (started);
    while (!power_on_n) @(posedge clk);
    u_scan.idle(4);

    // beats before any scan VSYNC, then a disabled frame
    settings <= make_settings(1'b1, MAX_WIDTH, 8);
    repeat (2) u_scan.line(12, 0);
    scan_frame(make_settings(1'b0, 200, 6), 7, 1, 10);

    // full width, odd height with a width not a multiple of 8, one block row, random sizes
    pace(0, 1, 3);
    scan_frame(make_settings(1'b1, MAX_WIDTH, 8), 8, 0, 0);
    scan_frame(make_settings(1'b1, 101, 13), 15, 1, 20);
    scan_frame(make_settings(1'b1, 64, 2), 3, 0, 5);
    repeat (4) random_frame();

    // late rows from a slow fetch, then an exact frame
    pace(6, 10, 3);
    scan_frame(make_settings(1'b1, MAX_WIDTH, 12), 12, 0, 0);
    pace(0, 1, 3);
    scan_frame(make_settings(1'b1, MAX_WIDTH, 8), 8, 0, 0);

    late_row_boundary();
    scan_frame(make_settings(1'b1, MAX_WIDTH, 6), 6, 0, 0);

    vsync_in_flight();
    scan_frame(make_settings(1'b1, MAX_WIDTH, 8), 8, 0, 10);

    foreach (stale_delays[i]) begin
      next = make_settings(1'b1, $urandom_range(MAX_WIDTH, MAX_WIDTH / 2), 8);
      stale_at_vsync(next, stale_delays[i]);
    end

    begin
      int unsigned beats;
      beats = ceil_div(MAX_WIDTH, PPC);
      stale_at_handover(5, beats - 8);
      stale_at_handover(4, beats / 2);
      stale_at_handover(5, beats / 2);
    end

    reset_mid_frame();
    u_scan.line(20, 0);
    scan_frame(make_settings(1'b1, MAX_WIDTH, 6), 6, 0, 0);
    vsync_after_reset();
    repeat (2) random_frame();

    // drain
    u_scan.idle(40);
    $display("beats %0d, lanes outside %0d, reserved %0d, missing %0d, frames %0d", beats_checked,
             lanes_outside, lanes_reserved, lanes_missing, frames_started);
    $display("underruns %0d, words at a handover %0d, reads %0d, dropped %0d", underruns_seen,
             boundary_words, u_fetch.reads_issued, u_fetch.reads_dropped);
    $display("abandoned commands presented %0d at VSYNC and %0d at a handover, taken %0d and %0d",
             stale_vsync_presented, stale_handover_presented, stale_vsync_takes,
             stale_handover_takes);
    if (beats_expected.size() != 0)
      fail($sformatf("%0d beats not answered", beats_expected.size()));
    if (cancel_windows.size() != 0 || underrun_windows.size() != 0)
      fail("cancel or underrun still expected at the end");
    if (lanes_reserved == 0 || lanes_outside == 0 || lanes_missing == 0)
      fail("reserved, outside or missing lanes unseen");
    if (underruns_seen == 0 || boundary_words == 0 || u_fetch.reads_dropped == 0)
      fail("underrun, word at a handover or dropped read unseen");
    if (stale_vsync_takes == 0 || stale_handover_takes == 0)
      fail("abandoned command never taken after a VSYNC or a handover");

    if (errors == 0) $display("PASS tb_decoder ppc %0d seed %0d", PPC, seed);
    else $display("FAIL tb_decoder ppc %0d seed %0d: %0d errors", PPC, seed, errors);
    $finish;
  end

  // watchdog
  initial begin
    #(64'd200_000_000);
    $display("FAIL tb_decoder ppc %0d: watchdog", PPC);
    $finish;
  end

  // fetch handshake and reset
  assert property (@(posedge clk) disable iff (!unit_rst_n || !started)
      fetch_valid && !fetch_ready |=> fetch_valid && $stable(
      fetch
  ));
  assert property (@(posedge clk)
      started && !unit_rst_n |-> !fetch_valid && cancel == '0 && !underrun);

endmodule
