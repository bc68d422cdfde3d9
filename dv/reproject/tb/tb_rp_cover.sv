// the covers read only some fields of the records they observe
/* verilator lint_off UNUSEDSIGNAL */
module tb_rp_cover
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rst_n,

    input logic                    vid_hsync_i,
    input logic                    vid_vsync_i,
    input logic                    out_vsync_o,
    input gfbc_reproject_apb_req_t apb_req_i,
    input gfbc_reproject_apb_rsp_t apb_rsp_i,
    input logic                    irq_i,

    input frame_settings_t                                                 settings,
    input logic                                                            in_frame,
    input logic                                                            frame_start,
    input logic                                                            line_start,
    input transform_start_t                                                transform_start,
    input logic                                                            geometry_error,
    input logic                                                            pose_error,
    input mesh_access_t                                                    mesh_access,
    input logic             [RangePixelsWidth-1:0]                         range_pixels,
    input coord_group_t                                                    group,
    input coord_lane_t      [        Channels-1:0][Cfg.pixels_per_clk-1:0] lanes,
    input logic                                                            window_error,
    input logic                                                            late,
    input logic             [        Channels-1:0][          RowBanks-1:0] ring_forced
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned Entries = mesh_entries(Cfg);

  // apb transfers, decided in the access phase clock in which pready is high
  logic [ApbAddrWidth-1:0] addr;
  logic setup;
  logic done;
  logic write_done;
  logic read_done;

  assign addr = {apb_req_i.paddr[ApbAddrWidth-1:2], 2'b00};
  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign done = apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready;
  assign write_done = done && apb_req_i.pwrite && !apb_rsp_i.pslverr;
  assign read_done = done && !apb_req_i.pwrite && !apb_rsp_i.pslverr;

  function automatic logic written(logic [ApbAddrWidth-1:0] register);
    return write_done && addr == register;
  endfunction

  function automatic logic read(logic [ApbAddrWidth-1:0] register);
    return read_done && addr == register;
  endfunction

  logic commit;
  logic pose_write;

  assign commit = written(RegCommit) && apb_req_i.pwdata[CommitBit];
  assign pose_write = write_done && addr >= RegPose0 && addr <= RegPose8;

  // the previous clock
  logic commit_q;
  logic transform_q;
  logic vid_vsync_q;
  logic vsync_rise_q;
  logic out_vsync_q;
  logic out_start_q;
  logic irq_q;
  logic ctrl_enable_q;
  logic ctrl_band_q;
  logic settings_enable_q;
  logic settings_band_q;
  logic mesh_at_vsync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= 1'b0;
      transform_q <= 1'b0;
      vid_vsync_q <= 1'b0;
      vsync_rise_q <= 1'b0;
      out_vsync_q <= 1'b0;
      out_start_q <= 1'b0;
      irq_q <= 1'b0;
      ctrl_enable_q <= 1'b0;
      ctrl_band_q <= 1'b0;
      settings_enable_q <= 1'b0;
      settings_band_q <= 1'b0;
      mesh_at_vsync_q <= 1'b0;
    end else begin
      commit_q <= commit;
      transform_q <= transform_start.valid;
      vid_vsync_q <= vid_vsync_i;
      vsync_rise_q <= vsync_rise;
      out_vsync_q <= out_vsync_o;
      out_start_q <= out_start;
      irq_q <= irq_i;
      if (written(RegCtrl)) begin
        ctrl_enable_q <= apb_req_i.pwdata[CtrlEnableBit];
        ctrl_band_q   <= apb_req_i.pwdata[CtrlBandBit];
      end
      settings_enable_q <= settings.enable;
      settings_band_q <= settings.band;
      mesh_at_vsync_q <= setup && addr == RegMeshData && out_start && settings.enable &&
          !ctrl_enable_q;
    end
  end

  // the previous clock across a reset, which clears the design in the clock rst_ni falls
  logic rst_ni_q;
  logic rst_n_q;
  logic enabled_q;
  // set once the first reset has ended, so that a later reset can be told from it and from the
  // unknown values before it
  /* verilator lint_off PROCASSINIT */
  bit   started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    rst_ni_q  <= rst_ni;
    rst_n_q   <= rst_n;
    enabled_q <= rst_n && settings.enable;
    if (rst_n) started <= 1'b1;
  end

  // clock V is the first with out_vsync_o high at the pins
  logic vsync_rise;
  logic out_start;
  logic reset_fall;
  logic reset_rise;
  logic reset_ended;
  logic rerun;
  logic mesh_read_setup;

  assign vsync_rise = vid_vsync_i && !vid_vsync_q;
  assign out_start = out_vsync_o && !out_vsync_q;
  assign reset_fall = !rst_ni && rst_ni_q && started;
  assign reset_rise = rst_ni && !rst_ni_q && started;
  assign reset_ended = rst_n && !rst_n_q;
  assign mesh_read_setup = setup && !apb_req_i.pwrite && addr == RegMeshData;
  assign rerun = reset_ended && started;

  // column of lane 0, counted over the beats of the line
  int unsigned beat;

  always_ff @(posedge clk_i) begin
    if (group.valid) begin
      beat <= group.first ? 1 : beat + 1;
    end
  end

  int unsigned column;

  assign column = (group.first ? 0 : beat) * Ppc;

  // classes of the positions of one beat, over lanes and channels
  logic kind_blend;
  logic kind_fill_past;
  logic kind_fill_outside;
  logic kind_range;
  logic kind_void;
  logic blend_col_edge;
  logic blend_row_edge;

  always_comb begin
    kind_blend = 1'b0;
    kind_fill_past = 1'b0;
    kind_fill_outside = 1'b0;
    kind_range = 1'b0;
    kind_void = 1'b0;
    blend_col_edge = 1'b0;
    blend_row_edge = 1'b0;
    for (int channel = 0; channel < Channels; channel++) begin
      for (int lane = 0; lane < Ppc; lane++) begin
        case (lanes[channel][lane].kind)
          LaneBlend: begin
            kind_blend = 1'b1;
            blend_col_edge |= lanes[channel][lane].col_edge;
            blend_row_edge |= lanes[channel][lane].row_edge;
          end
          LaneFill: begin
            if (column + lane >= int'(group.width)) kind_fill_past = 1'b1;
            else kind_fill_outside = 1'b1;
          end
          LaneRange: kind_range = 1'b1;
          default:   kind_void = 1'b1;
        endcase
      end
    end
  end

  // the covers only observe, so reset only mutes them
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off

  // status events
  range_set_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) range_pixels != '0);
  window_set_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) window_error);
  late_set_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) late);
  geometry_set_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) geometry_error);
  pose_set_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) pose_error);
  out_frame_set_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) frame_start);
  in_frame_set_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) in_frame);
  forced_write_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) ring_forced != '0);

  // classes of position
  position_blend_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) group.valid && kind_blend);
  position_past_width_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) group.valid && kind_fill_past);
  position_outside_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) group.valid && kind_fill_outside);
  position_range_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) group.valid && kind_range);
  position_invalid_vertex_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) group.valid && kind_void);
  blend_last_column_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) group.valid && blend_col_edge);
  blend_last_row_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) group.valid && blend_row_edge);

  // output frames
  frame_disabled_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) frame_start && !ctrl_enable_q);
  frame_mode_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      settings.enable && !settings.band && !settings_enable_q);
  band_mode_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      settings.enable && settings.band && !settings_band_q);
  enable_off_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) !settings.enable && settings_enable_q);
  band_off_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      settings.enable && !settings.band && settings_band_q);

  // vertex rows
  transform_row_0_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      transform_start.valid && transform_start.row == 0 && out_start_q);
  transform_row_1_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      transform_start.valid && transform_start.row == 1);
  transform_band_row_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      transform_start.valid && transform_start.row > 1);

  // commit
  commit_zero_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      written(RegCommit) && !apb_req_i.pwdata[CommitBit]);
  commit_before_transform_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      settings.band && commit_q && transform_start.valid);
  commit_at_transform_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      settings.band && commit && transform_start.valid && transform_start.row > 1);
  commit_at_row_1_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      settings.band && commit && transform_start.valid && transform_start.row == 1);
  commit_after_transform_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) settings.band && commit && transform_q);
  commit_at_vsync_frame_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) commit && out_start && !ctrl_band_q);
  commit_at_vsync_band_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) commit && out_start && ctrl_band_q);
  pose_at_transform_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) pose_write && transform_start.valid);
  pose_at_vsync_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) pose_write && out_start);

  // settings against the output vsync
  ctrl_at_vsync_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) written(RegCtrl) && out_start);
  fill_at_vsync_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) written(RegFill) && out_start);
  vsync_in_and_out_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) vsync_rise && out_start);

  // frame size against the input vsync
  size_at_input_vsync_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) written(RegFrameSize) && vsync_rise);
  size_after_input_vsync_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) written(RegFrameSize) && vsync_rise_q);
  size_clamped_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      written(RegFrameSize) && (int'(apb_req_i.pwdata[LowField+:SizeWidth]) < MinWidth ||
      int'(apb_req_i.pwdata[LowField+:SizeWidth]) > Cfg.max_width ||
      apb_req_i.pwdata[HighField+:SizeWidth] == '0 ||
      int'(apb_req_i.pwdata[HighField+:SizeWidth]) > Cfg.max_height));

  // vertex table
  mesh_write_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) mesh_access.valid && mesh_access.write);
  mesh_read_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) mesh_access.valid && !mesh_access.write);
  mesh_last_entry_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      mesh_access.valid && int'(mesh_access.addr) == Entries - 1);
  mesh_refused_ctrl_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      setup && addr == RegMeshData && ctrl_enable_q && !settings.enable);
  mesh_refused_active_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      setup && addr == RegMeshData && !ctrl_enable_q && settings.enable);
  mesh_refused_address_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      setup && addr == RegMeshData && int'(mesh_access.addr) >= Entries);
  mesh_at_vsync_disabling_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) mesh_at_vsync_q && !settings.enable);

  // status, counters and interrupt
  clear_range_at_event_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      written(RegStatus) && apb_req_i.pwdata[StatusRange] && range_pixels != '0);
  clear_out_frame_at_event_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      written(RegStatus) && apb_req_i.pwdata[StatusOutFrame] && out_start);
  clear_in_frame_at_event_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      written(RegStatus) && apb_req_i.pwdata[StatusInFrame] && in_frame);
  range_count_write_at_range_c :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      written(RegRangeCount) && range_pixels != '0);
  out_frames_read_at_vsync_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) read(RegOutFrames) && out_start);
  out_line_read_at_line_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) read(RegOutLine) && line_start);
  irq_enable_write_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) written(RegIrqEnable));
  irq_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) irq_i && !irq_q);
  slverr_c :
  cover property (@(posedge clk_i) disable iff (!rst_n) done && apb_rsp_i.pslverr);

  // reset
  reset_in_enabled_frame_c :
  cover property (@(posedge clk_i) reset_fall && enabled_q);
  reset_in_commit_c :
  cover property (@(posedge clk_i)
      reset_fall && apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite && addr == RegCommit);
  mesh_read_at_reset_fall_c :
  cover property (@(posedge clk_i) reset_fall && mesh_read_setup);
  mesh_read_at_reset_rise_c :
  cover property (@(posedge clk_i) reset_rise && mesh_read_setup);
  apb_after_reset_c :
  cover property (@(posedge clk_i) rerun && setup);
  apb_write_after_reset_c :
  cover property (@(posedge clk_i) rerun && setup && apb_req_i.pwrite);
  line_after_reset_c :
  cover property (@(posedge clk_i) rerun && vid_hsync_i);
  frame_after_reset_c :
  cover property (@(posedge clk_i) rerun && vid_vsync_i);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gfbc_reproject tb_rp_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rst_n          (rst_n),
    .vid_hsync_i    (vid_hsync_i),
    .vid_vsync_i    (vid_vsync_i),
    .out_vsync_o    (out_vsync_o),
    .apb_req_i      (apb_req_i),
    .apb_rsp_i      (apb_rsp_o),
    .irq_i          (irq_o),
    .settings       (settings),
    .in_frame       (in_frame),
    .frame_start    (frame_start),
    .line_start     (line_start),
    .transform_start(transform_start),
    .geometry_error (geometry_error),
    .pose_error     (pose_error),
    .mesh_access    (mesh_access),
    .range_pixels   (range_pixels),
    .group          (group),
    .lanes          (lanes),
    .window_error   (window_error),
    .late           (late),
    .ring_forced    (ring_forced)
);
