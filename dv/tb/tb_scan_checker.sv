module tb_scan_checker
  import gfbc_pkg::*;
  import tb_pkg::*;
#(
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault,
    parameter type mem_req_t = gfbc_mem_req_t,
    parameter type mem_rsp_t = gfbc_mem_rsp_t
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              scan_de_i,
    input logic                              scan_hsync_i,
    input logic                              scan_vsync_i,
    input logic                              out_de_i,
    input logic                              out_hsync_i,
    input logic                              out_vsync_i,
    input pixel_t   [Cfg.pixels_per_clk-1:0] out_pixel_i,
    input mem_req_t                          mem_req_i,
    input mem_rsp_t                          mem_rsp_i
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned Pitch = row_pitch(Cfg);

  typedef struct packed {
    logic de;
    logic hsync;
    logic vsync;
  } syncs_t;

  typedef struct {
    int unsigned frame;
    int unsigned line;
    int unsigned index;
    settings_t   settings;
  } scan_beat_t;

  // expected images, two frames deep so that the tail of one frame can overlap the next
  int unsigned     image_0                [];
  int unsigned     image_1                [];
  bit              image_valid            [2          ] = '{0, 0};

  settings_t       pending_settings;
  bit              pending_valid = 0;
  int unsigned     pending_frame = 0;
  settings_t       active_settings;
  settings_t       reset_settings;
  int unsigned     active_frame = 0;

  scan_beat_t      beats                  [$          ];
  syncs_t          delayed                [ScanLatency];

  logic            last_vsync = 1'b0;
  logic            last_hsync = 1'b0;
  int unsigned     beat_count = 0;
  int unsigned     lines_seen = 0;

  longint unsigned beats_in = 0;
  longint unsigned beats_out = 0;
  longint unsigned beats_lost = 0;

  // row fetch order
  int unsigned     read_row = 0;
  int unsigned     read_column = 0;
  int unsigned     read_rows = 0;
  int unsigned     read_columns = 0;
  bit              stray_valid = 0;
  mem_addr_t       stray_addr = '0;
  longint unsigned rows_truncated = 0;
  longint unsigned pixels_checked = 0;
  longint unsigned fill_checked = 0;
  longint unsigned pixels_from_memory = 0;

  // frames whose pixels are not compared, and rows that may be late (fill or exact per block)
  bit              skip_frame             [int unsigned];
  int unsigned     late_first             [int unsigned];
  int unsigned     late_last              [int unsigned];
  byte             block_shown            [string];
  longint unsigned beats_skipped = 0;
  longint unsigned late_rows = 0;

  initial begin
    reset_settings   = '{0, 0, Cfg.max_width, Cfg.max_height, 0, 1023, 0, 1023, 0};
    active_settings  = reset_settings;
    pending_settings = reset_settings;
    for (int tap = 0; tap < ScanLatency; tap++) delayed[tap] = '0;
  end

  // expected output of scan frame "frame", made active by the next scan VSYNC
  task automatic next_frame(int unsigned frame, settings_t settings, string path);
    int fd;
    int count;
    int unsigned value;
    int unsigned size;
    pending_settings = settings;
    pending_frame = frame;
    pending_valid = 1;
    image_valid[frame%2] = 0;
    if (!settings.scan_enable) return;

    size = settings.width * settings.height;
    if (frame % 2 == 0) image_0 = new[size];
    else image_1 = new[size];
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    count = 0;
    forever begin
      if ($fscanf(fd, "%h\n", value) != 1) break;
      if (count < size) begin
        if (frame % 2 == 0) image_0[count] = value;
        else image_1[count] = value;
      end
      count++;
    end
    $fclose(fd);
    if (count != size) fail($sformatf("%s has %0d pixels, expected %0d", path, count, size));
    image_valid[frame%2] = 1;
  endtask

  // the decode of the word the memory holds, for words whose last write a reset abandoned
  function automatic pixel_t stored_pixel(scan_beat_t beat, int unsigned column);
    mem_addr_t addr;
    pixel_t    pixel[BlockPixels];
    addr = mem_addr_t'((beat.line / 2) * Pitch + column / 8);
    pixels_from_memory++;
    if (!tb_gfbc.u_block_checker.decode_word(tb_gfbc.u_memory.memory[addr], pixel))
      return pixel_t'(beat.settings.fill);
    return pixel[(beat.line%2)*8+column%8];
  endfunction

  function automatic pixel_t expected_pixel(scan_beat_t beat, int unsigned column);
    if (!beat.settings.scan_enable || beat.line >= beat.settings.height ||
        column >= beat.settings.width)
      return pixel_t'(beat.settings.fill);
    if (tb_gfbc.u_writes.abandoned_words.exists(mem_addr_t'((beat.line / 2) * Pitch + column / 8)))
      return stored_pixel(beat, column);
    if (!image_valid[beat.frame%2])
      fail($sformatf("no expected image for scan frame %0d", beat.frame));
    if (beat.frame % 2 == 0) return pixel_t'(image_0[beat.line*beat.settings.width+column]);
    return pixel_t'(image_1[beat.line*beat.settings.width+column]);
  endfunction

  function automatic void skip(int unsigned frame, string reason);
    skip_frame[frame] = 1;
    $display("scan check of frame %0d skipped: %s", frame, reason);
  endfunction

  function automatic void allow_late_rows(int unsigned frame, int unsigned first,
                                          int unsigned last);
    late_first[frame] = first;
    late_last[frame]  = last;
    $display("scan frame %0d rows %0d to %0d may be late: each block shows its pixels or the fill",
             frame, first, last);
  endfunction

  function automatic bit row_may_be_late(scan_beat_t beat);
    int unsigned row;
    row = beat.line / 2;
    return late_first.exists(
        beat.frame
    ) && row >= late_first[beat.frame] && row <= late_last[beat.frame];
  endfunction

  // a late block shows the fill on both lines of its row, and the stored words of a late row
  // are a prefix of the row because its reads are made and returned in order
  function automatic void note_block(scan_beat_t beat, int unsigned column, byte shown);
    string key;
    byte   state;
    key   = $sformatf("%0d %0d %0d", beat.frame, beat.line / 2, column / 8);
    state = block_shown.exists(key) ? block_shown[key] : 0;
    if (state != 0 && state != shown)
      fail($sformatf(
           "scan frame %0d line %0d block %0d mixes fill and decoded pixels",
           beat.frame,
           beat.line,
           column / 8
           ));
    block_shown[key] = shown;
  endfunction

  // count the late rows of a frame and check that their fill blocks end the row
  function automatic void close_frame(int unsigned frame, settings_t settings);
    int unsigned blocks;
    int unsigned late;
    string       listed;
    if (!late_first.exists(frame)) return;
    blocks = div_up(settings.width, 8);
    late   = 0;
    listed = "";
    for (int unsigned row = late_first[frame]; row <= late_last[frame]; row++) begin
      bit seen_fill;
      seen_fill = 0;
      for (int unsigned block = 0; block < blocks; block++) begin
        string key;
        key = $sformatf("%0d %0d %0d", frame, row, block);
        if (!block_shown.exists(key)) continue;
        if (block_shown[key] == 2) seen_fill = 1;
        else if (seen_fill)
          fail($sformatf(
               "scan frame %0d row %0d: block %0d decoded after a fill block", frame, row, block));
        block_shown.delete(key);
      end
      if (seen_fill) begin
        late_rows++;
        late++;
        if (late <= 8) listed = {listed, $sformatf(" %0d", row)};
      end
    end
    if (late != 0)
      $display(
          "scan frame %0d: %0d rows late (%s%s)",
          frame,
          late,
          listed.substr(
              1, listed.len() - 1
          ),
          (late > 8) ? " and more" : ""
      );
    late_first.delete(frame);
  endfunction

  task automatic check_beat(scan_beat_t beat);
    pixel_t expected;
    pixel_t fill;
    int unsigned column;
    if (skip_frame.exists(beat.frame)) begin
      beats_skipped++;
      return;
    end
    fill = pixel_t'(beat.settings.fill);
    for (int unsigned lane = 0; lane < Ppc; lane++) begin
      column   = beat.index * Ppc + lane;
      expected = expected_pixel(beat, column);
      if (row_may_be_late(
              beat
          ) && column < beat.settings.width && beat.line < beat.settings.height &&
              beat.settings.scan_enable && expected != fill) begin
        if (out_pixel_i[lane] === fill) note_block(beat, column, 2);
        else if (out_pixel_i[lane] === expected) note_block(beat, column, 1);
      end
      if (out_pixel_i[lane] !== expected && !(row_may_be_late(beat) && out_pixel_i[lane] === fill))
        fail($sformatf(
             "scan frame %0d line %0d column %0d: got %06h, expected %06h",
             beat.frame,
             beat.line,
             column,
             out_pixel_i[lane],
             expected
             ));
      if (beat.settings.scan_enable && beat.line < beat.settings.height &&
          column < beat.settings.width)
        pixels_checked++;
      else fill_checked++;
    end
  endtask

  // rows are read in increasing order and each row from its first word, but a row that was
  // handed to the scan before its fetch finished may be cut short
  function automatic void check_read(mem_addr_t addr);
    int unsigned row;
    int unsigned column;
    row = 32'(addr) / Pitch;
    column = 32'(addr) % Pitch;
    if (stray_valid && addr == stray_addr) begin
      stray_valid = 0;
      return;
    end
    if (row == read_row && column == read_column && row < read_rows) begin
      read_column++;
    end else if (row > read_row && row < read_rows && column == 0) begin
      rows_truncated += 64'(row - read_row);
      read_row = row;
      read_column = 1;
    end else
      fail($sformatf(
           "read %05h (row %0d word %0d), expected row %0d word %0d of %0d rows",
           addr,
           row,
           column,
           read_row,
           read_column,
           read_rows
           ));
    if (read_column == read_columns) begin
      read_row++;
      read_column = 0;
    end
  endfunction

  function automatic void start_reads(settings_t settings, logic read_presented, mem_addr_t addr);
    read_row = 0;
    read_column = 0;
    read_rows = settings.scan_enable ? div_up(settings.height, 2) : 0;
    read_columns = div_up(settings.width, 8);
    stray_valid = read_presented;
    stray_addr = addr;
  endfunction

  // scan inputs, with the settings a scan VSYNC copies applied from the next clock
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_vsync <= 1'b0;
      last_hsync <= 1'b0;
      beat_count <= 0;
      lines_seen <= 0;
      active_settings = reset_settings;
      pending_valid = 0;
      read_rows = 0;
      stray_valid = 0;
      beats_lost += beats.size();
      beats.delete();
    end else begin
      if (mem_req_i.valid && mem_rsp_i.ready && !mem_req_i.write) check_read(mem_req_i.addr);

      // a read presented at the VSYNC belongs to the frame before
      if (scan_vsync_i && !last_vsync) begin
        if (pending_valid) begin
          active_settings = pending_settings;
          active_frame = pending_frame;
        end
        pending_valid = 0;
        start_reads(active_settings, mem_req_i.valid && !mem_req_i.write && !mem_rsp_i.ready,
                    mem_req_i.addr);
        lines_seen <= 0;
        beat_count <= 0;
      end else if (scan_hsync_i && !last_hsync) begin
        if (beat_count != 0) lines_seen <= lines_seen + 1;
        beat_count <= 0;
      end else if (scan_de_i) begin
        beats.push_back('{active_frame, lines_seen, beat_count, active_settings});
        beats_in++;
        beat_count <= beat_count + 1;
      end
      last_vsync <= scan_vsync_i;
      last_hsync <= scan_hsync_i;
    end
  end

  // outputs are the scan inputs delayed by ScanLatency and low for ScanLatency clocks after reset
  always @(posedge clk_i) begin
    syncs_t expected;
    expected = rst_ni ? delayed[ScanLatency-1] : '0;
    if (out_de_i !== expected.de || out_hsync_i !== expected.hsync ||
        out_vsync_i !== expected.vsync)
      fail($sformatf(
           "scan outputs de/hsync/vsync %b%b%b, expected %b%b%b",
           out_de_i,
           out_hsync_i,
           out_vsync_i,
           expected.de,
           expected.hsync,
           expected.vsync
           ));
    for (int tap = ScanLatency - 1; tap > 0; tap--) delayed[tap] <= delayed[tap-1];
    delayed[0] <= rst_ni ? '{scan_de_i, scan_hsync_i, scan_vsync_i} : '0;
    if (!rst_ni) for (int tap = 1; tap < ScanLatency; tap++) delayed[tap] <= '0;

    if (rst_ni && out_de_i === 1'b1) begin
      if (beats.size() == 0) fail("output beat without a scan beat");
      check_beat(beats.pop_front());
      beats_out++;
    end
  end

endmodule
