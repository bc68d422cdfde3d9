module formal_rp_control_commit
  import gfbc_reproject_pkg::*;
  import formal_rp_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = FormalRpControlCfg
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input gfbc_reproject_apb_req_t                        apb_req_i,
    input logic                                           in_frame_i,
    input logic                                           frame_start_i,
    input logic                                           line_start_i,
    input mesh_entry_t                                    mesh_entry_i,
    input logic                    [RangePixelsWidth-1:0] range_pixels_i,
    input logic                    [                 3:0] events_i
);

  localparam int unsigned ByteShift = 2;

  gfbc_reproject_apb_rsp_t apb_rsp;
  frame_settings_t settings;
  frame_size_t frame_size;
  pose_t pose;
  mesh_access_t mesh;
  logic irq;

  gfbc_reproject_control #(
      .Cfg(Cfg)
  ) u_control (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp),
      .in_frame_i      (in_frame_i),
      .frame_start_i   (frame_start_i),
      .line_start_i    (line_start_i),
      .settings_o      (settings),
      .frame_size_o    (frame_size),
      .pose_o          (pose),
      .mesh_o          (mesh),
      .mesh_entry_i    (mesh_entry_i),
      .range_pixels_i  (range_pixels_i),
      .window_error_i  (events_i[0]),
      .late_i          (events_i[1]),
      .geometry_error_i(events_i[2]),
      .pose_error_i    (events_i[3]),
      .irq_o           (irq)
  );

  // registers of the unit
  logic  released;
  pose_t pending;
  pose_t committed;
  pose_t frame_pose;
  logic  ctrl_band;

  assign released   = u_control.rst_n;
  assign committed  = u_control.committed_q;
  assign frame_pose = u_control.frame_pose_q;
  assign ctrl_band  = u_control.ctrl_q.band;

  // pending set in pose order, POSE0 to POSE8
  always_comb begin
    pending.h00 = u_control.pending_q[0];
    pending.h01 = u_control.pending_q[1];
    pending.h02 = u_control.pending_q[2];
    pending.h10 = u_control.pending_q[3];
    pending.h11 = u_control.pending_q[4];
    pending.h12 = u_control.pending_q[5];
    pending.h20 = u_control.pending_q[6];
    pending.h21 = u_control.pending_q[7];
    pending.h22 = u_control.pending_q[8];
  end

  // completed COMMIT with bit 0 set
  logic apb_setup;
  logic apb_done;
  logic commit_done;

  assign apb_setup = apb_req_i.psel && !apb_req_i.penable;
  assign apb_done = apb_req_i.psel && apb_req_i.penable && apb_rsp.pready;
  assign commit_done = apb_done && apb_req_i.pwrite && apb_req_i.pwdata[CommitBit] &&
      apb_req_i.paddr[ApbAddrWidth-1:ByteShift] == RegCommit[ApbAddrWidth-1:ByteShift];

  // previous clock
  logic  released_q;
  logic  commit_done_q;
  logic  frame_start_q;
  logic  band_q;
  pose_t pending_q;
  pose_t committed_q;
  pose_t frame_pose_q;

  always_ff @(posedge clk_i) begin
    released_q    <= released;
    commit_done_q <= commit_done;
    frame_start_q <= frame_start_i;
    pending_q     <= pending;
    committed_q   <= committed;
    frame_pose_q  <= frame_pose;
  end

  // band mode of the output frame
  always_ff @(posedge clk_i or negedge released) begin
    if (!released) band_q <= 1'b0;
    else if (frame_start_i) band_q <= ctrl_band;
  end

  logic  checked;
  pose_t committed_expected;
  pose_t frame_pose_expected;

  assign checked = released && released_q;
  assign committed_expected = commit_done_q ? pending_q : committed_q;
  assign frame_pose_expected = frame_start_q ? committed_q : frame_pose_q;

`ifdef FORMAL

  // environment
  logic started_q;
  logic setup_q;
  logic access_q;
  gfbc_reproject_apb_req_t request_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    setup_q   <= apb_setup;
    access_q  <= apb_req_i.psel && apb_req_i.penable && !apb_rsp.pready;
    request_q <= apb_req_i;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (!started_q) assume (!apb_req_i.psel);
    if (apb_req_i.penable) assume (apb_req_i.psel && started_q && (setup_q || access_q));
    if (started_q && (setup_q || access_q)) begin
      assume (apb_req_i.psel && apb_req_i.penable);
      assume (apb_req_i.paddr == request_q.paddr);
      assume (apb_req_i.pwrite == request_q.pwrite);
      assume (apb_req_i.pwdata == request_q.pwdata);
    end
  end

  // commit and frame pose
  always_comb begin
    if (started_q && checked) begin
      assert (committed == committed_expected);
      assert (frame_pose == frame_pose_expected);
      assert (pose == (band_q ? committed : frame_pose));
    end
  end

  // triggers
  always_comb begin
    if (started_q && checked) begin
      cover (commit_done_q && committed != committed_q);
      cover (frame_start_q && frame_pose != frame_pose_q && band_q == 1'b0);
      cover (commit_done_q && band_q && pose != committed_q);
    end
  end

`else

  // verilog_format: off
  // commit and frame pose
  assert property (@(posedge clk_i) disable iff (!released)
    commit_done |=> !released || committed == $past(pending));
  assert property (@(posedge clk_i) disable iff (!released)
    !commit_done |=> !released || $stable(committed));
  assert property (@(posedge clk_i) disable iff (!released)
    frame_start_i |=> !released || frame_pose == $past(committed));
  assert property (@(posedge clk_i) disable iff (!released)
    !frame_start_i |=> !released || $stable(frame_pose));
  assert property (@(posedge clk_i) disable iff (!released)
    pose == (band_q ? committed : frame_pose));

  // triggers
  cover property (@(posedge clk_i) disable iff (!released)
    commit_done ##1 released && committed != $past(committed));
  cover property (@(posedge clk_i) disable iff (!released)
    frame_start_i && !band_q ##1 released && frame_pose != $past(frame_pose));
  cover property (@(posedge clk_i) disable iff (!released)
    commit_done && band_q ##1 released && pose != $past(pose));
  // verilog_format: on

`endif

endmodule
