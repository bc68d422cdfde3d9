module gfbc_reproject_transform
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // row start
    input transform_start_t start_i,
    input pose_t            pose_i,

    // vertex table
    output mesh_read_t  mesh_read_o,
    input  mesh_entry_t mesh_entry_i,

    // row buffers
    input  vertex_read_t   vertex_read_i,
    output vertex_column_t vertex_column_o,
    output logic           pose_error_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned ReciprocalLatency = 9;

  // homogeneous rows, the first two are the numerators
  localparam int unsigned RowU = 0;
  localparam int unsigned RowV = 1;
  localparam int unsigned RowW = 2;
  localparam int unsigned HomogeneousRows = 3;
  localparam int unsigned Operands = 2;
  localparam int unsigned NumeratorRows = 2;

  // coefficients and positions
  vertex_pos_t [HomogeneousRows-1:0][Operands-1:0] position;
  linear_t [HomogeneousRows-1:0][Operands-1:0] linear;
  linear_t [HomogeneousRows-1:0] constant;

  // homogeneous coordinates, only the denominator row drives lead copies
  numerator_t [HomogeneousRows-1:0] homogeneous;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HomogeneousRows-1:0][NumeratorRows-1:0] lead;
  /* verilator lint_on UNUSEDSIGNAL */

  // reciprocal and quotients
  logic mantissa_valid;
  mantissa_t mantissa;
  logic recip_valid;
  recip_t recip;
  logic in_domain;
  transformed_t [NumeratorRows-1:0] value;

  // row buffer write
  logic write_valid;
  logic [BandSlotWidth-1:0] write_slot;
  logic [VertexColWidth-1:0] write_column;
  logic [$clog2(Channels)-1:0] write_channel;
  logic write_in_domain;
  vertex_t write_vertex;

  // read sequence, tags, coefficients and denominator domain
  gfbc_reproject_transform_sequence #(
      .Cfg              (Cfg),
      .ReciprocalLatency(ReciprocalLatency)
  ) u_sequence (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .start_i          (start_i),
      .pose_i           (pose_i),
      .mesh_read_o      (mesh_read_o),
      .mesh_entry_i     (mesh_entry_i),
      .position_o       (position),
      .linear_o         (linear),
      .constant_o       (constant),
      .denominator_i    (homogeneous[RowW]),
      .lead_i           (lead[RowW]),
      .recip_valid_i    (recip_valid),
      .mantissa_valid_o (mantissa_valid),
      .mantissa_o       (mantissa),
      .in_domain_o      (in_domain),
      .write_valid_o    (write_valid),
      .write_slot_o     (write_slot),
      .write_column_o   (write_column),
      .write_channel_o  (write_channel),
      .write_in_domain_o(write_in_domain),
      .pose_error_o     (pose_error_o)
  );

  // pose products and homogeneous sums
  for (genvar row = 0; row < HomogeneousRows; row++) begin : gen_row
    gfbc_reproject_transform_row #(
        .Denominator(row == RowW ? 1 : 0)
    ) u_row (
        .clk_i        (clk_i),
        .position_i   (position[row]),
        .linear_i     (linear[row]),
        .constant_i   (constant[row]),
        .homogeneous_o(homogeneous[row]),
        .lead_o       (lead[row])
    );
  end

  // reciprocal of the mantissa
  gfbc_reproject_reciprocal #(
      .Latency(ReciprocalLatency)
  ) u_reciprocal (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .valid_i   (mantissa_valid),
      .mantissa_i(mantissa),
      .valid_o   (recip_valid),
      .recip_o   (recip)
  );

  // quotients, rounding and saturation
  for (genvar row = 0; row < NumeratorRows; row++) begin : gen_quotient
    gfbc_reproject_transform_quotient #(
        .ReciprocalLatency(ReciprocalLatency)
    ) u_quotient (
        .clk_i        (clk_i),
        .homogeneous_i(homogeneous[row]),
        .lead_i       (lead[RowW][row]),
        .recip_i      (recip),
        .in_domain_i  (in_domain),
        .value_o      (value[row])
    );
  end

  // row buffers and the column register
  assign write_vertex = '{valid: write_in_domain, u: value[RowU], v: value[RowV]};

  gfbc_reproject_transform_store #(
      .Cfg(Cfg)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .write_valid_i  (write_valid),
      .write_slot_i   (write_slot),
      .write_column_i (write_column),
      .write_channel_i(write_channel),
      .write_vertex_i (write_vertex),
      .vertex_read_i  (vertex_read_i),
      .vertex_column_o(vertex_column_o),
      .rules_kept_i   (start_i.rules_kept)
  );

endmodule
