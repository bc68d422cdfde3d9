module tb_write_checker
  import gfbc_pkg::*;
  import tb_pkg::*;
#(
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault,
    parameter type mem_req_t = gfbc_mem_req_t,
    parameter type mem_rsp_t = gfbc_mem_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     vid_de_i,
    input logic     vid_hsync_i,
    input logic     vid_vsync_i,
    input mem_req_t mem_req_i,
    input mem_rsp_t mem_rsp_i
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned Pitch = row_pitch(Cfg);

  typedef struct {
    mem_addr_t   addr;
    word_t       data;
    int unsigned frame;
  } expected_write_t;

  expected_write_t expected              [         $];

  // input settings that the next input VSYNC makes active
  settings_t       pending_settings;
  bit              pending_valid = 0;
  settings_t       active_settings;
  settings_t       reset_settings;

  // latency
  bit              check_latency = 0;
  int unsigned     latency_bound = 0;
  longint unsigned completed_at          [mem_addr_t];
  int              latency_min = -1;
  int              latency_max = -1;
  int unsigned     latency_samples = 0;

  // drop handling; in serial mode the scan check reads dropped words from the memory, which holds
  // still while the scan runs
  bit              allow_drops = 0;
  bit              drops_from_memory = 0;
  int unsigned     drops = 0;

  // clocks with ready high since the end of each input frame whose writes are not yet over
  int unsigned     ready_clocks_after    [int unsigned];
  bit              abandoned_words       [mem_addr_t];
  int unsigned     retire_clocks = 0;

  longint unsigned blocks_completed = 0;
  int unsigned     writes_seen = 0;
  int unsigned     writes_expected = 0;
  longint unsigned last_write_cycle = 0;

  // input position
  logic            last_vsync = 1'b0;
  logic            last_hsync = 1'b0;
  int unsigned     beat_count = 0;
  int unsigned     lines_seen = 0;

  initial begin
    reset_settings   = '{0, 0, Cfg.max_width, Cfg.max_height, 0, 1023, 0, 1023, 0};
    active_settings  = reset_settings;
    pending_settings = reset_settings;
  end

  task automatic load(string path, int unsigned frame);
    int fd;
    int count;
    expected_write_t entry;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    count = 0;
    forever begin
      if ($fscanf(fd, "%h %h\n", entry.addr, entry.data) != 2) break;
      entry.frame = frame;
      expected.push_back(entry);
      count++;
    end
    $fclose(fd);
    writes_expected += count;
  endtask

  // Writes of a frame that a reset abandoned. Their words keep older contents that the model does
  // not follow, so the scan check reads them from the memory until they are written again.
  function automatic void abandon(int unsigned frame);
    int unsigned kept;
    kept = expected.size();
    foreach (expected[index])
    if (expected[index].frame == frame) abandoned_words[expected[index].addr] = 1;
    expected = expected.find with (item.frame != frame);
    writes_expected -= kept - expected.size();
  endfunction

  // Every word of a frame is delivered within the latency bound of the frame's last beat, and the
  // FIFO then drains in at most one clock with ready high per entry plus one read. Only clocks
  // with ready high are counted, so that a stall of any length cannot retire a queued word.
  function automatic void input_done(int unsigned frame);
    retire_clocks = latency_bound + 2 * Cfg.write_fifo_depth + 64;
    ready_clocks_after[frame] = 0;
  endfunction

  function automatic bit frame_pending(int unsigned frame);
    foreach (expected[index]) if (expected[index].frame <= frame) return 1;
    return 0;
  endfunction

  function automatic void retire(int unsigned frame);
    int unsigned missing;
    missing = 0;
    foreach (expected[index]) if (expected[index].frame <= frame) missing++;
    if (missing != 0 && !allow_drops) begin
      foreach (expected[index])
      if (expected[index].frame <= frame)
        fail($sformatf(
             "%0d writes of frame %0d missing %0d ready clocks after its input ended, first %05h",
             missing,
             frame,
             retire_clocks,
             expected[index].addr
             ));
    end
    if (drops_from_memory)
      foreach (expected[index])
      if (expected[index].frame <= frame) abandoned_words[expected[index].addr] = 1;
    expected = expected.find with (item.frame > frame);
    drops += missing;
  endfunction

  // blocks completed more than "age" clocks ago and not written, so queued or dropped
  function automatic int unsigned words_waiting(longint unsigned age);
    int unsigned count;
    count = 0;
    foreach (completed_at[address]) if (cycle > completed_at[address] + age) count++;
    return count;
  endfunction

  function automatic void next_frame(settings_t settings);
    pending_settings = settings;
    pending_valid = 1;
  endfunction

  // record the clock of the beat that carries the last pixel of each block
  function automatic void note_beat(int unsigned line, int unsigned index);
    int unsigned width;
    int unsigned height;
    int unsigned column;
    width  = active_settings.width;
    height = active_settings.height;
    if (!active_settings.in_enable || line >= height || index >= div_up(width, Ppc)) return;
    if (line % 2 == 0 && line != height - 1) return;
    for (int unsigned lane = 0; lane < Ppc; lane++) begin
      column = index * Ppc + lane;
      if (column < width && (column % 8 == 7 || column == width - 1)) begin
        completed_at[mem_addr_t'((line/2)*Pitch+column/8)] = cycle;
        blocks_completed++;
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_vsync <= 1'b0;
      last_hsync <= 1'b0;
      beat_count <= 0;
      lines_seen <= 0;
      completed_at.delete();
      active_settings = reset_settings;
      pending_valid   = 0;
    end else begin
      if (vid_vsync_i && !last_vsync) begin
        if (pending_valid) active_settings = pending_settings;
        pending_valid = 0;
        lines_seen <= 0;
        beat_count <= 0;
      end else if (vid_hsync_i && !last_hsync) begin
        if (beat_count != 0) lines_seen <= lines_seen + 1;
        beat_count <= 0;
      end else if (vid_de_i) begin
        note_beat(lines_seen, beat_count);
        beat_count <= beat_count + 1;
      end
      last_vsync <= vid_vsync_i;
      last_hsync <= vid_hsync_i;
    end
  end

  // writes against the expected list
  always @(posedge clk_i) begin
    if (rst_ni && mem_req_i.valid && mem_rsp_i.ready && mem_req_i.write) begin
      expected_write_t head;
      int unsigned skipped;
      writes_seen++;
      last_write_cycle = cycle;
      abandoned_words.delete(mem_req_i.addr);
      if ($isunknown(mem_req_i.addr) || $isunknown(mem_req_i.wdata))
        fail($sformatf("write with unknown bits (addr %05h)", mem_req_i.addr));
      if (expected.size() == 0)
        fail($sformatf("unexpected write %05h %032h", mem_req_i.addr, mem_req_i.wdata));

      skipped = 0;
      if (allow_drops)
        while (skipped < expected.size() &&
               (expected[skipped].addr != mem_req_i.addr ||
                expected[skipped].data != mem_req_i.wdata)) begin
          skipped++;
        end
      if (skipped == expected.size()) skipped = 0;
      head = expected[skipped];
      if (head.addr != mem_req_i.addr || head.data != mem_req_i.wdata)
        fail($sformatf(
             "write %0d of frame %0d: got %05h %032h, expected %05h %032h",
             writes_seen - 1,
             head.frame,
             mem_req_i.addr,
             mem_req_i.wdata,
             head.addr,
             head.data
             ));
      drops += skipped;
      if (drops_from_memory)
        for (int unsigned index = 0; index < skipped; index++)
        abandoned_words[expected[index].addr] = 1;
      repeat (skipped + 1) void'(expected.pop_front());

      if (completed_at.exists(mem_req_i.addr)) begin
        int latency;
        latency = int'(cycle - completed_at[mem_req_i.addr]);
        completed_at.delete(mem_req_i.addr);
        if (check_latency) begin
          latency_samples++;
          if (latency_min < 0 || latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
        if (check_latency && latency > int'(latency_bound))
          fail($sformatf(
               "block %05h written %0d clocks after its last pixel, bound %0d",
               mem_req_i.addr,
               latency,
               latency_bound
               ));
      end else if (check_latency)
        fail($sformatf("write %05h without a completed block", mem_req_i.addr));
    end

    // frames whose writes are over, after the write of this clock
    if (rst_ni) begin
      int unsigned over[$];
      over.delete();
      foreach (ready_clocks_after[frame]) begin
        if (mem_rsp_i.ready) ready_clocks_after[frame]++;
        if (ready_clocks_after[frame] >= retire_clocks) over.push_back(frame);
      end
      foreach (over[index]) begin
        retire(over[index]);
        ready_clocks_after.delete(over[index]);
      end
    end
  end

endmodule
