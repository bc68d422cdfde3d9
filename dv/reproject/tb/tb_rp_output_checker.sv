module tb_rp_output_checker
  import gfbc_reproject_pkg::*;
  import tb_rp_pkg::*;
#(
    parameter int unsigned Ppc = 4
) (
    input logic             clk_i,
    input longint           clock_i,
    input logic             out_de_i,
    input logic             out_hsync_i,
    input logic             out_vsync_i,
    input pixel_t [Ppc-1:0] out_pixel_i
);

  localparam longint OffsetLimit = longint'(LineClocksMax);

  typedef enum int {
    NoPixels = 0,
    Checked = 1,
    NotSpecified = 2
  } pixels_e;

  typedef struct {
    longint start;
    longint stop;
    longint hsync;
    bit     vsync;
    longint de_start;
    longint de_end;
    int     pixels;
  } record_t;

  int              record_file = 0;
  int              beat_file = 0;
  bit              loaded = 0;
  longint          clocks = 0;
  record_t         record;
  bit              record_valid = 0;
  longint          covered = 0;
  bit              last_vsync = 0;
  int              frame = -1;
  int              active_line = -1;
  int              beat = 0;
  longint unsigned records_read = 0;
  longint unsigned records_expected = 0;
  longint unsigned beats_read = 0;
  longint unsigned beats_expected = 0;
  longint unsigned pixels_checked = 0;
  longint unsigned pixels_skipped = 0;
  longint unsigned lines_checked = 0;

  function automatic void next_record();
    record_t next;
    int count;
    count = $fscanf(
        record_file,
        "%d %d %d %d %d %d %d\n",
        next.start,
        next.stop,
        next.hsync,
        next.vsync,
        next.de_start,
        next.de_end,
        next.pixels
    );
    if (count != 7) begin
      if (count > 0 || !$feof(record_file))
        fail(clock_i, $sformatf("video_out.txt: record %0d does not parse", records_read + 1));
      fail(clock_i, $sformatf("video_out.txt ends at clock %0d", covered));
    end
    if (next.start != covered || next.stop <= next.start || next.pixels < NoPixels ||
        next.pixels > NotSpecified)
      fail(clock_i, $sformatf(
           "video_out.txt: record %0d from %0d to %0d leaves a gap after clock %0d or is malformed",
           records_read + 1,
           next.start,
           next.stop,
           covered
           ));
    records_read++;
    covered = next.stop;

    if (next.vsync && !last_vsync) begin
      frame++;
      active_line = -1;
      $display("output frame %0d starts at clock %0d", frame, next.start);
    end
    last_vsync = next.vsync;
    if (next.de_end > next.de_start) begin
      active_line++;
      if (next.pixels == Checked) lines_checked++;
    end
    beat = 0;
    record = next;
    record_valid = 1;
  endfunction

  task automatic load(longint run_clocks, longint unsigned records, longint unsigned beats);
    clocks = run_clocks;
    records_expected = records;
    beats_expected = beats;
    record_file = open_file("video_out.txt");
    beat_file = open_file("video_out.hex");
    loaded = 1;
  endtask

  function automatic string place(longint offset);
    string frame_text;
    if (frame < 0) frame_text = "before the first output frame";
    else frame_text = $sformatf("output frame %0d", frame);
    return $sformatf(
        "%s, line record at %0d (active line %0d), offset %0d",
        frame_text,
        record.start,
        active_line,
        offset
    );
  endfunction

  function automatic void check_pixels(longint offset);
    logic [Ppc*PixelWidth-1:0] expected_beat;
    pixel_t [Ppc-1:0] expected;
    if ($fscanf(beat_file, "%h\n", expected_beat) != 1)
      fail(clock_i, $sformatf("video_out.hex ends after %0d beats", beats_read));
    beats_read++;
    expected = expected_beat;
    for (int unsigned lane = 0; lane < Ppc; lane++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        channel_t want;
        channel_t seen;
        want = expected[lane][(Channels-1-channel)*ChannelWidth+:ChannelWidth];
        seen = out_pixel_i[lane][(Channels-1-channel)*ChannelWidth+:ChannelWidth];
        if (seen !== want)
          error(clock_i, $sformatf(
                "%s: x %0d %s expected %02h seen %02h",
                place(
                    offset
                ),
                beat * int'(Ppc) + int'(lane),
                channel_name(
                    channel
                ),
                want,
                seen
                ));
      end
    end
    pixels_checked += longint'(Ppc);
  endfunction

  // output of clock t, sampled in the middle of the clock
  always @(negedge clk_i) begin
    if (loaded && clock_i >= 0 && clock_i < clocks) begin
      longint offset;
      logic   hsync;
      logic   de;
      while (!record_valid || clock_i >= record.stop) next_record();
      offset = clock_i - record.start;
      if (offset > OffsetLimit) offset = OffsetLimit;
      hsync = offset < record.hsync;
      de = offset >= record.de_start && offset < record.de_end;

      if (out_hsync_i !== hsync || out_vsync_i !== record.vsync || out_de_i !== de)
        error(clock_i, $sformatf(
              "%s: de %b hsync %b vsync %b, expected de %b hsync %b vsync %b",
              place(
                  offset
              ),
              out_de_i,
              out_hsync_i,
              out_vsync_i,
              de,
              hsync,
              record.vsync
              ));

      if (de && record.pixels == Checked) check_pixels(offset);
      else if (de) pixels_skipped += longint'(Ppc);
      if (de) beat++;
    end
  end

  function automatic void finish();
    logic [Ppc*PixelWidth-1:0] extra;
    int count;
    record_t next;
    if (covered != clocks)
      fail(clocks, $sformatf("video_out.txt covers clocks to %0d of %0d", covered, clocks));
    count = $fscanf(
        record_file,
        "%d %d %d %d %d %d %d\n",
        next.start,
        next.stop,
        next.hsync,
        next.vsync,
        next.de_start,
        next.de_end,
        next.pixels
    );
    if (count > 0 || !$feof(record_file)) fail(clocks, "video_out.txt has records past the end");
    if ($fscanf(beat_file, "%h\n", extra) == 1)
      fail(clocks, $sformatf("video_out.hex has beats left after %0d", beats_read));
    if (records_read != records_expected || beats_read != beats_expected)
      fail(clocks, $sformatf(
           "%0d output records and %0d beats read, expect.txt says %0d and %0d",
           records_read,
           beats_read,
           records_expected,
           beats_expected
           ));
  endfunction

endmodule
