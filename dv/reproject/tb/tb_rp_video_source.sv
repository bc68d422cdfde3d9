module tb_rp_video_source
  import gfbc_reproject_pkg::*;
  import tb_rp_pkg::*;
#(
    parameter int unsigned Ppc = 4
) (
    input  logic             clk_i,
    input  longint           clock_i,
    output logic             de_o,
    output logic             hsync_o,
    output logic             vsync_o,
    output pixel_t [Ppc-1:0] pixel_o
);

  typedef struct {
    longint start;
    int     length;
    int     hsync;
    bit     vsync;
    int     vsync_at;
    int     de_start;
    int     de_end;
    int     gap_start;
    int     gap_end;
  } line_t;

  int              line_file = 0;
  int              beat_file = 0;
  bit              loaded = 0;
  line_t           line;
  bit              line_valid = 0;
  longint          line_end = 0;
  longint unsigned lines_read = 0;
  longint unsigned beats_read = 0;
  longint unsigned lines_expected = 0;
  longint unsigned beats_expected = 0;

  initial begin
    de_o = 1'b0;
    hsync_o = 1'b0;
    vsync_o = 1'b0;
    pixel_o = '0;
  end

  function automatic bit read_line(output line_t record);
    int count;
    count = $fscanf(
        line_file,
        "%d %d %d %d %d %d %d %d %d\n",
        record.start,
        record.length,
        record.hsync,
        record.vsync,
        record.vsync_at,
        record.de_start,
        record.de_end,
        record.gap_start,
        record.gap_end
    );
    if (count == 9) return 1;
    if (!$feof(line_file) || count > 0)
      fail(clock_i, $sformatf("video_in.txt: record %0d does not parse", lines_read + 1));
    return 0;
  endfunction

  function automatic void next_line();
    line_t record;
    line_valid = read_line(record);
    if (!line_valid) return;
    if (record.start < line_end || record.length < 1)
      fail(clock_i, $sformatf(
           "video_in.txt: record %0d at clock %0d overlaps the one before or is empty",
           lines_read + 1,
           record.start
           ));
    lines_read++;
    line = record;
    line_end = record.start + longint'(record.length);
  endfunction

  function automatic logic [Ppc*PixelWidth-1:0] next_beat();
    logic [Ppc*PixelWidth-1:0] beat;
    if ($fscanf(beat_file, "%h\n", beat) != 1)
      fail(clock_i, $sformatf("video_in.hex ends after %0d beats", beats_read));
    beats_read++;
    return beat;
  endfunction

  task automatic load(longint unsigned lines, longint unsigned beats);
    lines_expected = lines;
    beats_expected = beats;
    line_file = open_file("video_in.txt");
    beat_file = open_file("video_in.hex");
    next_line();
    loaded = 1;
  endtask

  // drive clock t from its line record
  always @(posedge clk_i) begin
    #1;
    if (loaded) begin
      int offset;
      bit de;
      while (line_valid && clock_i >= line_end) next_line();
      if (line_valid && clock_i >= line.start) begin
        offset = int'(clock_i - line.start);
        de = offset >= line.de_start && offset < line.de_end &&
            !(offset >= line.gap_start && offset < line.gap_end);
        hsync_o = offset < line.hsync;
        vsync_o = offset < line.vsync_at ? line.vsync : !line.vsync;
        de_o = de;
        pixel_o = de ? next_beat() : '0;
      end else begin
        de_o = 1'b0;
        hsync_o = 1'b0;
        vsync_o = 1'b0;
        pixel_o = '0;
      end
    end
  end

  // every record driven to its end and every beat used
  function automatic void finish(longint clocks);
    logic [Ppc*PixelWidth-1:0] beat;
    if (line_valid && line_end > clocks)
      fail(clocks, $sformatf("video_in.txt: line at clock %0d runs past the end", line.start));
    if (line_valid) next_line();
    if (line_valid)
      fail(clocks, $sformatf("video_in.txt: line at clock %0d never driven", line.start));
    if (lines_read != lines_expected)
      fail(clocks, $sformatf(
           "video_in.txt has %0d lines, args.txt says %0d", lines_read, lines_expected));
    if ($fscanf(beat_file, "%h\n", beat) == 1)
      fail(clocks, $sformatf("video_in.hex has beats left after %0d", beats_read));
    if (beats_read != beats_expected)
      fail(clocks, $sformatf("%0d input beats driven, args.txt says %0d", beats_read, beats_expected
           ));
  endfunction

endmodule
