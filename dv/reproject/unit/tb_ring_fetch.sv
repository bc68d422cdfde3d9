module tb_ring_fetch
  import gfbc_reproject_pkg::*;
  import tb_ring_fetch_pkg::*;
#(
    parameter int unsigned PPC = 4,
    parameter int unsigned RING_LINES = 32,
    parameter int unsigned MAX_WIDTH = 720,
    parameter int unsigned MAX_HEIGHT = 1200
);

  localparam gfbc_reproject_cfg_t Cfg = '{
      pixels_per_clk: PPC,
      max_width: MAX_WIDTH,
      max_height: MAX_HEIGHT,
      ring_lines: RING_LINES
  };

  localparam int Reach = int'(reach(Cfg));
  localparam int LineDelay = int'(line_delay(Cfg));
  localparam int Ppc = int'(PPC);

  // Input line layout. DE starts 30 to 38 clocks into an active line, moving from line to line,
  // and every line is as short as the timing rules allow for itself and for the line replayed
  // in it LD lines earlier: a front porch of 2, a horizontal blanking of 32 where the next DE
  // starts at 30, and 64 clocks for a blank line.
  localparam int DeStart = 30;
  localparam int DeStartSpread = 9;
  localparam int FrontPorch = 2;
  localparam int LineClocksMinimum = 64;
  localparam int WideFrame = 1920;

  // From the start of input line n + LD as the units see it (one clock after the pins) to the
  // line setup and the first group of output line n, less the first DE offset: O(n) - 41 and
  // O(n) - 21 with O(n) = I(n + LD) + 64.
  localparam int SetupLead = int'(OutputDelay) - int'(PreludeLead) - 1;
  localparam int GroupLead = int'(OutputDelay) - int'(RasterLead) + int'(CoordLatency) - 1;

  localparam int MaxErrors = 30;
  localparam int ResetClocks = 3;
  localparam int WatchdogClocks = 1_000_000;
  localparam int BufferBound = 5;

  typedef struct {
    longint start;
    int     length;
    int     de_start;
    bit     active;
    int     frame;
    int     y;
    longint count;
  } line_t;

  typedef struct {
    int       width;
    int       height;
    int       beats;
    longint   base_count;
    mapping_t map;
    bit       strict;
    string    name;
  } frame_t;

  typedef struct {
    longint clock;
    int     line;
    int     beat;
  } event_t;

  typedef struct {
    longint    due;
    bit        strict;
    int        frame;
    int        line;
    int        beat;
    int        y;
    bit        defined[Channels];
    int        top[Channels];
    int        word[Channels];
    lane_ref_t lane[Channels][Ppc];
    bit        want[Channels][Ppc];
    tap_lane_t tap[Channels][Ppc];
    bit        window_error;
  } expect_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n;
  logic power_on_n = 1'b1;
  logic started = 1'b0;
  logic test_reset_n = 1'b1;
  logic unit_rst_n;

  always #5 clk = !clk;

  // Checks start after the first edge of the power-on reset, because a reset stage whose random
  // initial value is zero sees no falling edge and clears its unit only at that edge.
  initial begin
    #1 power_on_n = 1'b0;
    #5 started = 1'b1;
    #25 power_on_n = 1'b1;
  end

  assign rst_n = power_on_n && test_reset_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) unit_rst_n <= 1'b0;
    else unit_rst_n <= 1'b1;
  end

  // units under test, connected as in the top level
  in_beat_t                                  in_beat = '0;
  pixel_t       [     Ppc-1:0]               in_pixel = '0;
  line_info_t                                line_info = '0;
  coord_group_t                              group = '0;
  coord_lane_t  [Channels-1:0][     Ppc-1:0] lanes = '0;
  ring_read_t   [Channels-1:0][RowBanks-1:0] ring_read;
  ring_data_t   [Channels-1:0][RowBanks-1:0] ring_data;
  logic         [Channels-1:0][RowBanks-1:0] ring_forced;
  logic                                      taps_valid;
  window_t      [Channels-1:0]               windows;
  tap_lane_t    [Channels-1:0][     Ppc-1:0] taps;
  logic                                      window_error;
  logic                                      late;

  gfbc_reproject_ring #(
      .Cfg(Cfg)
  ) u_ring (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .in_beat_i (in_beat),
      .in_pixel_i(in_pixel),
      .line_i    (line_info),
      .read_i    (ring_read),
      .data_o    (ring_data),
      .forced_o  (ring_forced)
  );

  gfbc_reproject_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .group_i       (group),
      .lanes_i       (lanes),
      .read_o        (ring_read),
      .data_i        (ring_data),
      .forced_i      (ring_forced),
      .taps_valid_o  (taps_valid),
      .windows_o     (windows),
      .taps_o        (taps),
      .window_error_o(window_error),
      .late_o        (late)
  );

  // the fetcher never reads a bank taken by a forced write
  always @(posedge clk) begin
    if (started && unit_rst_n) begin
      for (int channel = 0; channel < Channels; channel++) begin
        for (int bank = 0; bank < RowBanks; bank++) begin
          ReadNotForced : assert (!(ring_read[channel][bank].valid && ring_forced[channel][bank]));
        end
      end
    end
  end

  // plan
  int unsigned seed = 1;
  int unsigned salt;
  line_t       lines                  [       $];
  frame_t      frames                 [       $];
  event_t      in_events              [       $];
  event_t      setup_events           [       $];
  event_t      group_events           [       $];
  longint      build_clock;
  longint      build_count;
  int          segment_first;
  longint      reset_fall = -1;
  longint      last_event;

  // state while running
  longint      clock = 0;
  int unsigned errors = 0;
  expect_t     expects                [       $];
  bit          window_defined         [Channels];
  int          window_top             [Channels];
  int          window_word            [Channels];
  bit          strict_region = 1'b0;
  int          buffer_banks           [Channels] [$];
  bit          in_reset_phase = 1'b0;

  // coverage of the run
  int unsigned strict_groups = 0;
  int unsigned loose_groups = 0;
  int unsigned lanes_blended = 0;
  int unsigned lanes_late = 0;
  int unsigned words_compared = 0;
  int unsigned late_groups = 0;
  int unsigned window_groups = 0;
  int unsigned forced_clocks = 0;
  int unsigned forced_stress = 0;
  int unsigned buffer_peak = 0;
  int unsigned buffer_peak_limits = 0;
  int unsigned top_moves = 0;
  int unsigned word_moves = 0;
  int unsigned short_lines = 0;
  int unsigned shortest_line = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxErrors) $display("ERROR clock %0d: %s", clock, message);
  endfunction

  // line stream
  function automatic int line_de_start(int index);
    return DeStart + (index * 5) % DeStartSpread;
  endfunction

  function automatic int line_de_end(line_t line);
    return line.de_start + frames[line.frame].beats;
  endfunction

  function automatic void add_line(bit active, int frame, int y);
    line_t line;
    int index;
    int replayed;
    index = lines.size();
    line.start = build_clock;
    line.active = active;
    line.frame = frame;
    line.y = y;
    line.de_start = active ? line_de_start(index) : 0;
    line.count = active ? build_count : -1;
    if (active) build_count++;
    line.length = LineClocksMinimum;
    if (active) line.length = int'(max2(line.length, line_de_end(line) + FrontPorch));
    replayed = index - LineDelay;
    if (replayed >= segment_first && lines[replayed].active)
      line.length = int'(max2(line.length, line_de_end(lines[replayed]) + FrontPorch));
    // every fifth line one clock longer, as a 120 Hz timing paced on 80 MHz
    if (index % 5 == 4) line.length++;
    if (line.length == LineClocksMinimum) short_lines++;
    if (shortest_line == 0 || line.length < shortest_line) shortest_line = line.length;
    lines.push_back(line);
    build_clock += line.length;
  endfunction

  function automatic void add_frame(string name, mapping_t map, int width, int height,
                                    int vsync_lines, int back_lines, int front_lines);
    frame_t frame;
    frame.name = name;
    frame.width = width;
    frame.height = height;
    frame.beats = (width + Ppc - 1) / Ppc;
    frame.map = map;
    frame.base_count = build_count;
    frame.strict = within_limits(map, Reach, width, height, frame.beats * Ppc);
    frames.push_back(frame);
    repeat (vsync_lines + back_lines) add_line(0, frames.size() - 1, -1);
    for (int y = 0; y < height; y++) add_line(1, frames.size() - 1, y);
    repeat (front_lines) add_line(0, frames.size() - 1, -1);
  endfunction

  function automatic void start_segment(longint first_line_start);
    build_clock   = first_line_start;
    build_count   = 0;
    segment_first = lines.size();
  endfunction

  // close a segment with LD + 2 blank lines and lay out its input beats, line setups and groups
  function automatic void end_segment();
    event_t item;
    repeat (LineDelay + 2) add_line(0, -1, -1);
    for (int n = segment_first; n < lines.size(); n++) begin
      if (!lines[n].active) continue;
      for (int beat = 0; beat < frames[lines[n].frame].beats; beat++) begin
        item.clock = lines[n].start + lines[n].de_start + beat;
        item.line  = n;
        item.beat  = beat;
        in_events.push_back(item);
      end
      if (n + LineDelay >= lines.size()) continue;
      item.clock = lines[n+LineDelay].start + SetupLead + lines[n].de_start;
      item.beat  = 0;
      setup_events.push_back(item);
      for (int beat = 0; beat < frames[lines[n].frame].beats; beat++) begin
        item.clock = lines[n+LineDelay].start + GroupLead + lines[n].de_start + beat;
        item.beat  = beat;
        group_events.push_back(item);
      end
    end
  endfunction

  function automatic void drop_events_from(longint from);
    while (in_events.size() != 0 && in_events[$].clock >= from) void'(in_events.pop_back());
    while (setup_events.size() != 0 && setup_events[$].clock >= from)
    void'(setup_events.pop_back());
    while (group_events.size() != 0 && group_events[$].clock >= from)
    void'(group_events.pop_back());
  endfunction

  // mappings
  function automatic mapping_t identity_map();
    mapping_t map;
    map.kind = MapSmooth;
    map.stress_rows = 0;
    map.center_x = 0;
    map.center_y = 0;
    map.vertical_scale = 1024;
    map.stress_step = 0;
    map.stress_wrap = 1;
    for (int channel = 0; channel < Channels; channel++) begin
      map.hstep[channel] = 2048;
      map.shift_u[channel] = 0;
      map.shift_v[channel] = 0;
      map.tilt[channel] = 0;
      map.zigzag[channel] = 0;
    end
    return map;
  endfunction

  function automatic longint signed_range(longint span);
    return longint'($urandom_range(0, 32'(2 * span))) - span;
  endfunction

  // A smooth mapping drawn at random and redrawn until it keeps the limits.
  function automatic mapping_t smooth_map(int width, int height);
    mapping_t map;
    longint   bases[7] = '{0, 1024, 1536, 2048, 2048, 2560, 3072};
    longint   base;
    for (int attempt = 0; attempt < 200; attempt++) begin
      map = identity_map();
      map.center_x = width / 2 + signed_range(24);
      map.center_y = height / 2;
      map.vertical_scale = 1024 + signed_range(24);
      base = bases[$urandom_range(0, 6)];
      for (int channel = 0; channel < Channels; channel++) begin
        map.hstep[channel] = clamp(base + (channel - 1) * longint'($urandom_range(0, 48)), 0, 3072);
        map.shift_u[channel] = 32 * signed_range(40) + longint'($urandom_range(0, 31));
        map.shift_v[channel] = signed_range(32 * (Reach - 3));
        map.zigzag[channel] = signed_range(2);
        map.tilt[channel] = map.zigzag[channel] inside {-2, 2} ? 0 : signed_range(8);
      end
      if (within_limits(map, Reach, width, height, ((width + Ppc - 1) / Ppc) * Ppc)) return map;
    end
    return identity_map();
  endfunction

  // the largest horizontal and vertical steps, with v turning at every cell boundary
  function automatic mapping_t peak_map(int width);
    mapping_t map;
    map = identity_map();
    map.center_x = width / 2;
    for (int channel = 0; channel < Channels; channel++) begin
      map.hstep[channel]   = 3072;
      map.zigzag[channel]  = channel == 1 ? -2 : 2;
      map.shift_v[channel] = channel == 1 ? 32 : 0;
    end
    return map;
  endfunction

  function automatic mapping_t still_map(int width);
    mapping_t map;
    map = identity_map();
    map.center_x = width / 3;
    for (int channel = 0; channel < Channels; channel++) begin
      map.hstep[channel]   = 0;
      map.zigzag[channel]  = channel == 2 ? -2 : 2;
      map.shift_u[channel] = 32 * channel * 7 + 5;
    end
    return map;
  endfunction

  function automatic mapping_t stress_map(map_kind_e kind, int width, int height, int rows,
                                          int scale);
    mapping_t map;
    map = identity_map();
    map.kind = kind;
    map.stress_rows = rows;
    map.stress_step = 2048 * scale;
    map.stress_wrap = 32 * width;
    map.center_x = width / 2;
    map.center_y = height / 2;
    if (kind == MapBackward) map.shift_u = '{32 * width, 32 * width - 40, 32 * width - 7};
    return map;
  endfunction

  function automatic int pick_width();
    int widths[4] = '{320, 330, 344, 352};
    return widths[$urandom_range(0, 3)];
  endfunction

  function automatic int pick_height();
    return RING_LINES <= 16 ? 40 + 7 * $urandom_range(0, 1) : 48 + 13 * $urandom_range(0, 1);
  endfunction

  function automatic void add_smooth(string name, int width = 0, int front_lines = 1);
    int height;
    if (width == 0) width = pick_width();
    height = pick_height();
    add_frame(name, smooth_map(width, height), width, height, 1, 1, front_lines);
  endfunction

  function automatic void add_stress(string name, map_kind_e kind, bit upper_half, int scale = 1,
                                     int width = 0);
    int height;
    if (width == 0) width = pick_width();
    height = pick_height();
    add_frame(name, stress_map(kind, width, height, upper_half ? height / 2 : height, scale), width,
              height, 1, 1, 1);
  endfunction

  function automatic void build_plan();
    int width;
    int height;
    int last;
    start_segment(20);
    repeat (2) add_line(0, -1, -1);
    width  = 330;
    height = pick_height();
    add_frame("identity", identity_map(), width, height, 1, 1, 2);
    add_frame("peak steps", peak_map(width), width, height, 1, 1, 1);
    // a front porch past LD lines, so that its last lines and the next frame's vertical
    // blanking take 64 clocks
    add_frame("still columns", still_map(width), width, height, 1, 1, LineDelay + 3);
    if (MAX_WIDTH >= WideFrame) begin
      add_frame("peak steps wide", peak_map(WideFrame), WideFrame, pick_height(), 1, 1, 1);
      add_smooth("smooth wide", WideFrame);
      add_stress("scale 8 wide upper half", MapWrap, 1, 8, WideFrame);
      add_smooth("after scale 8 wide", WideFrame, LineDelay + 3);
    end
    add_smooth("smooth 1");
    add_smooth("smooth 2");
    add_stress("scale 4", MapWrap, 0, 4);
    add_smooth("after scale 4");
    add_stress("scale 8 upper half", MapWrap, 1, 8);
    add_smooth("after scale 8");
    add_stress("backward upper half", MapBackward, 1);
    add_smooth("after backward");
    add_stress("steep v", MapSteep, 0);
    add_smooth("after steep v");
    add_stress("out of reach upper half", MapReach, 1);
    add_smooth("after out of reach");
    add_stress("void cells", MapVoid, 0);
    add_smooth("after void cells");
    add_stress("scale 4 with reset", MapWrap, 0, 4);
    last = frames.size() - 1;
    end_segment();

    // reset in mid-line of the last frame, with reads in flight
    foreach (group_events[index]) begin
      if (lines[group_events[index].line].frame == last &&
          lines[group_events[index].line].y == frames[last].height / 3 &&
          group_events[index].beat == frames[last].beats / 2) begin
        reset_fall = group_events[index].clock;
        break;
      end
    end
    if (reset_fall < 0) $fatal(1, "tb_ring_fetch: no group for the reset in mid-line");
    drop_events_from(reset_fall);

    // the first input line after the reset starts in the first clock out of reset
    start_segment(reset_fall + ResetClocks + 1);
    add_smooth("first after reset");
    add_frame("peak after reset", peak_map(330), 330, pick_height(), 1, 1, 1);
    end_segment();

    last_event = group_events[$].clock + LookaheadClocks + 64;
  endfunction

  // reference window of one channel, updated beat by beat
  function automatic void update_window(int channel, lane_ref_t lane[Ppc], int y, bit first_beat);
    int column_low;
    int row_low;
    int row_high;
    int top;
    int word;
    bit any;
    any = 0;
    column_low = 0;
    row_low = 0;
    row_high = 0;
    for (int lane_index = 0; lane_index < Ppc; lane_index++) begin
      if (lane[lane_index].kind == LaneVoid) continue;
      if (!any || lane[lane_index].col < column_low) column_low = lane[lane_index].col;
      if (!any || lane[lane_index].row < row_low) row_low = lane[lane_index].row;
      if (!any || lane[lane_index].row_next > row_high) row_high = lane[lane_index].row_next;
      any = 1;
    end
    if (first_beat) window_defined[channel] = 0;
    if (!any) return;
    word = column_low >> WordShift;
    if (!window_defined[channel]) top = row_low;
    else if (row_low < window_top[channel]) top = row_low;
    else if (row_high > window_top[channel] + 2) top = row_high - 2;
    else top = window_top[channel];
    top = int'(clamp(top, y - Reach, y + Reach - 1));
    if (window_defined[channel] && top != window_top[channel]) top_moves++;
    if (window_defined[channel] && word != window_word[channel]) word_moves++;
    window_defined[channel] = 1;
    window_top[channel] = top;
    window_word[channel] = word;
  endfunction

  // drive one group and queue what the fetcher must show 16 clocks later
  task automatic drive_group(event_t item);
    frame_t frame;
    line_t line;
    expect_t entry;
    lane_ref_t lane;
    coord_lane_t record;
    bit fits;
    line  = lines[item.line];
    frame = frames[line.frame];
    group <= '{
        valid: 1'b1,
        first: item.beat == 0,
        last: item.beat == frame.beats - 1,
        y: row_t'(line.y),
        width: size_t'(frame.width),
        ring_base: ring_pos_t'(frame.base_count % RING_LINES)
    };
    entry.due = clock + LookaheadClocks;
    entry.strict = frame.strict;
    entry.frame = line.frame;
    entry.line = item.line;
    entry.beat = item.beat;
    entry.y = line.y;
    entry.window_error = 0;
    for (int channel = 0; channel < Channels; channel++) begin
      for (int lane_index = 0; lane_index < Ppc; lane_index++) begin
        lane = classify(
            frame.map,
            Reach,
            frame.width,
            frame.height,
            line.y,
            item.beat * Ppc + lane_index,
            channel
        );
        entry.lane[channel][lane_index] = lane;
        if (frame.strict && lane.kind == LaneRange)
          fail($sformatf(
               "reference fills line %0d column %0d for reach within the limits",
               line.y,
               item.beat * Ppc + lane_index
               ));
        record.kind = lane.kind;
        record.col = column_t'(lane.col);
        record.col_edge = lane.col_next == lane.col;
        record.frac_x = frac_t'(lane.su);
        record.row = row_t'(lane.row);
        record.row_edge = lane.row_next == lane.row;
        record.frac_y = frac_t'(lane.sv);
        lanes[channel][lane_index] <= record;
      end
      update_window(channel, entry.lane[channel], line.y, item.beat == 0);
      entry.defined[channel] = window_defined[channel];
      entry.top[channel] = window_top[channel];
      entry.word[channel] = window_word[channel];
      for (int lane_index = 0; lane_index < Ppc; lane_index++) begin
        lane = entry.lane[channel][lane_index];
        entry.want[channel][lane_index] = 0;
        entry.tap[channel][lane_index] = '0;
        if (lane.kind != LaneBlend) continue;
        fits = lane.row >= window_top[channel] && lane.row_next <= window_top[channel] + 2 &&
            lane.col_next <= 16 * window_word[channel] + 31;
        if (!fits) begin
          entry.window_error = 1;
          continue;
        end
        entry.want[channel][lane_index] = 1;
        entry.tap[channel][lane_index] = '{
            blend: 1'b1,
            row_top: WindowRowWidth'(lane.row - window_top[channel]),
            row_step: lane.row_next != lane.row,
            col_left: WindowColWidth'(lane.col - 16 * window_word[channel]),
            col_step: lane.col_next != lane.col,
            frac_x: frac_t'(lane.su),
            frac_y: frac_t'(lane.sv)
        };
      end
    end
    expects.push_back(entry);
  endtask

  function automatic channel_t window_value(int channel, int row, int column);
    word_t word;
    word = windows[channel][row][column/WordPixels];
    return word[(column%WordPixels)*ChannelWidth+:ChannelWidth];
  endfunction

  function automatic channel_t frame_value(frame_t frame, int channel, int row, int column);
    return source_value(frame.base_count + row, column, channel, salt);
  endfunction

  function automatic string where(expect_t entry, int channel);
    return $sformatf(
        "%s frame %0d line %0d beat %0d channel %0d",
        frames[entry.frame].name,
        entry.frame,
        entry.y,
        entry.beat,
        channel
    );
  endfunction

  // outputs of one group
  function automatic void check_group(expect_t entry);
    frame_t frame;
    lane_ref_t lane;
    tap_lane_t seen;
    int column;
    int row;
    bit needs_late;
    frame = frames[entry.frame];
    needs_late = 0;
    if (entry.strict) strict_groups++;
    else loose_groups++;
    if (window_error) window_groups++;
    if (late) late_groups++;

    if (window_error !== entry.window_error)
      fail($sformatf(
           "%s: window_error_o %b, expected %b", where(entry, 0), window_error, entry.window_error
           ));
    if (entry.strict && entry.window_error)
      fail($sformatf(
           "%s: reference puts a tap outside its window within the limits", where(entry, 0)));
    if (entry.strict && late !== 1'b0)
      fail($sformatf("%s: LATE within the limits", where(entry, 0)));

    for (int channel = 0; channel < Channels; channel++) begin
      for (int lane_index = 0; lane_index < Ppc; lane_index++) begin
        lane = entry.lane[channel][lane_index];
        seen = taps[channel][lane_index];
        if (seen.blend !== 1'b1) begin
          if (seen.blend !== 1'b0)
            fail($sformatf("%s lane %0d: blend unknown", where(entry, channel), lane_index));
          if (entry.want[channel][lane_index]) begin
            lanes_late++;
            needs_late = 1;
            if (entry.strict)
              fail($sformatf(
                   "%s lane %0d: blended lane filled within the limits",
                   where(
                       entry, channel
                   ),
                   lane_index
                   ));
          end
          continue;
        end
        if (!entry.want[channel][lane_index]) begin
          fail($sformatf(
               "%s lane %0d: blend set on a %s lane",
               where(
                   entry, channel
               ),
               lane_index,
               lane.kind == LaneBlend ? "window error" : lane.kind.name()
               ));
          continue;
        end
        lanes_blended++;
        if (seen !== entry.tap[channel][lane_index])
          fail($sformatf(
               "%s lane %0d: tap record %h, expected %h",
               where(
                   entry, channel
               ),
               lane_index,
               seen,
               entry.tap[channel][lane_index]
               ));
        // the four taps of a blended lane
        for (int tap = 0; tap < 4; tap++) begin
          row = tap < 2 ? lane.row : lane.row_next;
          column = tap % 2 == 0 ? lane.col : lane.col_next;
          if (window_value(
                  channel, row - entry.top[channel], column - 16 * entry.word[channel]
              ) !== frame_value(
                  frame, channel, row, column
              ))
            fail($sformatf(
                 "%s lane %0d: tap row %0d column %0d is %h, ring holds %h",
                 where(
                     entry, channel
                 ),
                 lane_index,
                 row,
                 column,
                 window_value(
                     channel, row - entry.top[channel], column - 16 * entry.word[channel]
                 ),
                 frame_value(
                     frame, channel, row, column
                 )
                 ));
        end
      end
    end
    if (needs_late && late !== 1'b1)
      fail($sformatf("%s: blended lane filled without LATE", where(entry, 0)));

    // whole window within the limits, rows of the frame and columns below the width
    if (!entry.strict) return;
    for (int channel = 0; channel < Channels; channel++) begin
      if (!entry.defined[channel]) continue;
      for (int window_row = 0; window_row < WindowRows; window_row++) begin
        row = entry.top[channel] + window_row;
        if (row >= frame.height) continue;
        for (int word = 0; word < WindowWords; word++) begin
          if (16 * (entry.word[channel] + word) >= frame.width) continue;
          words_compared++;
          for (int pixel = 0; pixel < WordPixels; pixel++) begin
            column = 16 * (entry.word[channel] + word) + pixel;
            if (column >= frame.width) break;
            if (windows[channel][window_row][word][pixel*ChannelWidth+:ChannelWidth] !==
                frame_value(
                    frame, channel, row, column
                )) begin
              fail($sformatf(
                   "%s: window row %0d (line %0d) word %0d column %0d is %h, ring holds %h",
                   where(
                       entry, channel
                   ),
                   window_row,
                   row,
                   entry.word[channel] + word,
                   column,
                   windows[channel][window_row][word][pixel*ChannelWidth+:ChannelWidth],
                   frame_value(
                       frame, channel, row, column
                   )
                   ));
              break;
            end
          end
        end
      end
    end
  endfunction

  // Write buffers of the ring: a word is pushed at the end of the clock of the beat that
  // completes it, the head is written only in a clock without a read of its bank, and the
  // write is forced when 7 words wait at the start of a clock.
  function automatic void check_write_buffers();
    logic [Channels-1:0][RowBanks-1:0] forced_expected;
    int head;
    bit write;
    forced_expected = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      if (buffer_banks[channel].size() != 0) begin
        head = buffer_banks[channel][0];
        if (buffer_banks[channel].size() >= WriteForcedCount) begin
          forced_expected[channel][head] = 1'b1;
          write = 1;
        end else begin
          write = !ring_read[channel][head].valid;
        end
        if (write) void'(buffer_banks[channel].pop_front());
      end
      if (in_beat.valid && (in_beat.last || ((int'(in_beat.beat) + 1) * Ppc) % WordPixels == 0))
        buffer_banks[channel].push_back(int'(in_beat.ring_pos) % RowBanks);
      if (buffer_banks[channel].size() > buffer_peak) buffer_peak = buffer_banks[channel].size();
      if (strict_region && buffer_banks[channel].size() > buffer_peak_limits) begin
        buffer_peak_limits = buffer_banks[channel].size();
        if (buffer_peak_limits > BufferBound)
          fail($sformatf(
               "write buffer of channel %0d holds %0d words within the limits",
               channel,
               buffer_peak_limits
               ));
      end
    end
    if (ring_forced !== forced_expected)
      fail($sformatf(
           "forced_o %h, expected %h from the write buffer rule", ring_forced, forced_expected));
  endfunction

  // outputs of the clock that ends at this edge
  function automatic void check_clock();
    if (!started || !unit_rst_n) return;
    check_write_buffers();
    if (ring_forced != '0) begin
      forced_clocks++;
      if (strict_region) fail($sformatf("forced write %h within the limits", ring_forced));
      else forced_stress++;
    end
    if (expects.size() != 0 && expects[0].due < clock) begin
      fail($sformatf("group of line %0d beat %0d missed its clock", expects[0].y, expects[0].beat));
      void'(expects.pop_front());
    end
    if (expects.size() != 0 && expects[0].due == clock) begin
      if (taps_valid !== 1'b1)
        fail($sformatf("taps_valid_o low for line %0d beat %0d", expects[0].y, expects[0].beat));
      check_group(expects.pop_front());
    end else begin
      if (taps_valid !== 1'b0) fail("taps_valid_o without a group");
      if (window_error !== 1'b0 || late !== 1'b0)
        fail("window_error_o or late_o without taps_valid_o");
    end
  endfunction

  // inputs of the next clock
  task automatic drive_clock();
    line_t line;
    pixel_t pixel;
    event_t item;
    line_info_t setup;
    in_beat <= '0;
    for (int lane_index = 0; lane_index < Ppc; lane_index++)
      in_pixel[lane_index] <= pixel_t'($urandom);
    line_info.valid <= 1'b0;
    group.valid <= 1'b0;
    group.first <= 1'b0;
    group.last <= 1'b0;
    for (int channel = 0; channel < Channels; channel++)
      for (int lane_index = 0; lane_index < Ppc; lane_index++)
        lanes[channel][lane_index] <= coord_lane_t'({$urandom, $urandom});
    if (in_reset_phase) return;

    if (in_events.size() != 0 && in_events[0].clock == clock) begin
      item = in_events.pop_front();
      line = lines[item.line];
      in_beat <= '{
          valid: 1'b1,
          first: item.beat == 0,
          last: item.beat == frames[line.frame].beats - 1,
          ring_pos: ring_pos_t'(line.count % RING_LINES),
          beat: beat_t'(item.beat)
      };
      for (int lane_index = 0; lane_index < Ppc; lane_index++) begin
        for (int channel = 0; channel < Channels; channel++)
        pixel[(Channels-1-channel)*ChannelWidth+:ChannelWidth] =
            source_value(line.count, item.beat * Ppc + lane_index, channel, salt);
        in_pixel[lane_index] <= pixel;
      end
    end

    if (setup_events.size() != 0 && setup_events[0].clock == clock) begin
      item = setup_events.pop_front();
      line = lines[item.line];
      strict_region = frames[line.frame].strict;
      setup = '0;
      setup.valid = 1'b1;
      setup.y = row_t'(line.y);
      setup.band = (BandWidth)'(line.y >> CellShift);
      setup.band_slot = (BandSlotWidth)'((line.y >> CellShift) % BandSlots);
      setup.row_in_band = (RowInBandWidth)'(line.y);
      setup.width = size_t'(frames[line.frame].width);
      setup.height = size_t'(frames[line.frame].height);
      setup.ring_base = ring_pos_t'(frames[line.frame].base_count % RING_LINES);
      setup.rules_kept = 1'b1;
      line_info <= setup;
    end

    if (group_events.size() != 0 && group_events[0].clock == clock)
      drive_group(group_events.pop_front());
  endtask

  always @(posedge clk) begin
    check_clock();
    clock++;
    if (clock == reset_fall) begin
      test_reset_n <= 1'b0;
      in_reset_phase = 1'b1;
      expects.delete();
      foreach (buffer_banks[channel]) buffer_banks[channel].delete();
      strict_region = 1'b0;
    end
    if (clock == reset_fall + ResetClocks) test_reset_n <= 1'b1;
    if (clock == reset_fall + ResetClocks + 1) in_reset_phase = 1'b0;
    drive_clock();
  end

  initial begin
    int strict_frames;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    salt = $urandom;
    build_plan();
    strict_frames = 0;
    foreach (frames[index]) strict_frames += frames[index].strict;
    $display("tb_ring_fetch: PPC %0d, ring %0d, max_width %0d, reach %0d, seed %0d", PPC, RING_LINES,
             MAX_WIDTH, Reach, seed);
    $display("%0d frames, %0d within the limits, %0d clocks", frames.size(), strict_frames,
             last_event);
    foreach (frames[index])
    $display(
        "frame %0d %s: %0dx%0d, %s",
        index,
        frames[index].name,
        frames[index].width,
        frames[index].height,
        frames[index].strict ? "within the limits" : "outside"
    );
  end

  // cycle watchdog, independent of the plan
  initial begin
    repeat (WatchdogClocks) @(posedge clk);
    $display("FAIL tb_ring_fetch ppc %0d ring %0d seed %0d: watchdog at clock %0d", PPC,
             RING_LINES, seed, clock);
    $finish;
  end

  // end of the run
  initial begin
    wait (started);
    wait (last_event != 0);
    while (clock < last_event) @(posedge clk);
    if (expects.size() != 0) fail($sformatf("%0d groups never shown", expects.size()));
    if (in_events.size() != 0 || group_events.size() != 0) fail("stimulus left over");
    $display("groups %0d within the limits, %0d outside, %0d blended lanes, %0d filled as late",
             strict_groups, loose_groups, lanes_blended, lanes_late);
    $display("window words compared %0d, window moves %0d rows and %0d words", words_compared,
             top_moves, word_moves);
    $display("LATE groups %0d, WINDOW groups %0d, forced clocks %0d", late_groups, window_groups,
             forced_clocks);
    $display("write buffer peak %0d words, %0d within the limits", buffer_peak, buffer_peak_limits);
    $display("%0d lines of %0d clocks, DE from %0d to %0d clocks into a line", short_lines,
             LineClocksMinimum, DeStart, DeStart + DeStartSpread - 1);
    if (shortest_line != LineClocksMinimum) fail("no line of the shortest length");
    if (strict_groups == 0 || words_compared == 0) fail("nothing checked within the limits");
    if (forced_stress == 0) fail("no forced write outside the limits");
    if (late_groups == 0) fail("no LATE outside the limits");
    if (errors == 0)
      $display("PASS tb_ring_fetch ppc %0d ring %0d seed %0d", PPC, RING_LINES, seed);
    else
      $display(
          "FAIL tb_ring_fetch ppc %0d ring %0d seed %0d: %0d errors", PPC, RING_LINES, seed, errors
      );
    $finish;
  end

endmodule
