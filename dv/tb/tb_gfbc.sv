module tb_gfbc
  import gfbc_pkg::*;
  import tb_pkg::*;
#(
    parameter int PPC = 4,
    parameter int ITERS = 3,
    parameter int MAX_WIDTH = 1920,
    parameter int MAX_HEIGHT = 1200,
    parameter int FIFO_DEPTH = 16
);

  localparam gfbc_cfg_t Cfg = '{
      pixels_per_clk: PPC,
      lloyd_iters: ITERS,
      max_width: MAX_WIDTH,
      max_height: MAX_HEIGHT,
      write_fifo_depth: FIFO_DEPTH
  };
  localparam int unsigned Words = row_pitch(Cfg) * block_rows(Cfg);
  localparam int unsigned MaxFrames = 64;
  localparam logic [ApbDataWidth-1:0] AccessPattern = 32'hfd55_feaa;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #6.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // the block leaves reset ResetLag clocks after rst_ni rises, and the models and checkers with it
  logic [ResetLag-1:0] reset_release = '1;
  logic                block_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_release <= '0;
    else reset_release <= ResetLag'({reset_release, 1'b1});
  end

  assign block_rst_n = reset_release[ResetLag-1];

  // power-up of the reset stages
  // A stage whose random initial value is 0 gives the simulator no falling edge, so its unit
  // would keep random state until the first clock edge, where silicon clears on the level. Each
  // stage output is held high for the first half nanosecond, so its fall clears the unit before
  // the first edge.
  initial begin
    force u_dut.u_assembler.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_palette.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_predict.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_packer.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_arbiter.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_decoder.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_control.u_reset_stage.rst_no = 1'b1;
    #0.5;
    release u_dut.u_assembler.u_reset_stage.rst_no;
    release u_dut.u_palette.u_reset_stage.rst_no;
    release u_dut.u_predict.u_reset_stage.rst_no;
    release u_dut.u_packer.u_reset_stage.rst_no;
    release u_dut.u_arbiter.u_reset_stage.rst_no;
    release u_dut.u_decoder.u_reset_stage.rst_no;
    release u_dut.u_control.u_reset_stage.rst_no;
  end

  // ports
  logic                    vid_de;
  logic                    vid_hsync;
  logic                    vid_vsync;
  pixel_t        [PPC-1:0] vid_pixel;
  logic                    scan_de;
  logic                    scan_hsync;
  logic                    scan_vsync;
  pixel_t        [PPC-1:0] scan_pixel_unused;
  logic                    out_de;
  logic                    out_hsync;
  logic                    out_vsync;
  pixel_t        [PPC-1:0] out_pixel;
  pixel_t        [PPC-1:0] scan_checker_pixel;
  gfbc_mem_req_t           mem_req;
  gfbc_mem_rsp_t           mem_rsp;
  gfbc_apb_req_t           apb_req;
  gfbc_apb_rsp_t           apb_rsp;
  logic                    irq;

  gfbc_top #(
      .Cfg(Cfg)
  ) u_dut (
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

  // bus-functional models and checkers
  tb_sync_source #(
      .Ppc(PPC)
  ) u_video (
      .clk_i  (clk),
      .de_o   (vid_de),
      .hsync_o(vid_hsync),
      .vsync_o(vid_vsync),
      .pixel_o(vid_pixel)
  );

  tb_sync_source #(
      .Ppc(PPC)
  ) u_scan (
      .clk_i  (clk),
      .de_o   (scan_de),
      .hsync_o(scan_hsync),
      .vsync_o(scan_vsync),
      .pixel_o(scan_pixel_unused)
  );

  tb_apb_master u_apb (
      .clk_i (clk),
      .rst_ni(block_rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  tb_frame_memory #(
      .Words(Words)
  ) u_memory (
      .clk_i (clk),
      .rst_ni(block_rst_n),
      .req_i (mem_req),
      .rsp_o (mem_rsp)
  );

  tb_write_checker #(
      .Cfg(Cfg)
  ) u_writes (
      .clk_i      (clk),
      .rst_ni     (block_rst_n),
      .vid_de_i   (vid_de),
      .vid_hsync_i(vid_hsync),
      .vid_vsync_i(vid_vsync),
      .mem_req_i  (mem_req),
      .mem_rsp_i  (mem_rsp)
  );

  tb_scan_checker #(
      .Cfg(Cfg)
  ) u_scan_checker (
      .clk_i       (clk),
      .rst_ni      (block_rst_n),
      .scan_de_i   (scan_de),
      .scan_hsync_i(scan_hsync),
      .scan_vsync_i(scan_vsync),
      .out_de_i    (out_de),
      .out_hsync_i (out_hsync),
      .out_vsync_i (out_vsync),
      .out_pixel_i (scan_checker_pixel),
      .mem_req_i   (mem_req),
      .mem_rsp_i   (mem_rsp)
  );

  // scan words against their reads and the per-block latency rule, enabled by plusargs
  tb_block_checker #(
      .Cfg(Cfg)
  ) u_block_checker (
      .clk_i       (clk),
      .rst_ni      (block_rst_n),
      .vid_de_i    (vid_de),
      .vid_hsync_i (vid_hsync),
      .vid_vsync_i (vid_vsync),
      .scan_de_i   (scan_de),
      .scan_hsync_i(scan_hsync),
      .scan_vsync_i(scan_vsync),
      .out_de_i    (out_de),
      .out_pixel_i (out_pixel),
      .mem_req_i   (mem_req),
      .mem_rsp_i   (mem_rsp),
      .scan_pixel_o(scan_checker_pixel)
  );

  // register, reset and stall sequences
  tb_control_tests u_control ();

  // case description
  string           case_dir = ".";
  string           mode = "serial";
  string           ready_mode = "always";
  int unsigned     seed = 1;
  int unsigned     frames = 0;
  int unsigned     h_blank = 24;
  int unsigned     v_front = 1;
  int unsigned     v_sync = 2;
  int unsigned     v_back = 2;
  int unsigned     de_gaps_pct = 0;
  int unsigned     scan_gaps_pct = 0;
  int unsigned     scan_lag_lines = 8;
  int unsigned     scan_lag_clocks = 0;
  int unsigned     scan_extra_beats = 1;
  int unsigned     scan_extra_lines = 1;
  int unsigned     mem_init = 0;
  longint unsigned watchdog = 0;
  string           reset_access = "read";

  settings_t       frame_settings         [MaxFrames];
  string           frame_commit           [MaxFrames];
  int              frame_program_line     [MaxFrames];
  int unsigned     frame_in_lines         [MaxFrames];
  int unsigned     frame_in_beats         [MaxFrames];
  int              frame_reset_writes     [MaxFrames];
  int              frame_scan_reset_line  [MaxFrames];
  bit              frame_input_run        [MaxFrames];
  bit              frame_commit_at_vsync  [MaxFrames];
  bit              frame_scan_check       [MaxFrames];
  bit              frame_reset_all        [MaxFrames];
  int              frame_scan_reset_reads [MaxFrames];
  int              frame_in_stall_line    [MaxFrames];
  int unsigned     frame_in_stall_clocks  [MaxFrames];
  int              frame_scan_stall_line  [MaxFrames];
  int unsigned     frame_scan_stall_clocks[MaxFrames];
  int              frame_stray_x0         [MaxFrames];
  int unsigned     frame_stray_x1         [MaxFrames];
  bit              frame_commit_at_scan   [MaxFrames];
  int unsigned     frame_stray_vsync      [MaxFrames];
  int unsigned     frame_stray_fill       [MaxFrames];
  int              frame_scan_cut_row     [MaxFrames];
  int unsigned     frame_reset_clocks     [MaxFrames];
  int unsigned     frame_reset_start      [MaxFrames];
  int unsigned     frame_vsync_in_reset   [MaxFrames];
  bit              frame_apb_in_reset     [MaxFrames];
  bit              frame_early_start      [MaxFrames];
  string           frame_line_beats       [MaxFrames];
  string           frame_scan_line_beats  [MaxFrames];
  int              frame_geometry         [MaxFrames];
  int unsigned     frame_scan_repeat      [MaxFrames];
  int unsigned     frame_vsync_pulses     [MaxFrames];

  // register model of the pending, committed, staging and active copies
  settings_t       reset_settings;
  settings_t       pending;
  settings_t       committed;
  settings_t       staging;
  settings_t       input_active;
  settings_t       scan_active;
  bit              input_armed = 0;
  bit              scan_armed = 0;
  bit              linked = 0;
  longint          link_cycle = -1;
  settings_t       staging_before_link;
  bit              scan_armed_before_link = 0;
  int unsigned     input_vsyncs = 0;
  int unsigned     scan_vsyncs = 0;
  bit              irq_enabled = 0;
  bit              frame_programmed       [MaxFrames];
  settings_t       frame_scan_settings    [MaxFrames];
  frame_timing_t   no_timing;

  function automatic int unsigned plusarg_int(string name, int unsigned default_value);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic bit plusarg_given(string name);
    return $test$plusargs({name, "="}) != 0;
  endfunction

  function automatic string plusarg_string(string name, string default_value);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return default_value;
  endfunction

  function automatic int unsigned clamp(int unsigned value, int unsigned maximum);
    if (value < 1) return 1;
    if (value > maximum) return maximum;
    return value;
  endfunction

  // "period:beats,period:beats" into the line lengths of the video or the scan source
  function automatic void set_line_beats(bit scan_side, string text);
    int unsigned numbers[$];
    int unsigned value;
    bit          digits;
    if (scan_side) u_scan.line_beats.delete();
    else u_video.line_beats.delete();
    if (text == "") return;
    value  = 0;
    digits = 0;
    for (int index = 0; index <= text.len(); index++) begin
      if (index < text.len() && text[index] >= 8'h30 && text[index] <= 8'h39) begin
        value  = value * 10 + int'(text[index] - 8'h30);
        digits = 1;
      end else begin
        if (!digits || (index < text.len() && text[index] != ":" && text[index] != ","))
          fail($sformatf("bad line lengths %s", text));
        numbers.push_back(value);
        value  = 0;
        digits = 0;
      end
    end
    if (numbers.size() % 2 != 0) fail($sformatf("bad line lengths %s", text));
    for (int pair = 0; pair < numbers.size(); pair += 2) begin
      if (scan_side) u_scan.line_beats[numbers[pair]] = numbers[pair+1];
      else u_video.line_beats[numbers[pair]] = numbers[pair+1];
    end
  endfunction

  // builds with a write FIFO of other than 16 entries carry its depth in the name
  function automatic string build_label();
    if (FIFO_DEPTH == 16) return $sformatf("ppc%0d_i%0d", PPC, ITERS);
    return $sformatf("ppc%0d_i%0d_f%0d", PPC, ITERS, FIFO_DEPTH);
  endfunction

  function automatic void read_case();
    string prefix;
    string build_name;
    bit scan_stall;
    case_name = plusarg_string("case", "unnamed");
    case_dir = plusarg_string("case_dir", ".");
    mode = plusarg_string("mode", "serial");
    ready_mode = plusarg_string("ready", "always");
    seed = plusarg_int("seed", 1);
    frames = plusarg_int("frames", 0);
    h_blank = plusarg_int("h_blank", 24);
    v_front = plusarg_int("v_front", 1);
    v_sync = plusarg_int("v_sync", 2);
    v_back = plusarg_int("v_back", 2);
    de_gaps_pct = plusarg_int("de_gaps_pct", 0);
    scan_gaps_pct = plusarg_int("scan_gaps_pct", 0);
    scan_lag_lines = plusarg_int("scan_lag_lines", 8);
    scan_lag_clocks = plusarg_int("scan_lag_clocks", 0);
    scan_extra_beats = plusarg_int("scan_extra_beats", (mode == "serial") ? 1 : 0);
    scan_extra_lines = plusarg_int("scan_extra_lines", (mode == "serial") ? 1 : 0);
    mem_init = plusarg_int("mem_init", 0);
    watchdog = longint'(plusarg_int("watchdog", 0));
    reset_access = plusarg_string("reset_access", "read");

    if (plusarg_given(
            "max_width"
        ) && plusarg_int(
            "max_width", 0
        ) != MAX_WIDTH || plusarg_given(
            "max_height"
        ) && plusarg_int(
            "max_height", 0
        ) != MAX_HEIGHT)
      fail("case made for another maximum frame size");
    if ($value$plusargs(
            "build=%s", build_name
        ) && build_name != build_label())
      fail($sformatf("case made for build %s, this is %s", build_name, build_label()));
    if (frames == 0 || frames > MaxFrames) fail($sformatf("bad frame count %0d", frames));
    if (mode != "serial" && mode != "coherent") fail($sformatf("unknown mode %s", mode));
    if (h_blank < 1) fail("h_blank must be at least 1");
    if (v_sync < 1) fail("v_sync must be at least 1");
    if (de_gaps_pct > 100 || scan_gaps_pct > 100) fail("gap percentage above 100");
    if (reset_access != "read" && reset_access != "write")
      fail($sformatf("unknown reset_access %s", reset_access));

    for (int unsigned frame = 0; frame < frames; frame++) begin
      string commit;
      int unsigned fill;
      int unsigned line;
      prefix = $sformatf("f%0d_", frame);
      if (!plusarg_given({prefix, "width"}) || !plusarg_given({prefix, "height"}))
        fail($sformatf("frame %0d has no size", frame));
      frame_settings[frame].width = plusarg_int({prefix, "width"}, 0);
      frame_settings[frame].height = plusarg_int({prefix, "height"}, 0);
      frame_settings[frame].window_x0 = plusarg_int({prefix, "win_x0"}, 0);
      frame_settings[frame].window_x1 = plusarg_int({prefix, "win_x1"}, 1023);
      frame_settings[frame].window_y0 = plusarg_int({prefix, "win_y0"}, 0);
      frame_settings[frame].window_y1 = plusarg_int({prefix, "win_y1"}, 1023);
      frame_settings[frame].in_enable = plusarg_int({prefix, "in_enable"}, 1) != 0;
      frame_settings[frame].scan_enable = plusarg_int({prefix, "scan_enable"}, 1) != 0;
      fill = 0;
      if (!$value$plusargs({prefix, "fill=%h"}, fill)) fill = 0;
      frame_settings[frame].fill = fill & 32'hff_ffff;
      commit = plusarg_string({prefix, "commit"}, "now");
      if (commit != "now" && commit != "linked" && commit != "both" && commit != "none")
        fail($sformatf("frame %0d: unknown commit %s", frame, commit));
      frame_commit[frame] = commit;
      frame_program_line[frame] = $value$plusargs({prefix, "program_line=%d"}, line) ? line : -1;
      frame_reset_writes[frame] = $value$plusargs({prefix, "reset_after_writes=%d"}, line) ? line :
          -1;
      frame_scan_reset_line[frame] = $value$plusargs({prefix, "scan_reset_line=%d"}, line) ? line :
          -1;
      frame_input_run[frame] = plusarg_int({prefix, "input_run"}, 1) != 0;
      frame_commit_at_vsync[frame] = plusarg_int({prefix, "commit_at_vsync"}, 0) != 0;
      frame_scan_check[frame] = plusarg_int({prefix, "scan_check"}, 1) != 0;
      frame_reset_all[frame] = plusarg_int({prefix, "reset_all"}, 0) != 0;
      frame_scan_reset_reads[frame] = $value$plusargs({prefix, "scan_reset_after_reads=%d"}, line) ?
          line : -1;
      frame_in_stall_line[frame] = $value$plusargs({prefix, "in_stall_line=%d"}, line) ? line : -1;
      frame_in_stall_clocks[frame] = plusarg_int({prefix, "in_stall_clocks"}, 0);
      frame_scan_stall_line[frame] = $value$plusargs({prefix, "scan_stall_line=%d"}, line) ? line :
          -1;
      frame_scan_stall_clocks[frame] = plusarg_int({prefix, "scan_stall_clocks"}, 0);
      frame_stray_x0[frame] = $value$plusargs({prefix, "stray_win_x0=%d"}, line) ? line : -1;
      frame_stray_x1[frame] = plusarg_int({prefix, "stray_win_x1"}, 1023);
      frame_commit_at_scan[frame] = plusarg_int({prefix, "commit_at_scan_vsync"}, 0) != 0;
      frame_stray_vsync[frame] = plusarg_int({prefix, "stray_vsync"}, 0);
      frame_stray_fill[frame] = plusarg_int({prefix, "stray_fill"}, 0) & 32'hff_ffff;
      frame_scan_cut_row[frame] = $value$plusargs({prefix, "scan_cut_row=%d"}, line) ? line : -1;
      frame_reset_clocks[frame] = plusarg_int({prefix, "reset_clocks"}, 3);
      frame_reset_start[frame] = plusarg_int({prefix, "reset_at_start"}, 0);
      frame_vsync_in_reset[frame] = plusarg_int({prefix, "vsync_in_reset"}, 0);
      frame_apb_in_reset[frame] = plusarg_int({prefix, "apb_setup_in_reset"}, 0) != 0;
      frame_early_start[frame] = plusarg_int({prefix, "early_start"}, 0) != 0 ||
          frame_reset_start[frame] > 0;
      frame_line_beats[frame] = plusarg_string({prefix, "line_beats"}, "");
      frame_scan_line_beats[frame] = plusarg_string({prefix, "scan_line_beats"}, "");
      frame_geometry[frame] = $value$plusargs({prefix, "geometry=%d"}, line) ? line : -1;
      frame_scan_repeat[frame] = plusarg_int({prefix, "scan_repeat"}, 0);
      frame_vsync_pulses[frame] = plusarg_int({prefix, "vsync_pulses"}, 0);
      frame_in_lines[frame] = plusarg_int({prefix, "in_lines"}, frame_settings[frame].height);
      frame_in_beats[frame] =
          plusarg_int({prefix, "in_beats"}, div_up(frame_settings[frame].width, PPC));
      if (frame_program_line[frame] >= 0 && (frame == 0 || mode != "serial"))
        fail($sformatf("frame %0d: program_line needs serial mode and a frame before it", frame));
      if ((frame_reset_writes[frame] >= 0 || frame_scan_reset_line[frame] >= 0 ||
           frame_scan_reset_reads[frame] >= 0 || frame_reset_all[frame] ||
           frame_commit_at_vsync[frame] || !frame_input_run[frame] ||
           frame_in_stall_line[frame] >= 0 || frame_scan_stall_line[frame] >= 0 ||
           frame_commit_at_scan[frame] || frame_stray_vsync[frame] != 0 ||
           frame_scan_cut_row[frame] >= 0 || frame_early_start[frame] ||
           frame_line_beats[frame] != "" || frame_scan_line_beats[frame] != "" ||
           frame_scan_repeat[frame] != 0 || frame_vsync_pulses[frame] != 0) && mode != "serial")
        fail($sformatf(
             "frame %0d: resets, stalls, commit timing and line lengths need serial mode", frame));
      if (frame_commit_at_vsync[frame] && (frame == 0 || !frame_input_run[frame-1] ||
                                           frame_program_line[frame] >= 0))
        fail($sformatf("frame %0d: commit_at_vsync needs an input frame before it", frame));
      if (frame_commit_at_scan[frame] && (frame == 0 || frame_commit_at_vsync[frame] ||
                                          frame_program_line[frame] >= 0 || commit == "none"))
        fail($sformatf("frame %0d: commit_at_scan_vsync needs a commit and a frame before", frame));
      if (frame_stray_vsync[frame] > 2 || frame_stray_vsync[frame] != 0 && !frame_input_run[frame])
        fail($sformatf("frame %0d: stray_vsync is 0, 1 or 2 and needs an input frame", frame));
      if (frame_reset_clocks[frame] == 0) fail($sformatf("frame %0d: reset_clocks is 0", frame));
      if (frame_vsync_in_reset[frame] > 2)
        fail($sformatf("frame %0d: vsync_in_reset is 0, 1 or 2", frame));
      if ((frame_vsync_in_reset[frame] != 0 || frame_apb_in_reset[frame]) &&
          frame_reset_start[frame] == 0)
        fail($sformatf("frame %0d: vsync_in_reset and apb_setup_in_reset need reset_at_start", frame
             ));
      if (frame_reset_start[frame] > 0 && (commit != "none" || !frame_input_run[frame] ||
                                           frame_stray_vsync[frame] != 0 || frame_reset_all[frame]))
        fail($sformatf(
             "frame %0d: reset_at_start needs an input frame, no commit and no stray writes", frame
             ));
    end
    for (int unsigned frame = 1; frame < frames; frame++)
    if (frame_reset_start[frame-1] > 0 && frame_commit_at_vsync[frame])
      fail($sformatf("frame %0d: commit_at_vsync meets the reset before frame %0d", frame, frame - 1
           ));
    scan_stall = ready_mode.substr(0, 10) == "stall_scan_";
    if (scan_stall && (mode != "coherent" || !$test$plusargs("check_blocks=1")))
      fail("a stall across a scan VSYNC needs coherent mode and the block checker");
  endfunction

  // register model updates
  function automatic void control_reset();
    reset_settings = '{0, 0, MAX_WIDTH, MAX_HEIGHT, 0, 1023, 0, 1023, 0};
    pending = reset_settings;
    committed = reset_settings;
    staging = reset_settings;
    input_active = reset_settings;
    scan_active = reset_settings;
    input_armed = 0;
    scan_armed = 0;
    linked = 0;
    link_cycle = -1;
    input_vsyncs = 0;
    scan_vsyncs = 0;
    irq_enabled = 0;
  endfunction

  function automatic void control_commit(bit now);
    committed   = pending;
    input_armed = 1;
    if (now) begin
      staging = pending;
      scan_armed = 1;
      linked = 0;
    end else linked = 1;
  endfunction

  function automatic void control_input_vsync();
    input_vsyncs++;
    if (!input_armed) return;
    input_active = committed;
    input_armed  = 0;
    if (linked) begin
      link_cycle = longint'(cycle);
      staging_before_link = staging;
      scan_armed_before_link = scan_armed;
      staging = committed;
      scan_armed = 1;
      linked = 0;
    end
  endfunction

  // A scan VSYNC in the clock of a link load sees the staging copy and the armed flag from
  // before the link, and the link keeps the scan side armed for the next scan VSYNC.
  function automatic void control_scan_vsync();
    scan_vsyncs++;
    if (link_cycle == longint'(cycle)) begin
      if (scan_armed_before_link) scan_active = staging_before_link;
      return;
    end
    if (!scan_armed) return;
    scan_active = staging;
    scan_armed  = 0;
  endfunction

  // register access
  task automatic check_status_flags(bit check_scan_armed, bit check_link);
    logic [ApbDataWidth-1:0] status;
    u_apb.read(RegStatus, status);
    if (status[StatusInputArmed] !== input_armed ||
        (check_scan_armed && status[StatusScanArmed] !== scan_armed) ||
        (check_link && status[StatusLinked] !== linked))
      fail($sformatf(
           "STATUS %08h: expected IN_ARMED %0d SCAN_ARMED %0d LINKED %0d",
           status,
           input_armed,
           scan_armed,
           linked
           ));
  endtask

  task automatic program_frame(int unsigned frame, bit force_now = 0);
    write_settings(frame);
    commit_settings(frame, force_now || commit_now(frame));
  endtask

  task automatic write_settings(int unsigned frame);
    settings_t settings;
    settings = frame_settings[frame];
    stage = $sformatf("programming frame %0d", frame);

    u_apb.write(RegCtrl, {30'b0, settings.scan_enable, settings.in_enable});
    u_apb.write(RegFrameSize, {4'b0, settings.height[11:0], 4'b0, settings.width[11:0]});
    u_apb.write(RegWindowX, {6'b0, settings.window_x1[9:0], 6'b0, settings.window_x0[9:0]});
    u_apb.write(RegWindowY, {6'b0, settings.window_y1[9:0], 6'b0, settings.window_y0[9:0]});
    u_apb.write(RegFill, settings.fill);

    settings.width  = clamp(settings.width, MAX_WIDTH);
    settings.height = clamp(settings.height, MAX_HEIGHT);
    settings.window_x0 &= 32'h3ff;
    settings.window_x1 &= 32'h3ff;
    settings.window_y0 &= 32'h3ff;
    settings.window_y1 &= 32'h3ff;
    u_apb.read_check(RegCtrl, {30'b0, settings.scan_enable, settings.in_enable});
    u_apb.read_check(RegFrameSize, {4'b0, settings.height[11:0], 4'b0, settings.width[11:0]});
    u_apb.read_check(RegWindowX, {6'b0, settings.window_x1[9:0], 6'b0, settings.window_x0[9:0]});
    u_apb.read_check(RegWindowY, {6'b0, settings.window_y1[9:0], 6'b0, settings.window_y0[9:0]});
    u_apb.read_check(RegFill, settings.fill);
    pending = settings;
  endtask

  function automatic bit commit_now(int unsigned frame);
    return frame_commit[frame] == "now" || frame_commit[frame] == "both";
  endfunction

  task automatic commit_settings(int unsigned frame, bit now);
    if (frame_commit[frame] == "both") u_apb.write(RegCommit, 32'h3);
    else u_apb.write(RegCommit, now ? 32'h2 : 32'h1);
    control_commit(now);
    check_status_flags(now, 1);
    frame_programmed[frame] = 1;
  endtask

  // WIN_X or FILL written with the access phase in the clock of a VSYNC, not committed
  task automatic write_at_vsync(int unsigned frame, bit scan_side);
    logic [ApbAddrWidth-1:0] address;
    logic [ApbDataWidth-1:0] value;
    string name;
    string side;
    side = scan_side ? "scan" : "input";
    if ((frame_stray_vsync[frame] == 1) != scan_side) begin
      address = RegWindowX;
      value = {6'b0, 10'(frame_stray_x1[frame]), 6'b0, 10'(frame_stray_x0[frame])};
      pending.window_x0 = value[9:0];
      pending.window_x1 = value[25:16];
      name = "WIN_X";
    end else begin
      address = RegFill;
      value = frame_stray_fill[frame];
      pending.fill = value;
      name = "FILL";
    end
    u_apb.write(address, value);
    $display("%s written in the clock of %s VSYNC %0d without a commit", name, side, frame);
    u_apb.read_check(address, value);
  endtask

  task automatic check_reset_registers();
    stage = "register reset values";
    u_apb.read_check(RegId, BlockId);
    u_apb.read_check(RegConfig, {16'b0, 8'(FIFO_DEPTH), 4'(ITERS), 4'(PPC)});
    u_apb.read_check(RegMaxSize, {4'b0, 12'(MAX_HEIGHT), 4'b0, 12'(MAX_WIDTH)});
    u_apb.read_check(RegCtrl, 32'h0);
    u_apb.read_check(RegFrameSize, {4'b0, 12'(MAX_HEIGHT), 4'b0, 12'(MAX_WIDTH)});
    u_apb.read_check(RegWindowX, 32'h03ff_0000);
    u_apb.read_check(RegWindowY, 32'h03ff_0000);
    u_apb.read_check(RegFill, 32'h0);
    u_apb.read_check(RegCommit, 32'h0);
    u_apb.read_check(RegStatus, {27'b0, scan_vsyncs != 0, input_vsyncs != 0, 3'b0});
    u_apb.read_check(RegIrqEnable, 32'h0);
    u_apb.read_check(RegInputFrames, input_vsyncs);
    u_apb.read_check(RegScanFrames, scan_vsyncs);
    u_apb.read_check(RegUnderruns, 32'h0);
    u_apb.read_check(RegOverruns, 32'h0);
  endtask

  // returns at the edge that ends the last clock in reset, so that the caller drives the first
  // clock after it
  task automatic apply_reset(int unsigned clocks);
    rst_n <= 1'b0;
    repeat (clocks) @(posedge clk);
    release_reset();
  endtask

  task automatic release_reset();
    rst_n <= 1'b1;
    control_reset();
    repeat (ResetLag) @(posedge clk);
    $display("block out of reset from cycle %0d", cycle + 1);
  endtask

  // The setup phase of the first access is in the first clock after reset. A write goes to WIN_Y,
  // which is read back and restored, so that the registers the caller checks keep their values.
  task automatic access_after_reset(logic [ApbAddrWidth-1:0] address,
                                    logic [ApbDataWidth-1:0] expected);
    if (reset_access == "write") begin
      u_apb.write(RegWindowY, AccessPattern);
      u_apb.read_check(RegWindowY, AccessPattern & 32'h03ff_03ff);
      u_apb.write(RegWindowY, 32'h03ff_0000);
    end
    u_apb.read_check(address, expected);
  endtask

  task automatic reset_in_traffic(string reason, int unsigned clocks);
    stage = reason;
    @(posedge clk);
    apply_reset(clocks);
    access_after_reset(RegId, BlockId);
    u_apb.read_check(RegCtrl, 32'h0);
    u_apb.read_check(RegStatus, 32'h0);
  endtask

  // reset while the write after the first "count" writes of the frame is presented
  task automatic reset_with_write_pending(int unsigned frame, int unsigned count);
    longint unsigned taken;
    longint unsigned quiet_since;
    taken = u_memory.writes_taken + longint'(count);
    u_memory.hold_writes = taken;
    u_memory.hold_enable = 1;

    // the words of a last block row come after the video has ended, so the search waits for the
    // later of the last write and the end of the input frame
    quiet_since = cycle;
    while (!(u_memory.writes_taken >= taken && mem_req.valid && mem_req.write)) begin
      if (u_video.busy || u_writes.last_write_cycle > quiet_since) quiet_since = cycle;
      if (cycle > quiet_since + 2000)
        fail($sformatf("frame %0d has no write pending after %0d writes", frame, count));
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    if (u_memory.writes_taken != taken) fail("write taken while ready was withheld");
    u_writes.abandon(frame);
    reset_in_traffic($sformatf("reset with a write of frame %0d pending", frame),
                     frame_reset_clocks[frame]);
    u_memory.hold_enable = 0;

    // the scan frame still needs the settings, and no input VSYNC comes to carry a link
    program_frame(frame, 1);
  endtask

  task automatic reset_in_scan(int unsigned frame, int unsigned line);
    while (!(u_scan.busy && u_scan.active_line == line && scan_de)) @(posedge clk);
    reset_in_traffic($sformatf("reset in line %0d of scan frame %0d", line, frame),
                     frame_reset_clocks[frame]);
  endtask

  // Reset with the block idle. The task returns at the start of the last clock in reset, in which
  // the VSYNCs of the frame rise when they are to be ignored.
  task automatic reset_before_frame(int unsigned frame);
    stage = $sformatf("reset before frame %0d", frame);
    rst_n <= 1'b0;
    repeat (frame_reset_start[frame]) @(posedge clk);
    rst_n <= 1'b1;
    control_reset();
    repeat (ResetLag - 1) @(posedge clk);
    $display(
        "reset of %0d clocks before frame %0d, block out of reset from cycle %0d, VSYNCs %s",
        frame_reset_start[frame], frame, cycle + 2,
        frame_vsync_in_reset[frame] == 1 ? "in the last clock of reset" :
        frame_vsync_in_reset[frame] == 2 ? "high from the last clock of reset into the next" :
        "in the first clock after it");
  endtask

  // first access and frame counters after the reset before a frame
  task automatic access_after_frame_reset(int unsigned frame);
    if (frame_apb_in_reset[frame]) begin
      u_apb.write(RegWindowY, AccessPattern, 0, 1);
      u_apb.read_check(RegWindowY, AccessPattern & 32'h03ff_03ff);
      u_apb.write(RegWindowY, 32'h03ff_0000);
      $display(
          "write with its setup phase in the last clock of reset completed after one wait state");
    end else begin
      @(posedge clk);
      access_after_reset(RegId, BlockId);
    end
    u_apb.read_check(RegInputFrames, input_vsyncs);
    u_apb.read_check(RegScanFrames, scan_vsyncs);
  endtask

  // frame timing
  function automatic frame_timing_t input_timing(int unsigned frame);
    frame_timing_t timing;
    timing.beats = frame_in_beats[frame];
    timing.active_lines = frame_in_lines[frame];
    timing.gaps = div_up(timing.beats * de_gaps_pct, 100);
    timing.slots = timing.beats + timing.gaps;
    timing.h_blank = h_blank;
    timing.v_sync = v_sync;
    timing.v_back = v_back;
    timing.v_front = v_front;
    return timing;
  endfunction

  // row 0 must be fetched between the scan VSYNC and the first scan beat
  function automatic int unsigned first_row_clocks(settings_t settings);
    return div_up(div_up(settings.width, 8) * 8, 3) + 8;
  endfunction

  function automatic frame_timing_t scan_timing(settings_t settings);
    frame_timing_t timing;
    int unsigned   lead;
    int unsigned   needed;
    timing.beats = div_up(settings.width, PPC) + scan_extra_beats;
    timing.active_lines = settings.height + scan_extra_lines;
    timing.gaps = div_up(timing.beats * scan_gaps_pct, 100);
    timing.slots = timing.beats + timing.gaps;
    timing.h_blank = h_blank;
    timing.v_sync = v_sync;
    timing.v_back = v_back;
    timing.v_front = v_front;
    lead = (timing.v_sync + timing.v_back) * line_clocks(timing) + timing.h_blank;
    needed = first_row_clocks(settings);
    while (lead < needed) begin
      timing.v_back++;
      lead += line_clocks(timing);
    end
    return timing;
  endfunction

  // expected files of one frame
  task automatic start_input_frame(int unsigned frame, bit counted = 1);
    string path;
    int fd;
    settings_t settings;
    if (counted) begin
      control_input_vsync();
      settings = input_active;
    end else settings = reset_settings;
    u_writes.next_frame(settings);
    u_block_checker.next_input_frame(settings);

    path = $sformatf("%s/frame_%0d.hex", case_dir, frame);
    fd   = $fopen(path, "r");
    if (fd != 0) begin
      $fclose(fd);
      u_video.load_image(path, frame_settings[frame].width, frame_settings[frame].height);
    end else if (settings.in_enable) fail($sformatf("cannot open %s", path));
    else u_video.clear_image();

    path = $sformatf("%s/writes_%0d.hex", case_dir, frame);
    fd   = $fopen(path, "r");
    if (fd != 0) begin
      $fclose(fd);
      u_writes.load(path, frame);
    end else if (settings.in_enable) fail($sformatf("cannot open %s", path));
  endtask

  task automatic start_scan_frame(int unsigned frame);
    control_scan_vsync();
    frame_scan_settings[frame] = scan_active;
    u_scan_checker.next_frame(frame, scan_active, $sformatf("%s/scan_%0d.hex", case_dir, frame));
    u_block_checker.next_scan_frame(scan_active);
  endtask

  // the write checker retires the words of a frame once its writes are over
  task automatic wait_writes(int unsigned frame);
    stage = $sformatf("waiting for the writes of frame %0d", frame);
    while (u_writes.frame_pending(frame)) @(posedge clk);
    repeat (32) @(posedge clk);
  endtask

  function automatic bit program_line_reached(int line);
    return u_video.active_line == line && vid_de;
  endfunction

  // serial mode, each input frame written completely before its scan frame
  task automatic run_serial();
    for (int unsigned frame = 0; frame < frames; frame++) begin
      frame_timing_t timing;
      bit commit_next;
      bit commit_scan_next;
      bit write_at_vsyncs;
      if (frame_commit[frame] != "none" && frame_program_line[frame] < 0 &&
          !frame_commit_at_vsync[frame] && !frame_commit_at_scan[frame])
        program_frame(frame);
      write_at_vsyncs = frame_stray_vsync[frame] != 0;
      if (frame_stray_x0[frame] >= 0 && !write_at_vsyncs) begin
        u_apb.write(RegWindowX, {6'b0, 10'(frame_stray_x1[frame]), 6'b0, 10'(frame_stray_x0[frame])
                    });
        $display("WIN_X written before input frame %0d without a commit", frame);
      end
      commit_next = frame + 1 < frames && frame_commit_at_vsync[frame+1];
      if (commit_next) write_settings(frame + 1);
      set_line_beats(0, frame_line_beats[frame]);
      set_line_beats(1, frame_scan_line_beats[frame]);

      if (frame_reset_all[frame]) begin
        u_control.reset_all_ports(frame);
        continue;
      end

      if (frame_reset_start[frame] > 0) reset_before_frame(frame);

      stage  = $sformatf("input frame %0d", frame);
      timing = input_timing(frame);
      if (frame_input_run[frame]) start_input_frame(frame, frame_vsync_in_reset[frame] != 1);
      else $display("input frame %0d not sent, the video is stopped", frame);
      if (frame_reset_start[frame] > 0 && frame_vsync_in_reset[frame] != 1) control_scan_vsync();
      fork
        if (frame_input_run[frame]) begin
          if (commit_next || write_at_vsyncs) u_video.idle(1);
          if (frame_reset_start[frame] > 0 && frame_vsync_in_reset[frame] == 0) u_video.idle(1);
          if (frame_reset_start[frame] > 0 && frame_vsync_in_reset[frame] == 2) u_video.blank(0, 1);
          if (frame_early_start[frame]) u_video.run_frame_early(timing);
          else u_video.run_frame(timing);
          u_writes.input_done(frame);
        end
        if (frame_reset_start[frame] > 0) begin
          if (frame_vsync_in_reset[frame] == 0) u_scan.idle(1);
          if (frame_vsync_in_reset[frame] == 2) u_scan.blank(0, 1);
          u_scan.vsync_pulse();
        end
        if (write_at_vsyncs) write_at_vsync(frame, 0);
        if (commit_next) begin
          // the access phase of this COMMIT is the clock in which the input VSYNC rises
          commit_settings(frame + 1, commit_now(frame + 1));
          $display("frame %0d committed in the clock of input VSYNC %0d", frame + 1, frame);
        end
        if (frame_in_stall_line[frame] >= 0)
          u_control.stall_input(frame_in_stall_line[frame], frame_in_stall_clocks[frame]);
        begin
          if (frame_reset_start[frame] > 0) access_after_frame_reset(frame);
          if (frame + 1 < frames && frame_program_line[frame+1] >= 0) begin
            while (!program_line_reached(frame_program_line[frame+1])) @(posedge clk);
            program_frame(frame + 1);
          end
        end
        if (frame_reset_writes[frame] >= 0)
          reset_with_write_pending(frame, frame_reset_writes[frame]);
      join

      wait_writes(frame);
      u_writes.check_latency = u_memory.ready_held();
      check_status_flags(1, 0);
      if (frame_geometry[frame] >= 0) check_frame_geometry(frame);

      commit_scan_next = frame + 1 < frames && frame_commit_at_scan[frame+1];
      if (commit_scan_next) write_settings(frame + 1);

      stage = $sformatf("scan frame %0d", frame);
      start_scan_frame(frame);
      if (!frame_scan_check[frame]) u_scan_checker.skip(frame, "words of its input frame dropped");
      if (frame_scan_stall_line[frame] >= 0)
        u_control.allow_late_rows(frame, scan_timing(scan_active), frame_scan_stall_line[frame],
                                  frame_scan_stall_clocks[frame]);
      fork
        begin
          if (commit_scan_next || write_at_vsyncs) u_scan.idle(1);
          u_scan.run_frame(scan_timing(scan_active));
          repeat (frame_scan_repeat[frame]) repeat_scan(frame);
        end
        if (commit_scan_next) begin
          // the access phase of this COMMIT is the clock in which the scan VSYNC rises
          commit_settings(frame + 1, commit_now(frame + 1));
          check_status_flags(1, 1);
          $display("frame %0d committed in the clock of scan VSYNC %0d", frame + 1, frame);
        end
        if (write_at_vsyncs) write_at_vsync(frame, 1);
        if (frame_scan_cut_row[frame] >= 0) u_control.cut_scan(frame, frame_scan_cut_row[frame]);
        if (frame_scan_reset_line[frame] >= 0) reset_in_scan(frame, frame_scan_reset_line[frame]);
        if (frame_scan_reset_reads[frame] >= 0)
          u_control.reset_after_read(frame, frame_scan_reset_reads[frame]);
        if (frame_scan_stall_line[frame] >= 0)
          u_control.stall_scan(frame_scan_stall_line[frame], frame_scan_stall_clocks[frame]);
      join
      repeat (ScanLatency + 4) @(posedge clk);
      u_scan_checker.close_frame(frame, scan_active);
      check_status_flags(1, 0);
      if (frame_vsync_pulses[frame] != 0) vsync_pulses(frame, frame_vsync_pulses[frame]);
    end
  endtask

  // GEOMETRY of a frame driven with lines of other lengths, cleared for the next frame
  task automatic check_frame_geometry(int unsigned frame);
    logic [ApbDataWidth-1:0] status;
    u_apb.read(RegStatus, status);
    if (status[StatusGeometry] !== (frame_geometry[frame] != 0))
      fail($sformatf(
           "STATUS %08h after input frame %0d: GEOMETRY expected %0d",
           status,
           frame,
           frame_geometry[frame]
           ));
    if (status[StatusGeometry]) u_apb.write(RegStatus, 32'h1 << StatusGeometry);
    $display("input frame %0d: GEOMETRY %0d as expected", frame, frame_geometry[frame]);
  endtask

  // The scan frame again from a scan VSYNC that finds the scan side disarmed. While a scan stall
  // lasts, every row of the new frame may be late.
  task automatic repeat_scan(int unsigned frame);
    repeat (ScanLatency + 4) @(posedge clk);
    u_scan_checker.close_frame(frame, scan_active);
    start_scan_frame(frame);
    if (u_memory.force_low)
      u_scan_checker.allow_late_rows(frame, 0, div_up(scan_active.height, 2) - 1);
    u_scan.run_frame(scan_timing(scan_active));
  endtask

  // VSYNC alone on both sides, each starting a frame without lines
  task automatic vsync_pulses(int unsigned frame, int unsigned count);
    stage = $sformatf("VSYNCs after frame %0d", frame);
    repeat (count) begin
      control_input_vsync();
      control_scan_vsync();
      fork
        u_video.vsync_pulse();
        u_scan.vsync_pulse();
      join
    end
    u_apb.read_check(RegInputFrames, input_vsyncs);
    u_apb.read_check(RegScanFrames, scan_vsyncs);
    $display("%0d VSYNCs on each side after frame %0d, IN_FRAMES %0d and SCAN_FRAMES %0d", count,
             frame, input_vsyncs, scan_vsyncs);
  endtask

  // coherent mode, scan VSYNC trailing the input VSYNC by scan_lag_lines lines
  task automatic run_coherent();
    frame_timing_t timing;
    int unsigned   max_slots;
    int unsigned   max_lines;
    int unsigned   lines;
    max_slots = 0;
    max_lines = 0;
    for (int unsigned frame = 0; frame < frames; frame++) begin
      timing = input_timing(frame);
      if (timing.slots > max_slots) max_slots = timing.slots;
      if (timing.active_lines > max_lines) max_lines = timing.active_lines;
      if (frame_program_line[frame] >= 0) fail("program_line is not used in coherent mode");
    end
    lines = v_sync + v_back + max_lines + v_front;
    if (scan_lag_lines >= lines)
      fail($sformatf(
           "scan_lag_lines %0d must be below the %0d lines of a frame", scan_lag_lines, lines));

    if (frame_commit[0] != "none") program_frame(0);
    fork
      for (int unsigned frame = 0; frame < frames; frame++) begin
        frame_timing_t in_timing;
        if (frame_commit[frame] != "none" && !frame_programmed[frame])
          fail($sformatf("frame %0d was not programmed before its VSYNC", frame));
        start_input_frame(frame);
        in_timing = input_timing(frame);
        in_timing.slots = max_slots;
        in_timing.v_front = lines - v_sync - v_back - in_timing.active_lines;
        u_video.run_frame(in_timing);
        u_writes.input_done(frame);
      end

      begin
        if (u_memory.scan_stall_frame == 0)
          u_control.stall_across_scan(0, scan_lag_lines * (h_blank + max_slots) + scan_lag_clocks,
                                      no_timing);
        repeat (scan_lag_lines * (h_blank + max_slots) + scan_lag_clocks) @(posedge clk);
        for (int unsigned frame = 0; frame < frames; frame++) begin
          frame_timing_t out_timing;
          int unsigned   frame_clocks;
          start_scan_frame(frame);
          if (!frame_scan_check[frame]) begin
            if (!u_block_checker.check_blocks)
              fail($sformatf(
                   "scan frame %0d: a coherent frame without its pixel check needs the block checker",
                   frame
                   ));
            u_scan_checker.skip(frame, "its pixels are decided by the block checker");
          end
          out_timing.beats = div_up(scan_active.width, PPC);
          out_timing.active_lines = scan_active.height;
          out_timing.gaps = 0;
          out_timing.slots = max_slots;
          out_timing.h_blank = h_blank;
          out_timing.v_sync = v_sync;
          out_timing.v_back = v_back;
          if (out_timing.beats > max_slots || out_timing.active_lines > max_lines)
            fail($sformatf("scan frame %0d does not fit the input timing", frame));
          if ((v_sync + v_back) * line_clocks(out_timing) + h_blank < first_row_clocks(scan_active))
            fail($sformatf(
                 "scan frame %0d leaves fewer than %0d clocks for row 0",
                 frame,
                 first_row_clocks(
                     scan_active
                 )
                 ));
          out_timing.v_front = lines - v_sync - v_back - out_timing.active_lines;
          frame_clocks = line_clocks(out_timing) * frame_lines(out_timing);
          if (u_memory.scan_stall_frame == int'(frame) + 1)
            u_control.stall_across_scan(frame + 1, frame_clocks, out_timing);
          u_scan.run_frame(out_timing);
        end
      end

      for (int unsigned frame = 1; frame < frames; frame++) begin
        bit wait_scan;
        wait_scan = commit_now(frame);
        while (u_video.frames_started < frame || (wait_scan && u_scan.frames_started < frame)) begin
          @(posedge clk);
        end
        repeat (4) @(posedge clk);
        if (frame_commit[frame] != "none") program_frame(frame);
        if ($test$plusargs("check_commit_phase=1") && frame_commit[frame] == "linked") begin
          if (u_scan.frames_started >= frame)
            fail($sformatf("commit of frame %0d came after scan VSYNC %0d", frame, frame - 1));
          $display("frame %0d committed between input VSYNC %0d and scan VSYNC %0d", frame,
                   frame - 1, frame - 1);
        end
      end
    join

    stage = "draining writes";
    wait_writes(frames - 1);
    repeat (ScanLatency + 4) @(posedge clk);
    for (int unsigned frame = 0; frame < frames; frame++)
      u_scan_checker.close_frame(frame, frame_scan_settings[frame]);
  endtask

  // final register and count checks
  task automatic check_end();
    logic [ApbDataWidth-1:0] status;
    logic [ApbDataWidth-1:0] underruns;
    logic [ApbDataWidth-1:0] overruns;
    bit short_frame;
    stage = "final checks";

    // a last frame with too few lines is reported at the VSYNC that ends it
    short_frame = plusarg_given($sformatf("f%0d_in_lines", frames - 1)) &&
        frame_in_lines[frames-1] < clamp(frame_settings[frames-1].height, MAX_HEIGHT);
    if (frame_input_run[frames-1] && short_frame) begin
      u_video.vsync_pulse();
      control_input_vsync();
      repeat (4) @(posedge clk);
      $display("input frame %0d ended by a VSYNC of its own", frames - 1);
    end

    if (u_writes.expected.size() != 0)
      fail($sformatf(
           "%0d expected writes missing, first %05h of frame %0d",
           u_writes.expected.size(),
           u_writes.expected[0].addr,
           u_writes.expected[0].frame
           ));
    if (u_scan_checker.beats.size() != 0 || u_scan_checker.beats_in != u_scan_checker.beats_out + u_scan_checker.beats_lost)
      fail($sformatf(
           "%0d scan beats, %0d output beats", u_scan_checker.beats_in, u_scan_checker.beats_out));

    u_apb.read(RegUnderruns, underruns);
    u_apb.read(RegOverruns, overruns);
    u_apb.read(RegStatus, status);
    if (plusarg_given("expect_underruns") && underruns != plusarg_int("expect_underruns", 0))
      fail($sformatf("UNDERRUNS %0d, expected %0d", underruns, plusarg_int("expect_underruns", 0)));
    if (plusarg_given("expect_overruns") && overruns != plusarg_int("expect_overruns", 0))
      fail($sformatf("OVERRUNS %0d, expected %0d", overruns, plusarg_int("expect_overruns", 0)));
    if (plusarg_given(
            "expect_geometry"
        ) && status[StatusGeometry] != (plusarg_int(
            "expect_geometry", 0
        ) != 0))
      fail($sformatf(
           "STATUS %08h: GEOMETRY expected %0d", status, plusarg_int("expect_geometry", 0) != 0));
    // the block checker sees every hand-over, the scan checker only the rows it was told of
    if ($test$plusargs("underruns_counted=1")) begin
      if (u_block_checker.check_blocks) begin
        if (underruns != saturated(u_block_checker.rows_incomplete))
          fail($sformatf(
               "UNDERRUNS %0d, but %0d rows were handed over incomplete",
               underruns,
               u_block_checker.rows_incomplete
               ));
        if (saturated(u_scan_checker.late_rows) > underruns)
          fail($sformatf(
               "UNDERRUNS %0d, but %0d rows were shown late", underruns, u_scan_checker.late_rows));
      end else if (underruns != saturated(u_scan_checker.late_rows))
        fail($sformatf(
             "UNDERRUNS %0d, but %0d rows were shown late", underruns, u_scan_checker.late_rows));
      if (underruns == 0) fail("no underrun, although the case withholds ready during the scan");
    end
    if ($test$plusargs("overruns_counted=1") && u_writes.drops == 0)
      fail("no word dropped, although the case withholds ready during the input");
    if (u_writes.allow_drops && overruns < 32'hffff && overruns != u_writes.drops)
      fail($sformatf("OVERRUNS %0d, but %0d words were not written", overruns, u_writes.drops));
    if (status[StatusUnderrun] != (underruns != 0) || status[StatusOverrun] != (overruns != 0))
      fail($sformatf(
           "STATUS %08h disagrees with UNDERRUNS %0d and OVERRUNS %0d", status, underruns, overruns
           ));
    if (status[StatusInputFrame] != (input_vsyncs != 0) ||
        status[StatusScanFrame] != (scan_vsyncs != 0))
      fail($sformatf(
           "STATUS %08h after %0d input and %0d scan frames", status, input_vsyncs, scan_vsyncs));
    u_apb.read_check(RegInputFrames, input_vsyncs);
    u_apb.read_check(RegScanFrames, scan_vsyncs);

    // interrupt from the input frame bit, then cleared by writing one
    if (irq !== 1'b0) fail("irq_o high with IRQ_EN zero");
    if (input_vsyncs != 0) begin
      u_apb.write(RegIrqEnable, 32'h1 << StatusInputFrame);
      irq_enabled = 1;
      @(posedge clk);
      if (irq !== 1'b1) fail("irq_o low with STATUS IN_FRAME and its enable set");
      u_apb.write(RegStatus, 32'h1 << StatusInputFrame);
      @(posedge clk);
      if (irq !== 1'b0) fail("irq_o high after STATUS IN_FRAME was cleared");
      u_apb.read_check(RegStatus, 32'h0, 32'h1 << StatusInputFrame);
      u_apb.write(RegIrqEnable, 32'h0);
      irq_enabled = 0;
    end

    // unlisted offset and read-only register
    u_apb.write(12'h03c, 32'hffff_ffff, 1);
    begin
      logic [ApbDataWidth-1:0] data;
      u_apb.read(12'h03c, data, 1);
      if (data !== 0) fail($sformatf("unlisted offset reads %08h", data));
    end
    u_apb.write(RegId, 32'h0, 1);
    u_apb.read_check(RegId, BlockId);
  endtask

  // UNDERRUNS and OVERRUNS hold at 0xFFFF
  function automatic longint unsigned saturated(longint unsigned count);
    return (count > 64'hffff) ? 64'hffff : count;
  endfunction

  function automatic longint unsigned estimate_clocks();
    longint unsigned total;
    int unsigned slots;
    int unsigned lines;
    total = 0;

    // coherent frames are all padded to the widest line and the tallest frame
    if (mode == "coherent") begin
      slots = 0;
      lines = 0;
      for (int unsigned frame = 0; frame < frames; frame++) begin
        frame_timing_t timing;
        timing = input_timing(frame);
        if (timing.slots > slots) slots = timing.slots;
        if (timing.active_lines > lines) lines = timing.active_lines;
      end
      lines += v_sync + v_back + v_front;
      total = longint'(h_blank + slots) * longint'(lines) * longint'(frames + 1);
      return total + longint'(scan_lag_clocks) + 2000 * longint'(frames);
    end

    for (int unsigned frame = 0; frame < frames; frame++) begin
      frame_timing_t timing;
      settings_t settings;
      timing = input_timing(frame);
      total += longint'(line_clocks(timing) * frame_lines(timing));
      settings = frame_settings[frame];
      settings.width = clamp(settings.width, MAX_WIDTH);
      settings.height = clamp(settings.height, MAX_HEIGHT);

      // a frame without a commit scans at the size before it, which a reset makes the largest
      if (frame_commit[frame] == "none") begin
        settings.width  = MAX_WIDTH;
        settings.height = MAX_HEIGHT;
      end
      timing = scan_timing(settings);
      total += longint'(line_clocks(timing) * (frame_lines(timing) + scan_lag_lines)) *
          longint'(1 + frame_scan_repeat[frame]);
      total += 2000 + 4 * longint'(frame_vsync_pulses[frame]);
    end
    return total;
  endfunction

  // no unknowns and no interrupt while it is not enabled
  always @(posedge clk) begin
    if (!block_rst_n && apb_rsp.pready !== 1'b0)
      fail($sformatf("apb pready not low in reset (rst_ni %b)", rst_n));
    if (block_rst_n && cycle > 2) begin
      if ($isunknown(mem_req.valid)) fail("mem_req_o.valid unknown");
      if ($isunknown(apb_rsp.pready)) fail("apb pready unknown");
      if ($isunknown(irq)) fail("irq_o unknown");
      if (!irq_enabled && irq === 1'b1) fail("irq_o high with IRQ_EN zero");
      if (mem_req.valid && $isunknown({mem_req.write, mem_req.addr}))
        fail("memory request with unknown write or address");
    end
  end

  // cycle watchdog
  initial begin
    @(posedge clk);
    while (watchdog == 0) @(posedge clk);
    while (cycle < watchdog) @(posedge clk);
    fail($sformatf("watchdog expired after %0d cycles", watchdog));
  end

  // test sequence
  initial begin
    string latency_note;
    string header_path;
    control_reset();
    read_case();
    u_video.seed(seed_stream(seed, 1));
    u_scan.seed(seed_stream(seed, 2));
    u_memory.configure(ready_mode, seed_stream(seed, 3));
    u_writes.allow_drops = plusarg_int("expect_overruns", 0) != 0 ||
        $test$plusargs("overruns_counted=1");
    u_writes.drops_from_memory = mode == "serial";
    u_writes.check_latency = u_memory.ready_held();
    u_writes.latency_bound = write_latency_bound(Cfg);
    if (seed == 0) fail("seed 0 is not reproducible in Verilator");
    if (u_memory.scan_stall_frame >= int'(frames))
      fail($sformatf("stall before scan frame %0d of %0d", u_memory.scan_stall_frame, frames));
    if (mem_init != 0) u_memory.load($sformatf("%s/mem_init.hex", case_dir));
    if (watchdog == 0) watchdog = 3 * estimate_clocks() + u_memory.stall_end() + 100_000;

    // reset is asserted with an edge so that asynchronous resets act before the first clock
    stage = "reset";
    #1;
    apply_reset(8);

    // both sides see a VSYNC in the first clock after reset, which starts a frame and counts
    fork
      u_video.vsync_pulse();
      u_scan.vsync_pulse();
    join_none
    control_input_vsync();
    control_scan_vsync();
    access_after_reset(RegId, BlockId);
    check_reset_registers();
    if ($value$plusargs("header_regs=%s", header_path)) u_control.header_registers(header_path);
    if ($test$plusargs("check_registers=1")) u_control.registers_at_start();

    if (mode == "serial") run_serial();
    else run_coherent();
    check_end();
    if ($test$plusargs("check_registers=1")) u_control.registers_at_end();

    $display("writes %0d (%0d dropped), reads %0d (%0d rows cut short), ready withheld %0d clocks",
             u_writes.writes_seen, u_writes.drops, u_memory.reads_taken,
             u_scan_checker.rows_truncated, u_memory.clocks_withheld);
    $display("scan beats %0d (%0d lost to reset), pixels checked %0d, fill checked %0d",
             u_scan_checker.beats_out, u_scan_checker.beats_lost, u_scan_checker.pixels_checked,
             u_scan_checker.fill_checked);
    if (u_scan_checker.pixels_from_memory != 0)
      $display(
          "%0d pixels of abandoned words checked against the memory",
          u_scan_checker.pixels_from_memory
      );
    if (u_writes.check_latency) latency_note = "checked";
    else latency_note = "not checked with ready withheld";
    $display("write latency min %0d max %0d bound %0d over %0d blocks, %s", u_writes.latency_min,
             u_writes.latency_max, u_writes.latency_bound, u_writes.latency_samples, latency_note);
    u_block_checker.finish();
    $display("PASS %s", case_name);
    $finish;
  end

endmodule
