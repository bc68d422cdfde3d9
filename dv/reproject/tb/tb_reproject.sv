module tb_reproject
  import gfbc_reproject_pkg::*;
  import tb_rp_pkg::*;
#(
    parameter int PPC = 4,
    parameter int MAX_WIDTH = 1920,
    parameter int MAX_HEIGHT = 1200,
    parameter int RING_LINES = 32
);

  localparam gfbc_reproject_cfg_t Cfg = '{
      pixels_per_clk: PPC,
      max_width: MAX_WIDTH,
      max_height: MAX_HEIGHT,
      ring_lines: RING_LINES
  };

  // edges with rst_ni low before it rises in clock -1
  localparam int ResetEdges = 4;

  typedef struct {
    longint fall;
    longint rise;
  } reset_t;

  typedef struct {
    longint start;
    string  value;
  } irq_level_t;

  typedef struct {
    longint start;
    longint stop;
  } span_t;

  // clock and absolute clock count, t from edge t to edge t + 1
  logic   clk = 1'b0;
  longint clock = -longint'(ResetEdges) - 1;

  always #6.25 clk = ~clk;

  always @(posedge clk) clock <= clock + 1;

  // ports
  logic                              rst_n;
  logic                              vid_de;
  logic                              vid_hsync;
  logic                              vid_vsync;
  pixel_t                  [PPC-1:0] vid_pixel;
  logic                              out_de;
  logic                              out_hsync;
  logic                              out_vsync;
  pixel_t                  [PPC-1:0] out_pixel;
  gfbc_reproject_apb_req_t           apb_req;
  gfbc_reproject_apb_rsp_t           apb_rsp;
  logic                              irq;

  gfbc_reproject #(
      .Cfg(Cfg)
  ) u_dut (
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

  // bus-functional models and checkers
  tb_rp_video_source #(
      .Ppc(PPC)
  ) u_video (
      .clk_i  (clk),
      .clock_i(clock),
      .de_o   (vid_de),
      .hsync_o(vid_hsync),
      .vsync_o(vid_vsync),
      .pixel_o(vid_pixel)
  );

  tb_rp_apb_master u_apb (
      .clk_i  (clk),
      .clock_i(clock),
      .req_o  (apb_req),
      .rsp_i  (apb_rsp)
  );

  tb_rp_output_checker #(
      .Ppc(PPC)
  ) u_output (
      .clk_i      (clk),
      .clock_i    (clock),
      .out_de_i   (out_de),
      .out_hsync_i(out_hsync),
      .out_vsync_i(out_vsync),
      .out_pixel_i(out_pixel)
  );

  // case
  longint          clocks = 0;
  longint          watchdog = 0;
  bit              loaded = 0;
  reset_t          resets          [$];
  irq_level_t      irq_levels      [$];
  int              irq_index = -1;
  longint unsigned irq_checked = 0;
  span_t           strict_spans    [$];
  int              span_index = 0;
  longint unsigned forced_clocks = 0;
  longint unsigned strict_clocks = 0;

  function automatic longint plusarg_count(string name);
    longint value;
    if (!$value$plusargs({name, "=%d"}, value)) fail(-1, $sformatf("plusarg +%s missing", name));
    return value;
  endfunction

  function automatic void check_build();
    string build;
    if (!$value$plusargs("build=%s", build)) fail(-1, "plusarg +build missing");
    if (plusarg_count(
            "ppc"
        ) != longint'(PPC) || plusarg_count(
            "max_width"
        ) != longint'(MAX_WIDTH) || plusarg_count(
            "max_height"
        ) != longint'(MAX_HEIGHT) || plusarg_count(
            "ring_lines"
        ) != longint'(RING_LINES))
      fail(-1, $sformatf(
           "case made for build %s, this binary is ppc %0d max_width %0d max_height %0d ring_lines %0d",
           build,
           PPC,
           MAX_WIDTH,
           MAX_HEIGHT,
           RING_LINES
           ));
  endfunction

  function automatic void load_resets(longint unsigned count);
    int fd;
    reset_t reset;
    longint last_rise;
    fd = open_file("reset.txt");
    last_rise = -1;
    while ($fscanf(
        fd, "%d %d\n", reset.fall, reset.rise
    ) == 2) begin
      if (reset.fall <= last_rise || reset.rise <= reset.fall)
        fail(-1, $sformatf("reset.txt: reset %0d to %0d out of order", reset.fall, reset.rise));
      resets.push_back(reset);
      last_rise = reset.rise;
    end
    if (!$feof(fd)) fail(-1, $sformatf("reset.txt: record %0d does not parse", resets.size() + 1));
    if (longint'(resets.size()) != count)
      fail(-1, $sformatf("reset.txt has %0d resets, args.txt says %0d", resets.size(), count));
    $fclose(fd);
  endfunction

  function automatic void load_irq(longint unsigned count);
    int fd;
    irq_level_t level;
    fd = open_file("irq.txt");
    while ($fscanf(
        fd, "%d %s\n", level.start, level.value
    ) == 2) begin
      if (level.value != "0" && level.value != "1" && level.value != "x")
        fail(-1, $sformatf("irq.txt: level %s at clock %0d", level.value, level.start));
      if (irq_levels.size() == 0 ? level.start != 0 : level.start <= irq_levels[$].start)
        fail(-1, $sformatf("irq.txt: record at clock %0d out of order", level.start));
      irq_levels.push_back(level);
    end
    if (!$feof(fd))
      fail(-1, $sformatf("irq.txt: record %0d does not parse", irq_levels.size() + 1));
    if (longint'(irq_levels.size()) != count)
      fail(-1, $sformatf("irq.txt has %0d records, expect.txt says %0d", irq_levels.size(), count));
    $fclose(fd);
  endfunction

  function automatic void load_limits(longint unsigned count);
    int fd;
    span_t span;
    longint last_stop;
    fd = open_file("limits.txt");
    last_stop = -1;
    while ($fscanf(
        fd, "%d %d\n", span.start, span.stop
    ) == 2) begin
      if (span.start < last_stop || span.stop <= span.start)
        fail(-1, $sformatf("limits.txt: span %0d to %0d out of order", span.start, span.stop));
      strict_spans.push_back(span);
      last_stop = span.stop;
    end
    if (!$feof(fd))
      fail(-1, $sformatf("limits.txt: record %0d does not parse", strict_spans.size() + 1));
    if (longint'(strict_spans.size()) != count)
      fail(-1, $sformatf(
           "limits.txt has %0d spans, expect.txt says %0d", strict_spans.size(), count));
    $fclose(fd);
  endfunction

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "unnamed";
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = ".";
    check_build();
    clocks = longint'(plusarg_count("clocks"));
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = clocks + 1000;
    load_resets(plusarg_count("resets"));
    load_irq(plusarg_count("irq_records"));
    load_limits(plusarg_count("limit_records"));
    u_video.load(plusarg_count("in_lines"), plusarg_count("in_beats"));
    u_apb.load(plusarg_count("transfers"));
    u_output.load(clocks, plusarg_count("out_records"), plusarg_count("out_beats"));
    loaded = 1;
    $display(
        "case %s: %0d clocks, %0d resets, build ppc %0d max_width %0d max_height %0d ring_lines %0d",
        case_name, clocks, resets.size(), PPC, MAX_WIDTH, MAX_HEIGHT, RING_LINES);
    $display("clock t starts at the edge at %0.2f + 12.50 t ns, inputs move 1 ns later",
             6.25 + 12.5 * ResetEdges);
  end

  // rst_ni falls with an edge of its own at 1 ns so that the asynchronous clears act before the
  // first clock edge, and from then on moves 1 ns after an edge as if from a flop.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // power-up of the reset stages
  // A stage whose random initial value is 0 gives the simulator no falling edge, so its unit
  // would keep random state until the first clock edge, where silicon clears on the level. Each
  // stage output is held high for the first half nanosecond, so its fall clears the unit before
  // the first edge.
  initial begin
    force u_dut.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_control.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_timing.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_ring.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_mesh.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_transform.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_coord.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_fetch.u_reset_stage.rst_no = 1'b1;
    force u_dut.u_filter.u_reset_stage.rst_no = 1'b1;
    #0.5;
    release u_dut.u_reset_stage.rst_no;
    release u_dut.u_control.u_reset_stage.rst_no;
    release u_dut.u_timing.u_reset_stage.rst_no;
    release u_dut.u_ring.u_reset_stage.rst_no;
    release u_dut.u_mesh.u_reset_stage.rst_no;
    release u_dut.u_transform.u_reset_stage.rst_no;
    release u_dut.u_coord.u_reset_stage.rst_no;
    release u_dut.u_fetch.u_reset_stage.rst_no;
    release u_dut.u_filter.u_reset_stage.rst_no;
  end

  function automatic bit in_reset(longint t);
    if (t < -1) return 1;
    foreach (resets[index]) if (t >= resets[index].fall && t < resets[index].rise) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    #1;
    if (loaded) rst_n = !in_reset(clock);
  end

  // interrupt level
  always @(negedge clk) begin
    if (loaded && clock >= 0 && clock < clocks) begin
      while (irq_index + 1 < irq_levels.size() && irq_levels[irq_index+1].start <= clock) begin
        irq_index++;
      end
      if (irq_levels[irq_index].value != "x") begin
        irq_checked++;
        if (irq !== (irq_levels[irq_index].value == "1"))
          error(clock, $sformatf("irq_o %b, expected %s", irq, irq_levels[irq_index].value));
      end
    end
  end

  // forced ring writes
  // Within the geometry limits the ring never has to force a write ahead of a read. The model
  // gives the clocks of the output frames that keep the limits and the timing rules, and a write
  // forced in one of them is charged to that frame.
  always @(negedge clk) begin
    if (loaded && clock >= 0 && clock < clocks && rst_n) begin
      while (span_index < strict_spans.size() && strict_spans[span_index].stop <= clock)
        span_index++;
      if (u_dut.u_ring.forced_o != '0) forced_clocks++;
      if (span_index < strict_spans.size() && strict_spans[span_index].start <= clock) begin
        strict_clocks++;
        if (u_dut.u_ring.forced_o != '0)
          error(clock, $sformatf(
                "ring write forced (%h) in the output frame from clock %0d, which keeps the limits",
                u_dut.u_ring.forced_o,
                strict_spans[span_index].start
                ));
      end
    end
  end

  // port rules
  // Sampled mid-clock, because every input moves 1 ns after the edge and an output of clock t
  // is steady from there to edge t + 1.
  IdleInReset :
  assert property (@(negedge clk) !rst_n |->
      !out_de && !out_hsync && !out_vsync && out_pixel == '0 && !irq && !apb_rsp.pready)
  else error(clock, "an output is not idle in reset");

  PixelsZeroWithoutDe :
  assert property (@(negedge clk) !out_de |-> out_pixel == '0)
  else error(clock, $sformatf("out_pixel_o %h with out_de_o low", out_pixel));

  KnownAfterReset :
  assert property (@(negedge clk) rst_n |-> !$isunknown(
      {out_de, out_hsync, out_vsync, out_pixel, apb_rsp, irq}
  ))
  else error(clock, "an output is unknown");

  // end of the run and watchdog
  always @(negedge clk) begin
    #1;
    if (loaded && clock == clocks - 1) begin
      u_video.finish(clocks);
      u_apb.finish(clocks);
      u_output.finish();
      $display("%0d output lines and %0d pixels checked, %0d pixels not specified",
               u_output.lines_checked, u_output.pixels_checked, u_output.pixels_skipped);
      $display("%0d apb transfers, %0d reads checked, irq_o checked in %0d clocks",
               u_apb.transfers_done, u_apb.reads_checked, irq_checked);
      $display("%0d clocks with a forced ring write, %0d clocks within the limits watched",
               forced_clocks, strict_clocks);
      if (errors != 0) verdict(0, $sformatf("%0d mismatches, first at %s", errors, first_error));
      else verdict(1);
      if (errors != 0) $fatal(1, "run failed");
      $finish;
    end
    if (loaded && clock >= watchdog)
      fail(clock, $sformatf("watchdog expired after %0d clocks", watchdog));
  end

endmodule
