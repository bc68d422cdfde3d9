module gfbc_reproject
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault,
    parameter type apb_req_t = gfbc_reproject_apb_req_t,
    parameter type apb_rsp_t = gfbc_reproject_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // video in
    input logic                            vid_de_i,
    input logic                            vid_hsync_i,
    input logic                            vid_vsync_i,
    input pixel_t [Cfg.pixels_per_clk-1:0] vid_pixel_i,

    // video out
    output logic                            out_de_o,
    output logic                            out_hsync_o,
    output logic                            out_vsync_o,
    output pixel_t [Cfg.pixels_per_clk-1:0] out_pixel_o,

    // registers
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;

  // configuration checks
  if (!(Cfg.pixels_per_clk inside {2, 4})) begin : gen_bad_ppc
    $error("gfbc_reproject: pixels_per_clk must be 2 or 4");
  end
  if (Cfg.max_width < MaxWidthLow || Cfg.max_width > MaxWidthHigh) begin : gen_bad_width
    $error("gfbc_reproject: max_width must be %0d to %0d", MaxWidthLow, MaxWidthHigh);
  end
  if (Cfg.max_height < MaxHeightLow || Cfg.max_height > MaxHeightHigh) begin : gen_bad_height
    $error("gfbc_reproject: max_height must be %0d to %0d", MaxHeightLow, MaxHeightHigh);
  end
  if (!(Cfg.ring_lines inside {RingLinesLow, 2 * RingLinesLow, RingLinesHigh})) begin : gen_bad_ring
    $error("gfbc_reproject: ring_lines must be 16, 32 or 64");
  end

  // reset stage of the port flops
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // registered video in
  video_sync_t                                           in_sync;
  pixel_t           [             Ppc-1:0]               in_pixel;

  // control
  frame_settings_t                                       settings;
  frame_size_t                                           frame_size;
  pose_t                                                 pose;
  mesh_access_t                                          mesh_access;
  logic                                                  irq_level;

  // timing
  logic                                                  in_frame;
  in_beat_t                                              in_beat;
  video_sync_t                                           out_sync;
  logic                                                  frame_start;
  logic                                                  line_start;
  line_info_t                                            line_info;
  logic             [ LineValidCopies-1:0]               line_valid;
  raster_t                                               raster;
  transform_start_t                                      transform_start;
  logic                                                  geometry_error;

  // ring
  ring_read_t       [        Channels-1:0][RowBanks-1:0] ring_read;
  ring_data_t       [        Channels-1:0][RowBanks-1:0] ring_data;
  logic             [        Channels-1:0][RowBanks-1:0] ring_forced;

  // vertex table and transform
  mesh_read_t                                            mesh_read;
  mesh_entry_t                                           mesh_entry;
  vertex_read_t                                          vertex_read;
  vertex_column_t                                        vertex_column;
  logic                                                  pose_error;

  // coordinates
  coord_group_t                                          group;
  coord_lane_t      [        Channels-1:0][     Ppc-1:0] lanes;
  logic             [RangePixelsWidth-1:0]               range_pixels;

  // fetch and filter
  logic                                                  taps_valid;
  window_t          [        Channels-1:0]               windows;
  tap_lane_t        [        Channels-1:0][     Ppc-1:0] taps;
  logic                                                  window_error;
  logic                                                  late;
  pixel_t           [             Ppc-1:0]               filter_pixel;

  // port flops
  gfbc_reproject_ports #(
      .Cfg(Cfg)
  ) u_ports (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .released_i (rst_n),
      .vid_de_i   (vid_de_i),
      .vid_hsync_i(vid_hsync_i),
      .vid_vsync_i(vid_vsync_i),
      .vid_pixel_i(vid_pixel_i),
      .in_sync_o  (in_sync),
      .in_pixel_o (in_pixel),
      .out_sync_i (out_sync),
      .out_pixel_i(filter_pixel),
      .out_de_o   (out_de_o),
      .out_hsync_o(out_hsync_o),
      .out_vsync_o(out_vsync_o),
      .out_pixel_o(out_pixel_o),
      .irq_i      (irq_level),
      .irq_o      (irq_o)
  );

  // registers
  gfbc_reproject_control #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_control (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .in_frame_i      (in_frame),
      .frame_start_i   (frame_start),
      .line_start_i    (line_start),
      .settings_o      (settings),
      .frame_size_o    (frame_size),
      .pose_o          (pose),
      .mesh_o          (mesh_access),
      .mesh_entry_i    (mesh_entry),
      .range_pixels_i  (range_pixels),
      .window_error_i  (window_error),
      .late_i          (late),
      .geometry_error_i(geometry_error),
      .pose_error_i    (pose_error),
      .irq_o           (irq_level)
  );

  // input tracking and replay
  gfbc_reproject_timing #(
      .Cfg(Cfg)
  ) u_timing (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_sync_i       (in_sync),
      .frame_size_i    (frame_size),
      .settings_i      (settings),
      .in_frame_o      (in_frame),
      .in_beat_o       (in_beat),
      .out_sync_o      (out_sync),
      .frame_start_o   (frame_start),
      .line_start_o    (line_start),
      .line_o          (line_info),
      .line_valid_o    (line_valid),
      .raster_o        (raster),
      .transform_o     (transform_start),
      .geometry_error_o(geometry_error)
  );

  // line ring
  gfbc_reproject_ring #(
      .Cfg(Cfg)
  ) u_ring (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_beat_i (in_beat),
      .in_pixel_i(in_pixel),
      .line_i    (line_info),
      .read_i    (ring_read),
      .data_o    (ring_data),
      .forced_o  (ring_forced)
  );

  // vertex table
  gfbc_reproject_mesh #(
      .Cfg(Cfg)
  ) u_mesh (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .access_i(mesh_access),
      .read_i  (mesh_read),
      .entry_o (mesh_entry)
  );

  // pose at the vertices
  gfbc_reproject_transform #(
      .Cfg(Cfg)
  ) u_transform (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (transform_start),
      .pose_i         (pose),
      .mesh_read_o    (mesh_read),
      .mesh_entry_i   (mesh_entry),
      .vertex_read_i  (vertex_read),
      .vertex_column_o(vertex_column),
      .pose_error_o   (pose_error)
  );

  // source positions
  gfbc_reproject_coord #(
      .Cfg(Cfg)
  ) u_coord (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .settings_i     (settings),
      .line_i         (line_info),
      .line_valid_i   (line_valid),
      .raster_i       (raster),
      .vertex_read_o  (vertex_read),
      .vertex_column_i(vertex_column),
      .group_o        (group),
      .lanes_o        (lanes),
      .range_pixels_o (range_pixels)
  );

  // window fetch
  gfbc_reproject_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .group_i       (group),
      .lanes_i       (lanes),
      .read_o        (ring_read),
      .data_i        (ring_data),
      .forced_i      (ring_forced),
      .taps_valid_o  (taps_valid),
      .windows_o     (windows),
      .taps_o        (taps),
      .window_error_o(window_error),
      .late_o        (late)
  );

  // bilinear blend
  gfbc_reproject_filter #(
      .Cfg(Cfg)
  ) u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .settings_i  (settings),
      .taps_valid_i(taps_valid),
      .windows_i   (windows),
      .taps_i      (taps),
      .pixel_o     (filter_pixel)
  );

  // assertions
`ifndef SYNTHESIS
  // disable iff reads rst_ni only to mute checks in reset, it builds no flop
  /* verilator lint_off SYNCASYNCNET */
  OutputsIdleInReset :
  assert property (@(posedge clk_i) !rst_ni || !rst_n |->
    !out_de_o && !out_hsync_o && !out_vsync_o && out_pixel_o == '0 && !irq_o);

  FilterAlignedWithDe :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    taps_valid |-> ##FilterLatency out_sync.de);

  DeAlignedWithFilter :
  assert property (@(posedge clk_i) disable iff (!rst_n) out_sync.de |-> $past(
      taps_valid, FilterLatency
  ));

  RingNeverReadWhenForced :
  assert property (@(posedge clk_i) disable iff (!rst_n) (ring_forced & ring_read_valid(
      ring_read
  )) == '0);

  MeshPortsExclusive :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(mesh_access.valid && mesh_read.valid));
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic [Channels-1:0][RowBanks-1:0] ring_read_valid(
      ring_read_t [Channels-1:0][RowBanks-1:0] requests);
    logic [Channels-1:0][RowBanks-1:0] valid;
    for (int channel = 0; channel < Channels; channel++) begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        valid[channel][bank] = requests[channel][bank].valid;
      end
    end
    return valid;
  endfunction
`endif

endmodule
