module tb_sync_source
  import gfbc_pkg::*;
  import tb_pkg::*;
#(
    parameter int Ppc = 4
) (
    input  logic             clk_i,
    output logic             de_o,
    output logic             hsync_o,
    output logic             vsync_o,
    output pixel_t [Ppc-1:0] pixel_o
);

  int unsigned image              [];
  int unsigned image_width = 0;
  int unsigned image_height = 0;
  int unsigned random_state = 1;
  bit          busy = 0;
  int unsigned frames_started = 0;
  int unsigned active_line = 0;
  int unsigned beats_left = 0;

  // a stop request ends the frame in progress without driving another clock
  bit          stop = 0;

  // beats of single line periods of the active area, which override timing.beats in every frame
  // until cleared; a period of zero beats is a blanking line
  int unsigned line_beats         [int unsigned];

  initial begin
    de_o = 1'b0;
    hsync_o = 1'b0;
    vsync_o = 1'b0;
    pixel_o = '0;
  end

  task automatic seed(int unsigned value);
    random_state = value;
  endtask

  task automatic clear_image();
    image = new[0];
    image_width = 0;
    image_height = 0;
  endtask

  task automatic load_image(string path, int unsigned width, int unsigned height);
    int fd;
    int count;
    int unsigned value;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    image = new[width * height];
    count = 0;
    forever begin
      if ($fscanf(fd, "%h\n", value) != 1) break;
      if (count < width * height) image[count] = value;
      count++;
    end
    $fclose(fd);
    if (count != width * height)
      fail($sformatf("%s has %0d pixels, expected %0d", path, count, width * height));
    image_width  = width;
    image_height = height;
  endtask

  function automatic pixel_t junk();
    return pixel_t'(next_random(random_state));
  endfunction

  // one clock of blanking
  task automatic blank(bit hsync, bit vsync);
    if (stop) return;
    de_o <= 1'b0;
    hsync_o <= hsync;
    vsync_o <= vsync;
    for (int lane = 0; lane < Ppc; lane++) pixel_o[lane] <= junk();
    @(posedge clk_i);
  endtask

  task automatic beat(int unsigned line, int unsigned index);
    int unsigned column;
    if (stop) return;
    de_o <= 1'b1;
    hsync_o <= 1'b0;
    vsync_o <= 1'b0;
    for (int lane = 0; lane < Ppc; lane++) begin
      column = index * Ppc + lane;
      if (column < image_width && line < image_height)
        pixel_o[lane] <= pixel_t'(image[line*image_width+column]);
      else pixel_o[lane] <= junk();
    end
    @(posedge clk_i);
  endtask

  function automatic int unsigned period_beats(frame_timing_t timing, int unsigned period);
    return line_beats.exists(period) ? line_beats[period] : timing.beats;
  endfunction

  // HSYNC leads every line and is followed by the rest of the horizontal blanking. A line longer
  // than the timing gets as many more slots as it has more beats.
  task automatic run_line(frame_timing_t timing, bit vsync, bit active, int unsigned line,
                          bit blanking = 1, int beats = -1);
    int unsigned sync_clocks;
    int unsigned gaps_left;
    int unsigned slots;
    int unsigned line_length;
    sync_clocks = (timing.h_blank >= 4) ? 2 : 1;
    if (blanking)
      for (int unsigned clock = 0; clock < timing.h_blank; clock++)
        blank(clock < sync_clocks, vsync);

    if (!active) begin
      repeat (timing.slots) blank(1'b0, vsync);
      return;
    end

    line_length = (beats < 0) ? timing.beats : beats;
    slots = timing.slots;
    if (line_length + timing.gaps > slots) slots = line_length + timing.gaps;
    active_line = line;
    beats_left  = line_length;
    gaps_left   = timing.gaps;
    for (int unsigned slot = 0; slot < slots && !stop; slot++) begin
      if (beats_left == 0) blank(1'b0, 1'b0);
      else if (gaps_left > 0 && next_random(
              random_state
          ) % (beats_left + gaps_left) < gaps_left) begin
        gaps_left--;
        blank(1'b0, 1'b0);
      end else begin
        beat(line, line_length - beats_left);
        beats_left--;
      end
    end
  endtask

  // image lines are counted over the line periods with beats, as the block counts active lines
  task automatic run_frame(frame_timing_t timing);
    int unsigned first_active;
    int unsigned image_line;
    int unsigned beats;
    bit          active;
    busy = 1;
    frames_started++;
    first_active = timing.v_sync + timing.v_back;
    image_line   = 0;
    for (int unsigned line = 0; line < frame_lines(timing) && !stop; line++) begin
      active = line >= first_active && line < first_active + timing.active_lines;
      beats  = active ? period_beats(timing, line - first_active) : 0;
      run_line(timing, line < timing.v_sync, active, image_line, 1'b1, beats);
      if (active && beats != 0) image_line++;
    end
    de_o <= 1'b0;
    hsync_o <= 1'b0;
    vsync_o <= 1'b0;
    beats_left = 0;
    busy = 0;
  endtask

  // VSYNC for one clock and line 0 from the next clock, the earliest the timing rules allow
  task automatic run_frame_early(frame_timing_t timing);
    int unsigned image_line;
    int unsigned beats;
    busy = 1;
    frames_started++;
    blank(1'b0, 1'b1);
    image_line = 0;
    for (int unsigned line = 0; line < timing.active_lines && !stop; line++) begin
      beats = period_beats(timing, line);
      run_line(timing, 1'b0, 1'b1, image_line, line != 0, beats);
      if (beats != 0) image_line++;
    end
    for (int unsigned line = 0; line < timing.v_front && !stop; line++)
      run_line(timing, 1'b0, 1'b0, 0);
    de_o <= 1'b0;
    hsync_o <= 1'b0;
    vsync_o <= 1'b0;
    beats_left = 0;
    busy = 0;
  endtask

  task automatic vsync_pulse();
    blank(1'b0, 1'b1);
    blank(1'b0, 1'b0);
  endtask

  task automatic idle(int unsigned clocks);
    repeat (clocks) blank(1'b0, 1'b0);
  endtask

endmodule
