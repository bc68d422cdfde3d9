module formal_rp_transform_pose
  import gfbc_reproject_pkg::*;
  import formal_rp_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = FormalRpCfg
) (
    input logic             clk_i,
    input logic             rst_ni,
    input transform_start_t start_i,
    input pose_t            pose_i,
    input mesh_entry_t      mesh_entry_i,
    input vertex_read_t     vertex_read_i,
    input logic             watch_i
);

  localparam int unsigned Columns = vertex_columns(Cfg);
  localparam int unsigned Rows = vertex_rows(Cfg);
  localparam int unsigned StageLinear = MeshReadLatency + 1;
  localparam int unsigned StageConstant = MeshReadLatency + 2;

  mesh_read_t mesh_read;
  vertex_column_t vertex_column;
  logic pose_error;

  gfbc_reproject_transform #(
      .Cfg(Cfg)
  ) u_transform (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .pose_i         (pose_i),
      .mesh_read_o    (mesh_read),
      .mesh_entry_i   (mesh_entry_i),
      .vertex_read_i  (vertex_read_i),
      .vertex_column_o(vertex_column),
      .pose_error_o   (pose_error)
  );

  // one arbitrary row is watched, and its pose is kept with every vertex of it in the pipeline
  logic released;
  logic reading;
  logic start_ready;
  logic watched_q;
  logic watched_row_q;
  pose_t watched_pose_q;
  logic [StageConstant:1] watched_stage_q;
  logic linear_checked;
  logic constant_checked;
  logic linear_match;
  logic constant_match;

  assign released = u_transform.rst_n;
  assign reading = u_transform.u_sequence.read_valid_q;
  assign start_ready = !reading || u_transform.u_sequence.read_last;

  always_ff @(posedge clk_i or negedge released) begin
    if (!released) begin
      watched_q <= 1'b0;
      watched_row_q <= 1'b0;
      watched_stage_q <= '0;
    end else begin
      if (start_i.valid) begin
        watched_row_q <= watch_i && !watched_q;
        watched_q <= watched_q || watch_i;
      end
      watched_stage_q <= {watched_stage_q[StageConstant-1:1], reading && watched_row_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i.valid && watch_i && !watched_q) watched_pose_q <= pose_i;
  end

  assign linear_checked = released && u_transform.u_sequence.stage_valid_q[StageLinear] &&
      watched_stage_q[StageLinear];
  assign constant_checked = released && u_transform.u_sequence.stage_valid_q[StageConstant] &&
      watched_stage_q[StageConstant];

  assign linear_match = u_transform.u_sequence.linear_q[0][0] == watched_pose_q.h00 &&
      u_transform.u_sequence.linear_q[0][1] == watched_pose_q.h01 &&
      u_transform.u_sequence.linear_q[1][0] == watched_pose_q.h10 &&
      u_transform.u_sequence.linear_q[1][1] == watched_pose_q.h11 &&
      u_transform.u_sequence.linear_q[2][0] == watched_pose_q.h20 &&
      u_transform.u_sequence.linear_q[2][1] == watched_pose_q.h21;
  assign constant_match = u_transform.u_sequence.constant_q[0] == watched_pose_q.h02 &&
      u_transform.u_sequence.constant_q[1] == watched_pose_q.h12 &&
      u_transform.u_sequence.constant_q[2] == watched_pose_q.h22;

  // starts as the timing unit makes them, each after the last table read of the row before
  logic start_legal;

  assign start_legal = 32'(start_i.row) < Rows && 32'(start_i.columns) <= Columns &&
      start_i.columns >= 2 && 32'(start_i.slot) < BandSlots && start_ready;

`ifdef FORMAL

  // environment
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (start_i.valid) assume (start_legal);
    if (vertex_read_i.valid) begin
      assume (32'(vertex_read_i.column) < Columns && 32'(vertex_read_i.top_slot) < BandSlots);
    end
  end

  // every vertex of the watched row meets the pose of its start
  always_comb begin
    if (started_q) begin
      if (linear_checked) assert (linear_match);
      if (constant_checked) assert (constant_match);
    end
  end

  // triggers
  always_comb begin
    if (started_q) begin
      cover (linear_checked && u_transform.u_sequence.pose_q != watched_pose_q);
      cover (constant_checked && !u_transform.u_sequence.stage_valid_q[StageConstant+1] &&
             u_transform.u_sequence.stage_valid_q[StageConstant-1]);
    end
  end

`else

  // every vertex of the watched row meets the pose of its start
  assert property (@(posedge clk_i) disable iff (!released) linear_checked |-> linear_match);
  assert property (@(posedge clk_i) disable iff (!released) constant_checked |-> constant_match);

  // triggers
  cover property (@(posedge clk_i) disable iff (!released)
    linear_checked && u_transform.u_sequence.pose_q != watched_pose_q);

`endif

endmodule
