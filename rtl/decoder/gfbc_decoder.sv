module gfbc_decoder
  import gfbc_pkg::*;
#(
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault
) (
    input logic           clk_i,
    input logic           rst_ni,
    input scan_settings_t settings_i,

    // scan timing in
    input logic scan_de_i,
    input logic scan_hsync_i,
    input logic scan_vsync_i,

    // row fetch
    output logic                       fetch_valid_o,
    input  logic                       fetch_ready_i,
    output fetch_cmd_t                 fetch_o,
    output logic        [RowBanks-1:0] cancel_o,
    input  logic                       data_valid_i,
    input  fetch_data_t                data_i,

    // scan out
    output logic                            out_de_o,
    output logic                            out_hsync_o,
    output logic                            out_vsync_o,
    output pixel_t [Cfg.pixels_per_clk-1:0] out_pixel_o,
    output logic                            underrun_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Lanes = Cfg.pixels_per_clk;
  localparam int unsigned LaneShift = $clog2(Lanes);
  localparam int unsigned OffsetWidth = $clog2(BlockCols);
  localparam int unsigned ColumnWidth = SizeWidth + LaneShift;
  localparam int unsigned GroupWidth = OffsetWidth - LaneShift;

  // copies of the wide loads and selects, kept apart in synthesis
  localparam int unsigned WordSlices = 4;
  localparam int unsigned WordSliceWidth = WordWidth / WordSlices;
  localparam int unsigned BottomCopies = 2;

  // pipeline stages, counted in clocks after the scan beat
  localparam int unsigned StageLookup = 1;
  localparam int unsigned StageWord = 2;
  localparam int unsigned StageDecode = 3;
  localparam int unsigned StageSelect = 7;

  typedef logic [SizeWidth-1:0] count_t;
  typedef logic [ColumnWidth-1:0] column_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [GroupWidth-1:0] group_t;

  typedef struct packed {
    logic de;
    logic hsync;
    logic vsync;
  } timing_t;

  typedef struct packed {
    logic [Lanes-1:0] fill_lane;
    offset_t offset;
    logic bottom;
    pixel_t fill;
  } beat_t;

  timing_t                    timing_q        [        ScanLatency-1];
  timing_t                    out_timing_q;
  beat_t                      beat_q          [StageWord:StageSelect];
  word_t                      word_q;
  logic    [  WordSlices-1:0] word_load_q;
  logic    [BottomCopies-1:0] bottom_q;
  logic    [       Lanes-1:0] lane_load_q;
  group_t  [       Lanes-1:0] lane_group_q;

  logic                       frame_live_q;
  logic                       frame_live_d;
  logic                       line_active_q;
  logic                       line_active_d;
  count_t                     line_q;
  count_t                     line_d;
  count_t                     beat_count_q;
  count_t                     beat_count_d;
  logic                       in_frame_q;
  logic                       handover_due_q;
  logic                       release_due_q;
  logic                       release_fetch_q;
  logic                       scan_bank_q;
  logic                       in_frame_d;
  logic                       last_line_d;

  timing_t                    current;
  logic                       frame_start;
  logic                       line_start;
  logic                       line_end;
  logic                       beat;
  logic                       in_frame;
  logic                       handover;
  logic                       release_row;
  logic                       release_fetch;
  logic    [     SizeWidth:0] row_count;
  column_t                    column;
  count_t                     block_column;
  logic                       column_valid;
  logic                       read;
  logic    [       Lanes-1:0] outside;
  beat_t                      lookup_beat;
  beat_t                      decode_beat;
  word_t                      word;
  logic                       reserved;

  logic                       decode_valid;
  pixel_t  [   BlockCols-1:0] half_row;

  // timing delay line
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < ScanLatency - 1; stage++) begin
        timing_q[stage] <= '0;
      end
    end else begin
      timing_q[0] <= '{de: scan_de_i, hsync: scan_hsync_i, vsync: scan_vsync_i};
      for (int stage = 1; stage < ScanLatency - 1; stage++) begin
        timing_q[stage] <= timing_q[stage-1];
      end
    end
  end

  // output stage, cleared by rst_ni directly to drop the scan outputs in the clock it falls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_timing_q <= '0;
    end else if (!rst_n) begin
      out_timing_q <= '0;
    end else begin
      out_timing_q <= timing_q[ScanLatency-2];
    end
  end

  assign out_de_o = out_timing_q.de;
  assign out_hsync_o = out_timing_q.hsync;
  assign out_vsync_o = out_timing_q.vsync;

  // frame and line tracking
  assign current = timing_q[StageLookup-1];
  assign frame_start = current.vsync && !timing_q[StageLookup].vsync;
  assign line_start = current.hsync && !timing_q[StageLookup].hsync;
  assign line_end = line_start && line_active_q && !frame_start;
  assign beat = current.de;

  always_comb begin
    frame_live_d  = frame_live_q;
    line_active_d = line_active_q;
    line_d        = line_q;
    beat_count_d  = beat_count_q;
    if (frame_start) begin
      frame_live_d  = settings_i.enable;
      line_active_d = 1'b0;
      line_d        = '0;
      beat_count_d  = '0;
    end else if (line_start) begin
      line_active_d = 1'b0;
      beat_count_d  = '0;
      if (line_active_q && line_q != '1) begin
        line_d = line_q + count_t'(1);
      end
    end else if (beat) begin
      line_active_d = 1'b1;
      if (beat_count_q != '1) begin
        beat_count_d = beat_count_q + count_t'(1);
      end
    end
  end

  // row ownership conditions, registered a clock ahead of their use
  // the compares against the height are formed from the next line count to keep them out of
  // the row cache state, and use the height of this clock for the next one, which is safe
  // because settings_i changes only in the clock of a frame start, with no beat and no line end
  assign in_frame_d  = frame_live_d && line_d < settings_i.height;
  assign last_line_d = line_d == settings_i.height - count_t'(1);
  assign row_count   = ({1'b0, settings_i.height} + 1'b1) >> 1;

  // keep, as on the copy of line_q[1] below, so that synthesis merges neither into the other
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_live_q    <= 1'b0;
      line_active_q   <= 1'b0;
      line_q          <= '0;
      beat_count_q    <= '0;
      in_frame_q      <= 1'b0;
      handover_due_q  <= 1'b0;
      release_due_q   <= 1'b0;
      release_fetch_q <= 1'b0;
    end else begin
      frame_live_q    <= frame_live_d;
      line_active_q   <= line_active_d;
      line_q          <= line_d;
      beat_count_q    <= beat_count_d;
      in_frame_q      <= in_frame_d;
      handover_due_q  <= in_frame_d && !line_active_d && !line_d[0];
      release_due_q   <= in_frame_d && line_active_d && (line_d[0] || last_line_d);
      release_fetch_q <= {1'b0, line_d >> 1} + (SizeWidth + 1)'(2) < row_count;
    end
  end

  // bank of the line, a copy of line_q[1] placed with the row cache
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      scan_bank_q <= 1'b0;
    end else begin
      scan_bank_q <= line_d[1];
    end
  end

  // row ownership events
  assign in_frame = in_frame_q;
  assign handover = beat && handover_due_q;
  assign release_row = line_end && release_due_q;
  assign release_fetch = release_fetch_q;

  // beat columns
  assign column = column_t'(beat_count_q) << LaneShift;
  assign block_column = count_t'(column >> OffsetWidth);
  assign read = beat && in_frame && column_valid && column[OffsetWidth-1:0] == '0;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      outside[lane] = column + column_t'(lane) >= column_t'(settings_i.width);
    end
    lookup_beat.fill_lane = outside | {Lanes{!in_frame || !column_valid}};
    lookup_beat.offset = column[OffsetWidth-1:0];
    lookup_beat.bottom = line_q[0];
    lookup_beat.fill = settings_i.fill;
  end

  gfbc_decoder_cache #(
      .Cfg(Cfg)
  ) u_cache (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .frame_start_i  (frame_start),
      .enable_i       (settings_i.enable),
      .width_i        (settings_i.width),
      .second_row_i   (settings_i.height > count_t'(2)),
      .scan_bank_i    (scan_bank_q),
      .handover_i     (handover),
      .release_i      (release_row),
      .release_fetch_i(release_fetch),
      .column_i       (block_column),
      .column_valid_o (column_valid),
      .read_i         (read),
      .word_o         (word),
      .underrun_o     (underrun_o),
      .fetch_valid_o  (fetch_valid_o),
      .fetch_ready_i  (fetch_ready_i),
      .fetch_o        (fetch_o),
      .cancel_o       (cancel_o),
      .data_valid_i   (data_valid_i),
      .data_i         (data_i)
  );

  // a reserved mode turns the whole beat to fill once the word is known
  always_comb begin
    decode_beat = beat_q[StageDecode];
    decode_beat.fill_lane = beat_q[StageDecode].fill_lane | {Lanes{reserved}};
  end

  // beat pipeline
  // no load enable, and a stage is read only where the delayed de marks it
  always_ff @(posedge clk_i) begin
    beat_q[StageWord] <= lookup_beat;
    for (int stage = StageWord + 1; stage <= StageSelect; stage++) begin
      beat_q[stage] <= stage == StageDecode + 1 ? decode_beat : beat_q[stage-1];
    end
  end

  // the second beat of a word reuses the word held from the first
  for (genvar slice = 0; slice < WordSlices; slice++) begin : gen_word
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        word_load_q[slice] <= 1'b0;
      end else begin
        word_load_q[slice] <= read;
      end
    end

    always_ff @(posedge clk_i) begin
      if (word_load_q[slice]) begin
        word_q[slice*WordSliceWidth+:WordSliceWidth] <= word[slice*WordSliceWidth+:WordSliceWidth];
      end
    end
  end

  assign reserved = word_q[WordWidth-1];

  // half-row decode
  for (genvar copy = 0; copy < BottomCopies; copy++) begin : gen_bottom
    (* keep *)
    always_ff @(posedge clk_i) begin
      bottom_q[copy] <= beat_q[StageDecode-1].bottom;
    end
  end

  gfbc_decoder_halfrow #(
      .BottomCopies(BottomCopies)
  ) u_halfrow (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .valid_i (timing_q[StageDecode-1].de),
      .word_i  (word_q),
      .bottom_i(bottom_q),
      .valid_o (decode_valid),
      .pixel_o (half_row)
  );

  // lane select and fill
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        lane_load_q[lane] <= 1'b0;
      end else begin
        lane_load_q[lane] <= timing_q[StageSelect-2].de;
      end
    end

    (* keep *)
    always_ff @(posedge clk_i) begin
      lane_group_q[lane] <= beat_q[StageSelect-1].offset[OffsetWidth-1:LaneShift];
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        out_pixel_o[lane] <= '0;
      end else if (lane_load_q[lane]) begin
        if (beat_q[StageSelect].fill_lane[lane]) begin
          out_pixel_o[lane] <= beat_q[StageSelect].fill;
        end else begin
          out_pixel_o[lane] <= half_row[{lane_group_q[lane], LaneShift'(lane)}];
        end
      end
    end
  end

  // configuration checks
  if (!(Lanes inside {2, 4})) begin : gen_bad_lanes
    $error("gfbc_decoder: pixels_per_clk must be 2 or 4");
  end
  if (StageSelect + 1 != ScanLatency) begin : gen_bad_latency
    $error("gfbc_decoder: pipeline does not match the scan latency");
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  ScanOutputsIdleInReset :
  assert property (@(posedge clk_i) !rst_ni || !rst_n |-> !out_de_o && !out_hsync_o && !out_vsync_o);

  BeatOutsideSync :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      scan_de_i |-> !scan_hsync_i && !scan_vsync_i);
  DecodeAligned :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      decode_valid == timing_q[StageSelect-1].de);
  SettingsOnlyAtFrameStart :
  assert property (@(posedge clk_i) disable iff (!rst_n) frame_live_q && !frame_start |-> $stable(
      settings_i.height
  ));
  InFrameAhead :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !frame_start |-> in_frame_q == (frame_live_q && line_q < settings_i.height));
  HandoverAhead :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !frame_start |-> handover_due_q == (in_frame_q && !line_active_q && !line_q[0]));
  ReleaseAhead :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !frame_start |-> release_due_q == (in_frame_q && line_active_q &&
      (line_q[0] || line_q == settings_i.height - count_t'(1))));
  ReleaseFetchAhead :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      frame_live_q && !frame_start |->
      release_fetch_q == ({1'b0, line_q >> 1} + (SizeWidth + 1)'(2) < row_count));
  ScanBankCopy :
  assert property (@(posedge clk_i) disable iff (!rst_n) scan_bank_q == line_q[1]);
  HandoverOnEvenLine :
  assert property (@(posedge clk_i) disable iff (!rst_n) handover |-> !line_q[0]);
  ReleaseAfterBeats :
  assert property (@(posedge clk_i) disable iff (!rst_n) release_row |-> line_active_q);
  ReadInFrame :
  assert property (@(posedge clk_i) disable iff (!rst_n) read |-> frame_live_q && beat);
  WordCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      word_load_q == {WordSlices{word_load_q[0]}});
  WordLoadOnBeat :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      word_load_q[0] |-> timing_q[StageWord-1].de);
  BottomCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      timing_q[StageDecode-1].de |-> bottom_q == {BottomCopies{beat_q[StageDecode].bottom}});
  LaneCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      lane_load_q == {Lanes{timing_q[StageSelect-1].de}});
  LaneGroupsAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      timing_q[StageSelect-1].de |->
      lane_group_q == {Lanes{beat_q[StageSelect].offset[OffsetWidth-1:LaneShift]}});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
