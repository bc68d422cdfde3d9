module gfbc_assembler
  import gfbc_pkg::*;
#(
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  input_settings_t                          settings_i,
    input  logic                                     vid_de_i,
    input  logic                                     vid_hsync_i,
    input  logic                                     vid_vsync_i,
    input  pixel_t          [Cfg.pixels_per_clk-1:0] vid_pixel_i,
    output logic                                     block_valid_o,
    output block_t                                   block_o,
    output logic                                     geometry_error_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned PpcShift = $clog2(Ppc);
  localparam int unsigned BlockBeats = BlockCols / Ppc;
  localparam int unsigned BlockBeatShift = $clog2(BlockBeats);
  localparam int unsigned EntryPixels = 4;
  localparam int unsigned EntryWidth = EntryPixels * PixelWidth;
  localparam int unsigned EntryBeats = EntryPixels / Ppc;
  localparam int unsigned EntryShift = $clog2(EntryBeats);
  localparam int unsigned BufferDepth = ceil_div(Cfg.max_width, EntryPixels);
  localparam int unsigned BufferAddrWidth = $clog2(BufferDepth);
  localparam int unsigned Pitch = row_pitch(Cfg);
  localparam int unsigned StoreWords = Pitch * block_rows(Cfg);
  localparam int unsigned BeatWidth = SizeWidth;
  localparam int unsigned PositionWidth = BlockBeatShift;
  localparam int unsigned LaneWidth = PpcShift;
  localparam int unsigned GatherCols = BlockCols - Ppc;
  localparam int unsigned SliceLanes = 2;
  localparam int unsigned LaneSlices = Ppc / SliceLanes;

  typedef logic [BeatWidth-1:0] beat_count_t;
  typedef logic [SizeWidth-1:0] line_count_t;
  typedef logic [BlockCoordWidth-1:0] block_coord_t;
  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef pixel_t [Ppc-1:0] lanes_t;
  typedef pixel_t [EntryPixels-1:0] entry_t;
  typedef pixel_t [GatherCols-1:0] gather_row_t;

  localparam beat_count_t EntrySlotMask = beat_count_t'(EntryBeats - 1);

  // input registers
  logic   de_q;
  logic   hsync_q;
  logic   vsync_q;
  logic   hsync_prev_q;
  logic   vsync_prev_q;
  lanes_t pixel_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      de_q <= 1'b0;
      hsync_q <= 1'b0;
      vsync_q <= 1'b0;
      hsync_prev_q <= 1'b0;
      vsync_prev_q <= 1'b0;
    end else begin
      de_q <= vid_de_i;
      hsync_q <= vid_hsync_i;
      vsync_q <= vid_vsync_i;
      hsync_prev_q <= hsync_q;
      vsync_prev_q <= vsync_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pixel_q <= vid_pixel_i;
  end

  // frame geometry, captured one clock after the vsync edge when the new settings are active
  logic         frame_active_q;
  beat_count_t  beats_q;
  beat_count_t  last_beat_q;
  lane_t        last_lane_q;
  line_count_t  last_line_q;
  block_coord_t window_x0_q;
  block_coord_t window_x1_q;
  block_coord_t window_y0_q;
  block_coord_t window_y1_q;

  beat_count_t  beats_rounded;
  lane_t        last_column_lane;

  assign beats_rounded = beat_count_t'((settings_i.width + SizeWidth'(Ppc - 1)) >> PpcShift);
  assign last_column_lane = lane_t'(settings_i.width - 1'b1);

  // line state
  logic         line_active_q;
  line_count_t  line_number_q;
  logic         lines_done_q;
  beat_count_t  beat_count_q;
  mem_addr_t    row_base_q;
  logic         frame_broken_q;

  // compares of the counters, registered with them
  logic         line_full_q;
  logic         at_last_beat_q;
  logic         at_last_line_q;
  logic         column_inside_q;
  logic         row_inside_q;

  logic         frame_start;
  logic         line_end;
  logic         beat;
  logic         accept;
  logic         last_beat;
  logic         second_line;
  logic         single_line;
  logic         first_line;
  block_coord_t block_column;
  block_coord_t block_row;
  position_t    position;
  logic         block_end;
  logic         emit_beat;
  logic         store_beat;

  assign frame_start = vsync_q && !vsync_prev_q;
  assign line_end = frame_start || (hsync_q && !hsync_prev_q);
  // a beat in a sync clock breaks the timing rules and is dropped
  assign beat = de_q && !hsync_q && !vsync_q && frame_active_q;
  assign accept = beat && !lines_done_q && !line_full_q;
  assign last_beat = at_last_beat_q;

  assign second_line = line_number_q[0];
  assign single_line = !line_number_q[0] && at_last_line_q;
  assign first_line = !second_line && !single_line;

  assign block_column = beat_count_q[BlockBeatShift+:BlockCoordWidth];
  assign block_row = line_number_q[1+:BlockCoordWidth];
  assign position = beat_count_q[PositionWidth-1:0];
  assign block_end = &position || last_beat;

  assign emit_beat = accept && !frame_broken_q && !first_line && column_inside_q && row_inside_q;
  assign store_beat = accept && first_line && column_inside_q && row_inside_q;

  // geometry errors
  logic extra_beat_error;
  logic extra_line_error;
  logic short_line_error;
  logic short_frame_error;
  logic frame_complete;
  logic geometry_error_q;

  assign extra_beat_error = beat && !lines_done_q && line_full_q;
  assign extra_line_error = beat && lines_done_q && !line_active_q;
  assign short_line_error = line_end && frame_active_q && line_active_q && !lines_done_q &&
                            !line_full_q;
  assign frame_complete = lines_done_q || (line_active_q && at_last_line_q);
  assign short_frame_error = frame_start && frame_active_q && !frame_complete;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      geometry_error_q <= 1'b0;
    end else begin
      geometry_error_q <= extra_beat_error || extra_line_error || short_line_error ||
                          short_frame_error;
    end
  end

  assign geometry_error_o = geometry_error_q;

  // next frame and line state
  logic         frame_active_d;
  beat_count_t  beats_d;
  beat_count_t  last_beat_d;
  lane_t        last_lane_d;
  line_count_t  last_line_d;
  block_coord_t window_x0_d;
  block_coord_t window_x1_d;
  block_coord_t window_y0_d;
  block_coord_t window_y1_d;
  logic         line_active_d;
  line_count_t  line_number_d;
  logic         lines_done_d;
  beat_count_t  beat_count_d;
  mem_addr_t    row_base_d;
  logic         frame_broken_d;

  always_comb begin
    frame_active_d = frame_active_q;
    beats_d = beats_q;
    last_beat_d = last_beat_q;
    last_lane_d = last_lane_q;
    last_line_d = last_line_q;
    window_x0_d = window_x0_q;
    window_x1_d = window_x1_q;
    window_y0_d = window_y0_q;
    window_y1_d = window_y1_q;
    line_active_d = line_active_q;
    line_number_d = line_number_q;
    lines_done_d = lines_done_q;
    beat_count_d = beat_count_q;
    row_base_d = row_base_q;
    frame_broken_d = frame_broken_q;
    if (frame_start) begin
      frame_active_d = settings_i.enable;
      beats_d = beats_rounded;
      last_beat_d = beats_rounded - 1'b1;
      last_lane_d = last_column_lane;
      last_line_d = settings_i.height - 1'b1;
      window_x0_d = settings_i.window_x0;
      window_x1_d = settings_i.window_x1;
      window_y0_d = settings_i.window_y0;
      window_y1_d = settings_i.window_y1;
      line_active_d = 1'b0;
      line_number_d = '0;
      lines_done_d = 1'b0;
      beat_count_d = '0;
      row_base_d = '0;
      frame_broken_d = 1'b0;
    end else if (line_end) begin
      line_active_d = 1'b0;
      beat_count_d  = '0;
      if (line_active_q && !lines_done_q) begin
        line_number_d = line_number_q + 1'b1;
        if (at_last_line_q) begin
          lines_done_d = 1'b1;
        end
        if (line_number_q[0]) begin
          row_base_d = row_base_q + mem_addr_t'(Pitch);
        end
        if (!line_full_q) begin
          frame_broken_d = 1'b1;
        end
      end
    end else begin
      if (beat) begin
        line_active_d = 1'b1;
      end
      if (accept) begin
        beat_count_d = beat_count_q + 1'b1;
      end
    end
  end

  // compares of the next state
  block_coord_t block_column_d;
  block_coord_t block_row_d;
  logic         line_full_d;
  logic         at_last_beat_d;
  logic         at_last_line_d;
  logic         column_inside_d;
  logic         row_inside_d;

  assign block_column_d = beat_count_d[BlockBeatShift+:BlockCoordWidth];
  assign block_row_d = line_number_d[1+:BlockCoordWidth];
  assign line_full_d = beat_count_d == beats_d;
  assign at_last_beat_d = beat_count_d == last_beat_d;
  assign at_last_line_d = line_number_d == last_line_d;
  assign column_inside_d = block_column_d >= window_x0_d && block_column_d <= window_x1_d;
  assign row_inside_d = block_row_d >= window_y0_d && block_row_d <= window_y1_d;

  // frame and line counters
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_active_q <= 1'b0;
      beats_q <= '0;
      last_beat_q <= '0;
      last_lane_q <= '0;
      last_line_q <= '0;
      window_x0_q <= '0;
      window_x1_q <= '0;
      window_y0_q <= '0;
      window_y1_q <= '0;
      line_active_q <= 1'b0;
      line_number_q <= '0;
      lines_done_q <= 1'b0;
      beat_count_q <= '0;
      row_base_q <= '0;
      frame_broken_q <= 1'b0;
      // every compare of the cleared counters and geometry holds
      line_full_q <= 1'b1;
      at_last_beat_q <= 1'b1;
      at_last_line_q <= 1'b1;
      column_inside_q <= 1'b1;
      row_inside_q <= 1'b1;
    end else begin
      frame_active_q <= frame_active_d;
      beats_q <= beats_d;
      last_beat_q <= last_beat_d;
      last_lane_q <= last_lane_d;
      last_line_q <= last_line_d;
      window_x0_q <= window_x0_d;
      window_x1_q <= window_x1_d;
      window_y0_q <= window_y0_d;
      window_y1_q <= window_y1_d;
      line_active_q <= line_active_d;
      line_number_q <= line_number_d;
      lines_done_q <= lines_done_d;
      beat_count_q <= beat_count_d;
      row_base_q <= row_base_d;
      frame_broken_q <= frame_broken_d;
      line_full_q <= line_full_d;
      at_last_beat_q <= at_last_beat_d;
      at_last_line_q <= at_last_line_d;
      column_inside_q <= column_inside_d;
      row_inside_q <= row_inside_d;
    end
  end

  // edge lanes of the last beat repeat column W-1
  lanes_t lanes;

  always_comb begin
    for (int lane = 0; lane < Ppc; lane++) begin
      if (last_beat && lane_t'(lane) > last_lane_q) begin
        lanes[lane] = pixel_q[last_lane_q];
      end else begin
        lanes[lane] = pixel_q[lane];
      end
    end
  end

  // line buffer
  logic                         buffer_req;
  logic   [BufferAddrWidth-1:0] buffer_addr;
  entry_t                       buffer_wdata;
  logic   [     EntryWidth-1:0] buffer_wmask;
  entry_t                       buffer_rdata;
  logic   [       EntryShift:0] entry_slot;
  logic   [    EntryPixels-1:0] write_pixel_q;

  assign buffer_req  = store_beat || (emit_beat && !single_line);
  assign buffer_addr = BufferAddrWidth'(beat_count_q >> EntryShift);
  assign entry_slot  = (EntryShift + 1)'(beat_count_q & beat_count_t'(EntryBeats - 1));

  // the mask is decoded from the next beat count, because at PPC 2 one counter bit would
  // otherwise drive every mask pin of the macros
  always_ff @(posedge clk_i) begin
    for (int pixel = 0; pixel < EntryPixels; pixel++) begin
      write_pixel_q[pixel] <= (beat_count_d & EntrySlotMask) == beat_count_t'(pixel / Ppc);
    end
  end

  always_comb begin
    for (int pixel = 0; pixel < EntryPixels; pixel++) begin
      buffer_wdata[pixel] = lanes[pixel%Ppc];
      buffer_wmask[pixel*PixelWidth+:PixelWidth] = {PixelWidth{write_pixel_q[pixel]}};
    end
  end

  gfbc_ram_sp #(
      .Depth(BufferDepth),
      .Width(EntryWidth)
  ) u_line_buffer (
      .clk_i  (clk_i),
      .req_i  (buffer_req),
      .write_i(store_beat),
      .addr_i (buffer_addr),
      .wdata_i(buffer_wdata),
      .wmask_i(buffer_wmask),
      .rdata_o(buffer_rdata)
  );

  // load enable of the beat registers, from the video port one clock early
  logic beat_d;
  logic first_line_d;
  logic emit_beat_d;
  logic beat_load_q  [LaneSlices];

  assign beat_d = vid_de_i && !vid_hsync_i && !vid_vsync_i && frame_active_d;
  assign first_line_d = !line_number_d[0] && !at_last_line_d;
  assign emit_beat_d = beat_d && !lines_done_d && !line_full_d && !frame_broken_d &&
                       !first_line_d && column_inside_d && row_inside_d;

  // every slice of a wide register has its own copy of its load enable or select, because one net
  // driving the whole register was limited by its load after placement, and the keep attribute
  // stops synthesis from merging the identical flops
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int slice = 0; slice < LaneSlices; slice++) begin
        beat_load_q[slice] <= 1'b0;
      end
    end else begin
      for (int slice = 0; slice < LaneSlices; slice++) begin
        beat_load_q[slice] <= emit_beat_d;
      end
    end
  end

  // beat stage
  logic                     emit_q;
  logic                     block_end_q;
  logic                     single_q     [Ppc];
  logic      [EntryShift:0] entry_slot_q;
  lanes_t                   lanes_q;
  mem_addr_t                address_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      emit_q <= 1'b0;
      block_end_q <= 1'b0;
      entry_slot_q <= '0;
    end else begin
      emit_q <= emit_beat;
      block_end_q <= block_end;
      entry_slot_q <= entry_slot;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < Ppc; lane++) begin
        single_q[lane] <= 1'b0;
      end
    end else begin
      for (int lane = 0; lane < Ppc; lane++) begin
        single_q[lane] <= single_line;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Ppc; lane++) begin
      if (beat_load_q[lane/SliceLanes]) begin
        lanes_q[lane] <= lanes[lane];
      end
    end
    if (beat_load_q[0]) begin
      address_q <= row_base_q + mem_addr_t'(block_column);
    end
  end

  // block completion and holding decision
  logic block_valid_q;
  logic hold_valid_q;
  logic complete;
  logic complete_d;
  logic block_valid_d;
  logic hold_valid_d;

  assign complete = emit_q && block_end_q;
  assign complete_d = emit_beat && block_end;
  assign block_valid_d = hold_valid_q || (complete && !block_valid_q);
  assign hold_valid_d = complete && block_valid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      block_valid_q <= 1'b0;
      hold_valid_q  <= 1'b0;
    end else begin
      block_valid_q <= block_valid_d;
      hold_valid_q  <= hold_valid_d;
    end
  end

  // load enables and selects of the block registers, one clock early
  logic gather_load_q    [GatherCols];
  logic hold_load_q      [ BlockCols];
  logic block_load_q     [ BlockCols];
  logic take_gathered_q  [GatherCols];
  logic take_current_q   [ BlockCols];
  logic block_from_hold_q[ BlockCols];

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int column = 0; column < GatherCols; column++) begin
        gather_load_q[column]   <= 1'b0;
        take_gathered_q[column] <= 1'b0;
      end
      for (int column = 0; column < BlockCols; column++) begin
        hold_load_q[column] <= 1'b0;
        block_load_q[column] <= 1'b0;
        take_current_q[column] <= 1'b0;
        block_from_hold_q[column] <= 1'b0;
      end
    end else begin
      for (int column = 0; column < GatherCols; column++) begin
        gather_load_q[column]   <= emit_beat && position == position_t'(column >> PpcShift);
        take_gathered_q[column] <= position_t'(column >> PpcShift) < position;
      end
      for (int column = 0; column < BlockCols; column++) begin
        hold_load_q[column] <= complete_d && block_valid_d;
        block_load_q[column] <= hold_valid_d || complete_d;
        take_current_q[column] <= position_t'(column >> PpcShift) == position;
        block_from_hold_q[column] <= hold_valid_d;
      end
    end
  end

  // top row of this beat
  lanes_t top_lanes;

  always_comb begin
    for (int lane = 0; lane < Ppc; lane++) begin
      if (single_q[lane]) begin
        top_lanes[lane] = lanes_q[lane];
      end else begin
        top_lanes[lane] = buffer_rdata[32'(entry_slot_q)*Ppc+lane];
      end
    end
  end

  // gather the earlier beats of the block
  // the final beat of a block is never gathered, so the register stops short of it
  gather_row_t top_q;
  gather_row_t bottom_q;

  always_ff @(posedge clk_i) begin
    for (int column = 0; column < GatherCols; column++) begin
      if (gather_load_q[column]) begin
        top_q[column] <= top_lanes[column%Ppc];
        bottom_q[column] <= lanes_q[column%Ppc];
      end
    end
  end

  // columns past the final beat of the line repeat its last lane
  block_t assembled;

  always_comb begin
    assembled.addr = address_q;
    for (int column = 0; column < BlockCols; column++) begin
      if (take_current_q[column]) begin
        assembled.pixel[column] = top_lanes[column%Ppc];
        assembled.pixel[BlockCols+column] = lanes_q[column%Ppc];
      end else begin
        assembled.pixel[column] = top_lanes[Ppc-1];
        assembled.pixel[BlockCols+column] = lanes_q[Ppc-1];
      end
    end
    for (int column = 0; column < GatherCols; column++) begin
      if (take_gathered_q[column]) begin
        assembled.pixel[column] = top_q[column];
        assembled.pixel[BlockCols+column] = bottom_q[column];
      end
    end
  end

  // output and holding register
  block_t block_q;
  block_t hold_q;

  always_ff @(posedge clk_i) begin
    for (int pixel = 0; pixel < BlockPixels; pixel++) begin
      if (block_load_q[pixel%BlockCols]) begin
        if (block_from_hold_q[pixel%BlockCols]) begin
          block_q.pixel[pixel] <= hold_q.pixel[pixel];
        end else begin
          block_q.pixel[pixel] <= assembled.pixel[pixel];
        end
      end
      if (hold_load_q[pixel%BlockCols]) begin
        hold_q.pixel[pixel] <= assembled.pixel[pixel];
      end
    end
    if (block_load_q[0]) begin
      if (block_from_hold_q[0]) begin
        block_q.addr <= hold_q.addr;
      end else begin
        block_q.addr <= assembled.addr;
      end
    end
    if (hold_load_q[0]) begin
      hold_q.addr <= assembled.addr;
    end
  end

  assign block_valid_o = block_valid_q;
  assign block_o = block_q;

  // configuration checks
  if (!(Ppc inside {2, 4})) begin : gen_bad_ppc
    $error("gfbc_assembler: pixels_per_clk must be 2 or 4");
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff reads rst_n only to mute checks in reset, it builds no flop
  /* verilator lint_off SYNCASYNCNET */
  BlockSpacing :
  assert property (@(posedge clk_i) disable iff (!rst_n) block_valid_o |=> !block_valid_o);
  HoldFree :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(complete && hold_valid_q));
  AddressInStore :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    block_valid_o |-> 32'(block_o.addr) < StoreWords);
  BufferInRange :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    buffer_req |-> 32'(buffer_addr) < BufferDepth);
  BeatsInLine :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    frame_active_q |-> beat_count_q <= beats_q);
  OutputsKnown :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$isunknown(
      {block_valid_o, geometry_error_o}
  ));

  // registered compares against the counters they were taken from
  ComparesCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    line_full_q == (beat_count_q == beats_q) &&
      at_last_beat_q == (beat_count_q == last_beat_q) &&
      at_last_line_q == (line_number_q == last_line_q) &&
      column_inside_q == (block_column >= window_x0_q && block_column <= window_x1_q) &&
      row_inside_q == (block_row >= window_y0_q && block_row <= window_y1_q));

  // every enable and select copy against the condition it replaces
  position_t position_q;

  always_ff @(posedge clk_i) begin
    position_q <= position;
  end

  for (genvar slice = 0; slice < LaneSlices; slice++) begin : gen_beat_load_checks
    BeatLoadMatches :
    assert property (@(posedge clk_i) disable iff (!rst_n) beat_load_q[slice] == emit_beat);
  end

  for (genvar lane = 1; lane < Ppc; lane++) begin : gen_single_checks
    SingleCopiesAgree :
    assert property (@(posedge clk_i) disable iff (!rst_n) single_q[lane] == single_q[0]);
  end

  for (genvar column = 0; column < GatherCols; column++) begin : gen_gather_checks
    GatherLoadMatches :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      gather_load_q[column] == (emit_q && position_q == position_t'(column >> PpcShift)));
    GatheredSelectMatches :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      complete |-> take_gathered_q[column] == (position_t'(column >> PpcShift) < position_q));
  end

  for (genvar column = 0; column < BlockCols; column++) begin : gen_block_checks
    BlockLoadsMatch :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      hold_load_q[column] == (complete && block_valid_q) &&
        block_load_q[column] == (hold_valid_q || complete));
    BlockSelectsMatch :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      complete || hold_valid_q |->
        take_current_q[column] == (position_t'(column >> PpcShift) == position_q) &&
        block_from_hold_q[column] == hold_valid_q);
  end

  for (genvar pixel = 0; pixel < EntryPixels; pixel++) begin : gen_mask_checks
    WriteMaskMatches :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      store_beat |-> write_pixel_q[pixel] == ((EntryShift + 1)'(pixel / Ppc) == entry_slot));
  end

  // coordinates and window of each block, carried along the block path
  typedef struct packed {
    block_coord_t column;
    block_coord_t row;
    block_coord_t x0;
    block_coord_t x1;
    block_coord_t y0;
    block_coord_t y1;
  } placement_t;

  placement_t beat_placement_q;
  placement_t hold_placement_q;
  placement_t block_placement_q;

  always_ff @(posedge clk_i) begin
    if (emit_beat) begin
      beat_placement_q <= '{
          column: block_column,
          row: block_row,
          x0: window_x0_q,
          x1: window_x1_q,
          y0: window_y0_q,
          y1: window_y1_q
      };
    end
    if (hold_valid_q) begin
      block_placement_q <= hold_placement_q;
    end else if (complete) begin
      block_placement_q <= beat_placement_q;
    end
    if (complete && block_valid_q) begin
      hold_placement_q <= beat_placement_q;
    end
  end

  BlockInsideWindow :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    block_valid_o |-> block_placement_q.column >= block_placement_q.x0 &&
      block_placement_q.column <= block_placement_q.x1 &&
      block_placement_q.row >= block_placement_q.y0 &&
      block_placement_q.row <= block_placement_q.y1);
  BlockAddressMatches :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    block_valid_o |-> 32'(block_o.addr) ==
      32'(block_placement_q.row) * Pitch + 32'(block_placement_q.column));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
