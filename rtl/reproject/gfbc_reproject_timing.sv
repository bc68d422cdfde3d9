module gfbc_reproject_timing
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  video_sync_t                            in_sync_i,
    input  frame_size_t                            frame_size_i,
    // only the enable gates the transform starts
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_settings_t                        settings_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   in_frame_o,
    output in_beat_t                               in_beat_o,
    output video_sync_t                            out_sync_o,
    output logic                                   frame_start_o,
    output logic                                   line_start_o,
    output line_info_t                             line_o,
    output logic             [LineValidCopies-1:0] line_valid_o,
    output raster_t                                raster_o,
    output transform_start_t                       transform_o,
    output logic                                   geometry_error_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned PpcShift = $clog2(Cfg.pixels_per_clk);
  localparam int unsigned LineDelay = line_delay(Cfg);
  localparam int unsigned RingWidth = ring_pos_width(Cfg);
  localparam int unsigned DescDepth = LineDelay;
  localparam int unsigned DescCountWidth = $clog2(DescDepth + 1);
  localparam int unsigned FrameDescDepth = DescDepth / 2;

  // clocks of the replay, counted from the input line start as the unit sees it
  localparam int unsigned LeadLoadOffset = OutputDelay - InputLatency - PreludeLead - 2;
  localparam int unsigned OutTap = PreludeLead - OutputLatency;
  localparam int unsigned RasterTap = PreludeLead - RasterLead;
  localparam int unsigned PatternTaps = OutTap + 1;
  localparam int unsigned StartCount = PreludeLead;
  localparam int unsigned TransformCount = PreludeLead + 1;

  localparam int unsigned RunWidth = $clog2(HBlankMin + 1);
  localparam int unsigned VBlankWidth = $clog2(vblank_min(MaxWidthHigh) + 1);
  localparam int unsigned WaitWidth = VertexColWidth + 2;
  localparam int unsigned RowSlots = 3;
  localparam int unsigned BandStartRows = 2;

  localparam line_clock_t LineClockLast = line_clock_t'(LineClocksMax);
  localparam line_clock_t LineClocksLow = line_clock_t'(LineClocksMin);
  localparam line_clock_t LeadLoadClock = line_clock_t'(LeadLoadOffset);
  localparam line_clock_t StartClock = line_clock_t'(StartCount);
  localparam line_clock_t TransformClock = line_clock_t'(TransformCount);
  localparam logic [RunWidth-1:0] HBlankRun = RunWidth'(HBlankMin);
  localparam logic [RunWidth-1:0] PorchRun = RunWidth'(FrontPorchMin);
  localparam beat_t BeatLast = '1;
  localparam row_t RowLast = '1;
  localparam logic [VBlankWidth-1:0] VBlankLast = '1;
  localparam logic [RowInBandWidth-1:0] BandLastRow = '1;
  localparam logic [BandSlotWidth-1:0] SlotLast = BandSlotWidth'(RowSlots - 1);
  localparam frame_size_t SizeReset = '{
      width: size_t'(Cfg.max_width),
      height: size_t'(Cfg.max_height)
  };

  typedef logic [RingWidth-1:0] ring_count_t;
  typedef logic [DescCountWidth-1:0] desc_count_t;
  typedef logic [RunWidth-1:0] run_t;
  typedef logic [VBlankWidth-1:0] vblank_t;
  typedef logic [VertexColWidth-1:0] columns_t;
  typedef logic [WaitWidth-1:0] wait_t;
  typedef logic [LineClockWidth:0] line_sum_t;
  typedef logic [FrameTagWidth-1:0] frame_tag_t;

  // a descriptor as it is queued, its line part every line and its frame part once a frame
  typedef struct packed {
    logic replay;
    logic frame_start;
    logic vsync;
    logic active;
    line_clock_t hsync_end;
    line_clock_t de_start;
    line_clock_t de_end;
  } desc_line_t;

  typedef struct packed {
    size_t width;
    size_t height;
    ring_pos_t ring_base;
    frame_tag_t frame_tag;
  } desc_frame_t;

  typedef struct packed {
    row_t row;
    logic [BandSlotWidth-1:0] slot;
  } row_pos_t;

  typedef struct packed {
    logic armed;
    logic both_active;
    line_clock_t length;
    line_clock_t porch_end;
    line_clock_t de_end;
    line_clock_t de_start;
  } replay_check_t;

  function automatic line_clock_t clock_step(line_clock_t value);
    return value == LineClockLast ? value : value + line_clock_t'(1);
  endfunction

  function automatic row_pos_t row_step(row_pos_t value);
    row_pos_t next;
    next.row  = value.row + row_t'(1);
    next.slot = value.slot;
    if (value.row[RowInBandWidth-1:0] == BandLastRow) begin
      next.slot = value.slot == SlotLast ? '0 : value.slot + BandSlotWidth'(1);
    end
    return next;
  endfunction

  // the fraction of a cell drops out of the rounded width
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic columns_t frame_columns_of(size_t width);
    size_t rounded;
    rounded = width + size_t'(CellSize - 1);
    return columns_t'(rounded >> CellShift) + columns_t'(1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // input edges
  video_sync_t sync_q;
  logic line_start;
  logic vsync_rise;
  logic vsync_edge;
  logic hsync_fall;
  logic de_fall;

  // input line record
  logic line_open_q;
  line_clock_t offset_q;
  line_clock_t offset;
  line_clock_t hsync_end_q;
  line_clock_t de_start_q;
  line_clock_t de_end_q;
  logic line_active_q;
  logic line_vsync_q;
  logic line_frame_start_q;
  logic line_replay_q;
  logic line_long_q;
  logic prev_active_q;
  logic active_now;
  logic replay_now;
  logic prev_active_now;
  logic first_de;
  logic frame_seen_q;
  logic frame_start_next;

  // input frame
  frame_size_t size_q;
  beat_t beats_q;
  beat_t last_beat_q;
  row_t rows_q;
  logic rows_done_q;
  logic rows_checked;

  // ring placement
  ring_count_t ring_count_q;
  ring_count_t line_pos_q;
  ring_count_t ring_base_q;
  beat_t beat_q;
  beat_t beat_now;

  // blanking runs
  run_t de_low_q;
  run_t hsync_low_q;

  // input checks
  logic check_vsync;
  logic check_sync_de;
  logic check_contiguous;
  logic check_length;
  logic check_porch;
  logic check_hblank;
  logic check_rows;
  logic check_beats;

  // descriptors
  line_desc_t desc_in;
  desc_line_t line_in;
  desc_line_t line_head;
  desc_frame_t frame_in;
  desc_frame_t frame_head;
  logic desc_push;
  logic desc_pop;
  logic desc_full;
  logic frame_push;
  // a pop always finds LD - 1 entries, and a frame part is pushed only below LD / 2, which the
  // fifos check
  /* verilator lint_off UNUSEDSIGNAL */
  logic desc_empty;
  logic frame_full;
  logic frame_empty;
  logic [$clog2(FrameDescDepth+1)-1:0] frame_count;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_count_t desc_count;
  logic replay_pushed_q;
  logic replay_popped_q;
  logic frame_pop_q;
  logic first_pop_q;
  ring_pos_t first_ring_base_q;
  line_desc_t staging_q;
  logic staging_valid_q;

  // lead replay
  logic lead_load;
  line_desc_t lead_next;
  // the lead line takes its frame size from the frame start line, so its own copy goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  line_desc_t lead_q;
  /* verilator lint_on UNUSEDSIGNAL */
  line_clock_t lead_clock_q;
  video_sync_t pattern_d;
  video_sync_t [PatternTaps-1:0] pattern_q;
  row_pos_t next_row_q;
  row_pos_t lead_row_q;
  frame_size_t out_size_q;
  columns_t columns_q;
  wait_t triple_columns_q;
  vblank_t vblank_limit_q;
  logic band_next_ok_q;

  // output strobes
  line_info_t line_q;
  logic line_valid_d;
  logic [LineValidCopies-1:0] line_valid_q;
  raster_t raster_q;
  logic line_start_q;
  logic frame_start_q;
  transform_start_t transform_q;
  transform_start_t transform_d;
  wait_t row_one_wait_q;
  logic lead_frame_start;
  logic lead_band_start;

  // replay checks
  replay_check_t replay_check_q;
  logic porch_armed_q;
  logic porch_fail_q;
  logic hblank_armed_q;
  line_sum_t hblank_have_q;
  line_sum_t hblank_need_q;
  logic vblank_start_q;
  logic vblank_armed_q;
  vblank_t vblank_count_q;
  logic check_out_porch;
  logic check_out_hblank;
  logic check_vblank;
  logic geometry_error_d;
  logic geometry_error_q;

  // frames that keep the rules
  frame_tag_t in_tag_q;
  frame_tag_t in_tag;
  frame_tag_t drawn_tag_q;
  frame_tag_t drawn_tag;
  frame_tag_t error_tag_q;
  frame_tag_t error_tag;
  logic error_seen_q;
  logic error_seen;
  logic rules_kept_q;

  // input edges
  // the syncs before the first clock after reset count as low
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= in_sync_i;
    end
  end

  assign line_start = in_sync_i.hsync && !sync_q.hsync;
  assign vsync_rise = in_sync_i.vsync && !sync_q.vsync;
  assign vsync_edge = in_sync_i.vsync != sync_q.vsync;
  assign hsync_fall = !in_sync_i.hsync && sync_q.hsync;
  assign de_fall = !in_sync_i.de && sync_q.de;

  assign offset = line_start ? '0 : offset_q;
  assign active_now = !line_start && line_active_q;
  assign replay_now = line_start ? frame_seen_q || vsync_rise : line_replay_q;
  assign prev_active_now = line_start ? line_active_q : prev_active_q;
  assign first_de = in_sync_i.de && !active_now;
  assign frame_start_next = in_sync_i.vsync && !(line_vsync_q && line_replay_q);
  assign beat_now = line_start ? '0 : beat_q;

  // input line record
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      line_open_q <= 1'b0;
      offset_q <= '0;
      hsync_end_q <= '0;
      de_start_q <= '0;
      de_end_q <= '0;
      line_active_q <= 1'b0;
      line_vsync_q <= 1'b0;
      line_frame_start_q <= 1'b0;
      line_replay_q <= 1'b0;
      line_long_q <= 1'b0;
      prev_active_q <= 1'b0;
      frame_seen_q <= 1'b0;
    end else begin
      offset_q <= line_start ? line_clock_t'(1) : clock_step(offset_q);
      line_long_q <= !line_start && (line_long_q || offset_q == LineClockLast);

      if (line_start) begin
        line_open_q <= 1'b1;
        line_vsync_q <= in_sync_i.vsync;
        line_frame_start_q <= frame_start_next;
        line_replay_q <= replay_now;
        prev_active_q <= line_active_q;
      end
      line_active_q <= active_now || in_sync_i.de;

      if (hsync_fall) begin
        hsync_end_q <= offset;
      end
      if (first_de) begin
        de_start_q <= offset;
      end
      if (de_fall) begin
        de_end_q <= offset;
      end

      if (vsync_rise) begin
        frame_seen_q <= 1'b1;
      end
    end
  end

  // input frame size, taken at the vsync edge
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      size_q <= SizeReset;
      beats_q <= beat_t'(((Cfg.max_width - 1) >> PpcShift) + 1);
      last_beat_q <= beat_t'((Cfg.max_width - 1) >> PpcShift);
    end else if (vsync_rise) begin
      size_q <= frame_size_i;
      beats_q <= beat_t'((frame_size_i.width - size_t'(1)) >> PpcShift) + beat_t'(1);
      last_beat_q <= beat_t'((frame_size_i.width - size_t'(1)) >> PpcShift);
    end
  end

  // ring placement and beats
  // every active line since reset takes the next ring position, framed or not
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ring_count_q <= '0;
      line_pos_q <= '0;
      ring_base_q <= '0;
      beat_q <= '0;
    end else begin
      if (first_de) begin
        ring_count_q <= ring_count_q + ring_count_t'(1);
        line_pos_q   <= ring_count_q;
      end
      if (line_start && frame_start_next) begin
        ring_base_q <= ring_count_q;
      end
      if (in_sync_i.de && beat_now != BeatLast) begin
        beat_q <= beat_now + beat_t'(1);
      end else begin
        beat_q <= beat_now;
      end
    end
  end

  always_comb begin
    in_beat_o = '0;
    in_beat_o.valid = in_sync_i.de && beat_now <= last_beat_q;
    in_beat_o.first = first_de;
    in_beat_o.last = in_sync_i.de && beat_now == last_beat_q;
    in_beat_o.ring_pos = first_de ? ring_pos_t'(ring_count_q) : ring_pos_t'(line_pos_q);
    in_beat_o.beat = beat_now;
  end

  assign in_frame_o = vsync_rise;

  // blanking runs
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      de_low_q <= HBlankRun;
      hsync_low_q <= PorchRun;
    end else begin
      if (in_sync_i.de) begin
        de_low_q <= '0;
      end else if (de_low_q != HBlankRun) begin
        de_low_q <= de_low_q + run_t'(1);
      end
      if (in_sync_i.hsync) begin
        hsync_low_q <= '0;
      end else if (hsync_low_q != PorchRun) begin
        hsync_low_q <= hsync_low_q + run_t'(1);
      end
    end
  end

  // active lines of the frame
  // the count is checked at the first blank line after the run of active lines, or at the next
  // frame start when no blank line came between
  assign rows_checked = line_start && line_replay_q && !line_active_q && rows_q != '0 && !rows_done_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rows_q <= '0;
      rows_done_q <= 1'b0;
    end else if (vsync_rise) begin
      rows_q <= '0;
      rows_done_q <= 1'b0;
    end else begin
      if (first_de && replay_now && rows_q != RowLast) begin
        rows_q <= rows_q + row_t'(1);
      end
      if (rows_checked) begin
        rows_done_q <= 1'b1;
      end
    end
  end

  // input checks
  assign check_vsync = vsync_edge && !line_start;
  assign check_sync_de = replay_now && in_sync_i.de && (in_sync_i.hsync || in_sync_i.vsync);
  assign check_contiguous = replay_now && in_sync_i.de && !sync_q.de && active_now;
  assign check_length = line_replay_q && ((line_start && offset_q < LineClocksLow) ||
      (!line_start && offset_q == LineClockLast && !line_long_q));
  assign check_porch = line_start && line_replay_q &&
      (line_active_q ? de_low_q < PorchRun : hsync_low_q < PorchRun);
  assign check_hblank = replay_now && first_de && prev_active_now && de_low_q < HBlankRun;
  assign check_beats = line_start && line_replay_q && line_active_q && beat_q != beats_q;
  assign check_rows = (rows_checked && size_t'(rows_q) != size_q.height) ||
      (vsync_rise && frame_seen_q && !rows_done_q && size_t'(rows_q) != size_q.height) ||
      (replay_now && first_de && rows_done_q && !vsync_rise);

  // descriptors
  // A descriptor is popped by the push of the line LD lines later and waits in the staging
  // register until the lead replay takes it, so the queue never holds more than LD - 1. Its frame
  // size, ring base and tag change only at a frame start and are queued with the replayed frame
  // starts alone, which are at least two lines apart, so their queue never holds more than
  // LD / 2. The staging register takes them a clock after the line part, which keeps the queue
  // head off the pop path, and keeps them for the lines that follow. The first replayed line after
  // reset is not a frame start when the input VSYNC rose inside a line, so the ring base of the
  // lines before the first frame start is kept on its own.
  always_comb begin
    desc_in = '0;
    desc_in.replay = line_replay_q;
    desc_in.frame_start = line_frame_start_q;
    desc_in.vsync = line_vsync_q;
    desc_in.active = line_active_q;
    desc_in.hsync_end = hsync_end_q;
    desc_in.de_start = de_start_q;
    desc_in.de_end = sync_q.de ? offset_q : de_end_q;
    desc_in.width = size_q.width;
    desc_in.height = size_q.height;
    desc_in.ring_base = ring_pos_t'(ring_base_q);
    desc_in.frame_tag = in_tag_q;
  end

  always_comb begin
    line_in.replay = desc_in.replay;
    line_in.frame_start = desc_in.frame_start;
    line_in.vsync = desc_in.vsync;
    line_in.active = desc_in.active;
    line_in.hsync_end = desc_in.hsync_end;
    line_in.de_start = desc_in.de_start;
    line_in.de_end = desc_in.de_end;
    frame_in.width = desc_in.width;
    frame_in.height = desc_in.height;
    frame_in.ring_base = desc_in.ring_base;
    frame_in.frame_tag = desc_in.frame_tag;
  end

  assign desc_push  = line_start && line_open_q;
  assign desc_pop   = desc_push && desc_count == desc_count_t'(DescDepth - 1);
  assign frame_push = desc_push && line_in.frame_start && line_in.replay;

  gfbc_fifo #(
      .data_t(desc_line_t),
      .Depth (DescDepth)
  ) u_descriptors (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (desc_push),
      .data_i (line_in),
      .full_o (desc_full),
      .pop_i  (desc_pop),
      .data_o (line_head),
      .empty_o(desc_empty),
      .count_o(desc_count)
  );

  gfbc_fifo #(
      .data_t(desc_frame_t),
      .Depth (FrameDescDepth)
  ) u_frame_descriptors (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (frame_push),
      .data_i (frame_in),
      .full_o (frame_full),
      .pop_i  (frame_pop_q),
      .data_o (frame_head),
      .empty_o(frame_empty),
      .count_o(frame_count)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      replay_pushed_q <= 1'b0;
      replay_popped_q <= 1'b0;
      frame_pop_q <= 1'b0;
      first_pop_q <= 1'b0;
    end else begin
      if (desc_push && line_in.replay) begin
        replay_pushed_q <= 1'b1;
      end
      if (desc_pop && line_head.replay) begin
        replay_popped_q <= 1'b1;
      end
      frame_pop_q <= desc_pop && line_head.frame_start && line_head.replay;
      first_pop_q <= desc_pop && line_head.replay && !replay_popped_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_push && line_in.replay && !replay_pushed_q) begin
      first_ring_base_q <= frame_in.ring_base;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_pop_q) begin
      staging_q.ring_base <= first_ring_base_q;
    end
    if (desc_pop) begin
      staging_q.replay <= line_head.replay;
      staging_q.frame_start <= line_head.frame_start;
      staging_q.vsync <= line_head.vsync;
      staging_q.active <= line_head.active;
      staging_q.hsync_end <= line_head.hsync_end;
      staging_q.de_start <= line_head.de_start;
      staging_q.de_end <= line_head.de_end;
    end
    if (frame_pop_q) begin
      staging_q.width <= frame_head.width;
      staging_q.height <= frame_head.height;
      staging_q.ring_base <= frame_head.ring_base;
      staging_q.frame_tag <= frame_head.frame_tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      staging_valid_q <= 1'b0;
    end else if (line_start) begin
      staging_valid_q <= desc_pop;
    end
  end

  // lead replay
  // the lead counter runs PreludeLead + 1 clocks ahead of the output line start
  assign lead_load = !line_start && offset_q == LeadLoadClock;

  always_comb begin
    lead_next = staging_q;
    lead_next.replay = staging_valid_q && staging_q.replay;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= '0;
      lead_clock_q <= LineClockLast;
    end else if (lead_load) begin
      lead_q <= lead_next;
      lead_clock_q <= '0;
    end else begin
      lead_clock_q <= clock_step(lead_clock_q);
    end
  end

  always_comb begin
    pattern_d.hsync = lead_q.replay && lead_clock_q < lead_q.hsync_end;
    pattern_d.de = lead_q.replay && lead_q.active && lead_clock_q >= lead_q.de_start &&
        lead_clock_q < lead_q.de_end;
    pattern_d.vsync = lead_q.replay && lead_q.vsync;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pattern_q <= '0;
    end else begin
      pattern_q <= {pattern_q[PatternTaps-2:0], pattern_d};
    end
  end

  assign out_sync_o = pattern_q[OutTap];

  // output frame and row of the lead line
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      next_row_q <= '0;
      lead_row_q <= '0;
      out_size_q <= SizeReset;
    end else if (lead_load && lead_next.replay) begin
      if (lead_next.frame_start) begin
        lead_row_q <= '0;
        next_row_q <= lead_next.active ? row_step('0) : '0;
        out_size_q.width <= lead_next.width;
        out_size_q.height <= lead_next.height;
      end else begin
        lead_row_q <= next_row_q;
        if (lead_next.active) begin
          next_row_q <= row_step(next_row_q);
        end
      end
    end
  end

  // derived from the frame size, settled long before the output vsync
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      columns_q <= frame_columns_of(SizeReset.width);
      triple_columns_q <= '0;
      vblank_limit_q <= '0;
      band_next_ok_q <= 1'b0;
    end else begin
      columns_q <= frame_columns_of(out_size_q.width);
      triple_columns_q <= wait_t'(columns_q) + wait_t'({columns_q, 1'b0});
      vblank_limit_q <= vblank_t'({triple_columns_q, 1'b0}) + vblank_t'(VBlankBase - 1);
      band_next_ok_q <= size_t'(lead_row_q.row) + size_t'(1) < out_size_q.height;
    end
  end

  // line setup, raster and strobes
  assign lead_frame_start = lead_q.replay && lead_q.frame_start;
  assign lead_band_start = lead_q.replay && lead_q.active &&
      lead_row_q.row[RowInBandWidth-1:0] == BandLastRow && band_next_ok_q;

  assign line_valid_d = pattern_d.de && lead_clock_q == lead_q.de_start;

  // kept, or synthesis merges the line valid into one of its copies
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
      raster_q <= '0;
      line_start_q <= 1'b0;
      frame_start_q <= 1'b0;
    end else begin
      line_q.valid <= line_valid_d;
      line_q.y <= lead_row_q.row;
      line_q.band <= lead_row_q.row[RowWidth-1:RowInBandWidth];
      line_q.band_slot <= lead_row_q.slot;
      line_q.row_in_band <= lead_row_q.row[RowInBandWidth-1:0];
      line_q.width <= out_size_q.width;
      line_q.height <= out_size_q.height;
      line_q.ring_base <= lead_q.ring_base;
      line_q.rules_kept <= !error_seen;

      raster_q.valid <= pattern_q[RasterTap-1].de;
      raster_q.first <= pattern_q[RasterTap-1].de && !pattern_q[RasterTap].de;
      raster_q.last <= pattern_q[RasterTap-1].de && !pattern_q[RasterTap-2].de;
      if (pattern_q[RasterTap-1].de && !pattern_q[RasterTap].de) begin
        raster_q.beat <= '0;
      end else if (pattern_q[RasterTap-1].de && raster_q.beat != BeatLast) begin
        raster_q.beat <= raster_q.beat + beat_t'(1);
      end

      line_start_q  <= lead_q.replay && lead_q.active && lead_clock_q == StartClock;
      frame_start_q <= lead_frame_start && lead_clock_q == StartClock;
    end
  end

  // The line valid of the descriptor loads about a hundred line registers in the coordinate
  // unit, so copies of it go out beside the descriptor. Each copy has an always_ff of its own
  // with the keep attribute, or synthesis merges the copies.
  for (genvar copy = 0; copy < LineValidCopies; copy++) begin : gen_line_valid
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        line_valid_q[copy] <= 1'b0;
      end else begin
        line_valid_q[copy] <= line_valid_d;
      end
    end
  end

  assign line_o = line_q;
  assign line_valid_o = line_valid_q;
  assign raster_o = raster_q;
  assign line_start_o = line_start_q;
  assign frame_start_o = frame_start_q;

  // transform starts
  // row 1 waits 3 C clocks after row 0 and the next output vsync cancels a wait still running
  always_comb begin
    transform_d = '0;
    transform_d.columns = columns_q;
    if (row_one_wait_q == wait_t'(1)) begin
      transform_d.valid = 1'b1;
      transform_d.row   = VertexRowWidth'(1);
      transform_d.slot  = BandSlotWidth'(1);
    end else if (lead_clock_q == TransformClock && lead_frame_start) begin
      transform_d.valid = 1'b1;
    end else if (lead_clock_q == TransformClock && lead_band_start) begin
      transform_d.valid = 1'b1;
      transform_d.row = VertexRowWidth'(lead_row_q.row[RowWidth-1:RowInBandWidth]) +
          VertexRowWidth'(BandStartRows);
      transform_d.slot = lead_row_q.slot == '0 ? SlotLast : lead_row_q.slot - BandSlotWidth'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      transform_q <= '0;
      row_one_wait_q <= '0;
    end else begin
      transform_q <= transform_d;
      if (lead_clock_q == StartClock && lead_frame_start) begin
        row_one_wait_q <= '0;
      end else if (lead_clock_q == TransformClock && lead_frame_start) begin
        row_one_wait_q <= triple_columns_q;
      end else if (row_one_wait_q != '0) begin
        row_one_wait_q <= row_one_wait_q - wait_t'(1);
      end
    end
  end

  always_comb begin
    transform_o = transform_q;
    transform_o.valid = transform_q.valid && settings_i.enable;
    transform_o.rules_kept = rules_kept_q;
  end

  // replay checks
  // the output line takes the length of the input line LD lines later, so the front porch and
  // the horizontal blanking are checked again on the replay
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      replay_check_q <= '0;
      porch_armed_q  <= 1'b0;
      porch_fail_q   <= 1'b0;
      hblank_armed_q <= 1'b0;
      hblank_have_q  <= '0;
      hblank_need_q  <= '0;
    end else begin
      replay_check_q.armed <= lead_load && lead_q.replay;
      replay_check_q.both_active <= lead_q.active && lead_next.replay && lead_next.active;
      replay_check_q.length <= lead_clock_q;
      replay_check_q.porch_end <= lead_q.active ? lead_q.de_end : lead_q.hsync_end;
      replay_check_q.de_end <= lead_q.de_end;
      replay_check_q.de_start <= lead_next.de_start;

      porch_armed_q <= replay_check_q.armed;
      porch_fail_q <= replay_check_q.porch_end >= replay_check_q.length;
      hblank_armed_q <= replay_check_q.armed && replay_check_q.both_active;
      hblank_have_q <= line_sum_t'(replay_check_q.length) + line_sum_t'(replay_check_q.de_start);
      hblank_need_q <= line_sum_t'(replay_check_q.de_end) + line_sum_t'(HBlankMin - 1);
    end
  end

  assign check_out_porch  = porch_armed_q && porch_fail_q;
  assign check_out_hblank = hblank_armed_q && hblank_have_q < hblank_need_q;

  // vertical blanking, from the output vsync to the first DE of line 0
  // The count runs on the lead replay, OutTap + 1 clocks ahead of the pins, so that the line setup
  // of line 0 already knows whether its frame keeps the rule.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      vblank_start_q <= 1'b0;
      vblank_armed_q <= 1'b0;
      vblank_count_q <= '0;
    end else begin
      vblank_start_q <= lead_frame_start && lead_clock_q == '0;
      if (vblank_start_q) begin
        vblank_armed_q <= 1'b1;
        vblank_count_q <= vblank_t'(1);
      end else begin
        if (pattern_d.de) begin
          vblank_armed_q <= 1'b0;
        end
        if (vblank_count_q != VBlankLast) begin
          vblank_count_q <= vblank_count_q + vblank_t'(1);
        end
      end
    end
  end

  assign check_vblank = vblank_armed_q && pattern_d.de && vblank_count_q < vblank_limit_q;

  // geometry event
  assign geometry_error_d = check_vsync || check_sync_de || check_contiguous || check_length ||
      check_porch || check_hblank || check_rows || check_beats || check_out_porch ||
      check_out_hblank || check_vblank;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      geometry_error_q <= 1'b0;
    end else begin
      geometry_error_q <= geometry_error_d;
    end
  end

  assign geometry_error_o = geometry_error_q;

  // frames that keep the rules
  // Every input frame takes the next tag at its vsync edge. A geometry error marks the input
  // frame being received, and the output frame keeps the rules while no error is marked with its
  // own tag or a later one. The output runs at most LD + 2 frames behind the input, far less than
  // half the tag range.
  assign in_tag = vsync_rise ? in_tag_q + frame_tag_t'(1) : in_tag_q;
  assign drawn_tag = lead_frame_start && lead_clock_q == StartClock ? lead_q.frame_tag :
      drawn_tag_q;
  assign error_tag = geometry_error_d ? in_tag : error_tag_q;
  assign error_seen = geometry_error_d || (error_seen_q && !frame_tag_before(
      error_tag_q, drawn_tag
  ));

  function automatic logic frame_tag_before(frame_tag_t tag, frame_tag_t reference);
    frame_tag_t distance;
    distance = tag - reference;
    return distance[FrameTagWidth-1];
  endfunction

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_tag_q <= '0;
      drawn_tag_q <= '0;
      error_tag_q <= '0;
      error_seen_q <= 1'b0;
      rules_kept_q <= 1'b1;
    end else begin
      in_tag_q <= in_tag;
      drawn_tag_q <= drawn_tag;
      error_tag_q <= error_tag;
      error_seen_q <= error_seen;
      rules_kept_q <= !error_seen;
    end
  end

  // assertions
`ifndef SYNTHESIS
  // A frame's row count is checked once, at the first blank line after its active lines or at
  // the next vsync edge. Checked again at the edge, an error would mark the next frame.
  logic rows_counted_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rows_counted_q <= 1'b0;
    end else if (vsync_rise) begin
      rows_counted_q <= 1'b0;
    end else if (rows_checked) begin
      rows_counted_q <= 1'b1;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  DescriptorsBelowDelay :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    desc_count < desc_count_t'(DescDepth) && !desc_full);

  ErrorMarksDrawnFrame :
  assert property (@(posedge clk_i) disable iff (!rst_n) geometry_error_q |-> !rules_kept_q);

  ChecksOffOnlyForMarkedError :
  assert property (@(posedge clk_i) disable iff (!rst_n) rules_kept_q == !error_seen_q);

  RowCountCheckedOnce :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    rows_counted_q |-> !rows_checked && !(vsync_rise && check_rows));

  InputBeatInLine :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    in_beat_o.valid |-> in_sync_i.de && in_beat_o.beat <= last_beat_q);

  InputBeatFirstAtZero :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    in_beat_o.first |-> in_beat_o.valid && in_beat_o.beat == '0);

  RingPositionInRing :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    in_beat_o.valid |-> 32'(in_beat_o.ring_pos) < Cfg.ring_lines);

  RingPositionHeldInLine :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    in_beat_o.valid && !in_beat_o.first |-> in_beat_o.ring_pos == ring_pos_t'(line_pos_q));

  OutputIdleBeforeFirstFrame :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !frame_seen_q |-> out_sync_o == '0 && !line_o.valid && !raster_o.valid &&
      !transform_q.valid && !frame_start_o && !line_start_o);

  LineSetupLeadsRaster :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    line_q.valid |-> ##(PreludeClocks) raster_q.valid);

  RasterLeadsOutput :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    raster_q.valid |-> ##(RasterLead - OutputLatency) out_sync_o.de);

  RasterRunsToLast :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    raster_q.valid && !raster_q.last |=> raster_q.valid && !raster_q.first);

  RasterBeatsCount :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    raster_q.valid && !raster_q.first && $past(raster_q.beat) != BeatLast |->
      raster_q.beat == $past(raster_q.beat) + beat_t'(1));

  FrameStartIsOutputVsync :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    frame_start_o |-> $past(out_sync_o.vsync) && $past(out_sync_o.hsync));

  LineStartAtOutputHsync :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    line_start_o |-> $past(out_sync_o.hsync));

  TransformRowZeroAfterVsync :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    frame_start_o && lead_clock_q == TransformClock |=>
      transform_q.valid && transform_q.row == '0 && transform_q.slot == '0);

  TransformRowInTable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    transform_q.valid |-> 32'(transform_q.row) < vertex_rows(Cfg) &&
      transform_q.slot <= SlotLast);

  TransformStartsNeverMeet :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    row_one_wait_q == wait_t'(1) |->
      !(lead_clock_q == TransformClock && (lead_frame_start || lead_band_start)));

  RowSlotsMatchBands :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    32'(lead_row_q.slot) == 32'(lead_row_q.row[RowWidth-1:RowInBandWidth]) % RowSlots);

  OutputKnown :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !$isunknown(out_sync_o) && !$isunknown(line_o.valid) && !$isunknown(raster_o.valid) &&
      !$isunknown(transform_o.valid) && !$isunknown(geometry_error_o));
  // verilog_format: on

  LineValidCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    line_valid_q == {LineValidCopies{line_q.valid}});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
