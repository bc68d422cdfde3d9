module gfbc_reproject_transform_sequence
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault,
    parameter int unsigned ReciprocalLatency = 9,
    localparam int unsigned HomogeneousRows = 3,
    localparam int unsigned Operands = 2,
    localparam int unsigned NumeratorRows = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // row start, whose timing rule flag is checked in the row buffers
    /* verilator lint_off UNUSEDSIGNAL */
    input transform_start_t start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input pose_t            pose_i,

    // vertex table
    output mesh_read_t  mesh_read_o,
    input  mesh_entry_t mesh_entry_i,

    // homogeneous rows
    output vertex_pos_t [HomogeneousRows-1:0][Operands-1:0] position_o,
    output linear_t     [HomogeneousRows-1:0][Operands-1:0] linear_o,
    output linear_t     [HomogeneousRows-1:0]               constant_o,
    input  numerator_t                                      denominator_i,
    // the lead copies and the reciprocal valid are only checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [  NumeratorRows-1:0]               lead_i,
    input  logic                                            recip_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // reciprocal and quotients
    output logic      mantissa_valid_o,
    output mantissa_t mantissa_o,
    output logic      in_domain_o,

    // row buffer write
    output logic                        write_valid_o,
    output logic [   BandSlotWidth-1:0] write_slot_o,
    output logic [  VertexColWidth-1:0] write_column_o,
    output logic [$clog2(Channels)-1:0] write_channel_o,
    output logic                        write_in_domain_o,
    output logic                        pose_error_o
);

  localparam int unsigned Columns = vertex_columns(Cfg);
  localparam int unsigned Rows = vertex_rows(Cfg);
  localparam int unsigned RowEntries = Channels * Columns;
  localparam int unsigned ChannelIndexWidth = $clog2(Channels);

  // clocks after the vertex table read
  localparam int unsigned StageEntry = MeshReadLatency;
  localparam int unsigned StagePosition = StageEntry + 1;
  localparam int unsigned StageProduct = StagePosition + 1;
  localparam int unsigned StageSum = StageProduct + 1;
  localparam int unsigned StageHomogeneous = StageSum + 1;
  localparam int unsigned StageReciprocal = StageHomogeneous + 1;
  localparam int unsigned StageQuotient = StageReciprocal + ReciprocalLatency;
  localparam int unsigned StageQuotientSum = StageQuotient + 1;
  localparam int unsigned StageRound = StageQuotientSum + 1;
  localparam int unsigned StageWrite = StageRound + 1;

  // homogeneous rows
  localparam int unsigned RowU = 0;
  localparam int unsigned RowV = 1;
  localparam int unsigned RowW = 2;

  typedef logic [ChannelIndexWidth-1:0] channel_index_t;
  typedef logic [VertexColWidth-1:0] vertex_col_t;
  typedef logic [VertexRowWidth-1:0] vertex_row_t;
  typedef logic [BandSlotWidth-1:0] slot_t;

  typedef struct packed {
    logic first;
    vertex_row_t row;
    slot_t slot;
    vertex_col_t column;
    channel_index_t channel;
  } tag_t;

  // read sequence
  logic read_valid_q;
  mesh_addr_t read_addr_q;
  tag_t read_tag_q;
  vertex_col_t last_column_q;
  logic read_last;
  pose_t pose_q;

  // pipeline tags
  logic [StageWrite:1] stage_valid_q;
  tag_t stage_tag_q[1:StageWrite];

  // coefficients in use
  linear_t [HomogeneousRows-1:0][Operands-1:0] linear_q;
  linear_t [HomogeneousRows-1:0] constant_q;

  // vertex position, one copy for each homogeneous row
  vertex_pos_t position[Operands];
  vertex_pos_t [HomogeneousRows-1:0][Operands-1:0] position_q;

  // denominator domain and mantissa
  logic normalize_in_domain;
  mantissa_t normalize_mantissa;
  mantissa_t mantissa_q;
  logic [StageWrite:StageReciprocal] in_domain_q;

  // read sequence, one entry a clock from the clock after the start
  assign read_last = read_tag_q.column == last_column_q &&
      read_tag_q.channel == channel_index_t'(Channels - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_addr_q  <= '0;
      read_tag_q   <= '0;
    end else if (start_i.valid) begin
      read_valid_q <= 1'b1;
      read_addr_q  <= mesh_addr_t'(start_i.row) * mesh_addr_t'(RowEntries);
      read_tag_q   <= '{first: 1'b1, row: start_i.row, slot: start_i.slot, column: '0, channel: '0};
    end else if (read_valid_q) begin
      read_valid_q     <= !read_last;
      read_addr_q      <= read_addr_q + mesh_addr_t'(1);
      read_tag_q.first <= 1'b0;
      if (read_tag_q.channel == channel_index_t'(Channels - 1)) begin
        read_tag_q.channel <= '0;
        read_tag_q.column  <= read_tag_q.column + vertex_col_t'(1);
      end else begin
        read_tag_q.channel <= read_tag_q.channel + channel_index_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i.valid) begin
      last_column_q <= start_i.columns - vertex_col_t'(1);
      pose_q        <= pose_i;
    end
  end

  assign mesh_read_o = '{valid: read_valid_q, addr: read_addr_q};

  // pipeline tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[StageWrite-1:1], read_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_tag_q[1] <= read_tag_q;
    for (int stage = 2; stage <= StageWrite; stage++) begin
      stage_tag_q[stage] <= stage_tag_q[stage-1];
    end
  end

  // The next row may start while the last vertices of this one are in flight, so each
  // coefficient set is loaded when the first vertex of a row reaches the stage that uses it.
  always_ff @(posedge clk_i) begin
    if (stage_valid_q[StagePosition-1] && stage_tag_q[StagePosition-1].first) begin
      linear_q[RowU][0] <= pose_q.h00;
      linear_q[RowU][1] <= pose_q.h01;
      linear_q[RowV][0] <= pose_q.h10;
      linear_q[RowV][1] <= pose_q.h11;
      linear_q[RowW][0] <= pose_q.h20;
      linear_q[RowW][1] <= pose_q.h21;
    end
    if (stage_valid_q[StageProduct-1] && stage_tag_q[StageProduct-1].first) begin
      constant_q[RowU] <= pose_q.h02;
      constant_q[RowV] <= pose_q.h12;
      constant_q[RowW] <= pose_q.h22;
    end
  end

  assign linear_o = linear_q;
  assign constant_o = constant_q;

  // vertex position
  assign position[0] = vertex_pos_t'({stage_tag_q[StageEntry].column, CellShift'(0),
                                      VertexPosFrac'(0)}) + vertex_pos_t'(mesh_entry_i.du);
  assign position[1] = vertex_pos_t'({stage_tag_q[StageEntry].row, CellShift'(0),
                                      VertexPosFrac'(0)}) + vertex_pos_t'(mesh_entry_i.dv);

  // each position bit selects a partial product row of every homogeneous row, so the copies
  // keep the select load down
  for (genvar row = 0; row < HomogeneousRows; row++) begin : gen_position_copy
    (* keep *)
    always_ff @(posedge clk_i) begin
      for (int operand = 0; operand < Operands; operand++) begin
        position_q[row][operand] <= position[operand];
      end
    end
  end

  assign position_o = position_q;

  // denominator domain and mantissa
  always_comb begin
    normalize_in_domain = denominator_i[DenominatorWidth-1:DenominatorFrac+1] == '0 &&
        (denominator_i[DenominatorFrac] || denominator_i[DenominatorFrac-1]);
    if (!normalize_in_domain) begin
      normalize_mantissa = mantissa_t'(1) << MantissaFrac;
    end else if (denominator_i[DenominatorFrac]) begin
      normalize_mantissa = denominator_i[DenominatorFrac-:MantissaWidth];
    end else begin
      normalize_mantissa = denominator_i[DenominatorFrac-1-:MantissaWidth];
    end
  end

  // the domain flag travels with the tags and marks the written vertex
  always_ff @(posedge clk_i) begin
    mantissa_q <= normalize_mantissa;
    in_domain_q[StageReciprocal] <= normalize_in_domain;
    for (int stage = StageReciprocal + 1; stage <= StageWrite; stage++) begin
      in_domain_q[stage] <= in_domain_q[stage-1];
    end
  end

  assign mantissa_valid_o = stage_valid_q[StageReciprocal];
  assign mantissa_o = mantissa_q;
  assign in_domain_o = in_domain_q[StageRound];

  // row buffer write, an invalid vertex is written as zero
  assign write_valid_o = stage_valid_q[StageWrite];
  assign write_slot_o = stage_tag_q[StageWrite].slot;
  assign write_column_o = stage_tag_q[StageWrite].column;
  assign write_channel_o = stage_tag_q[StageWrite].channel;
  assign write_in_domain_o = in_domain_q[StageWrite];

  assign pose_error_o = stage_valid_q[StageWrite] && !in_domain_q[StageWrite];

  // configuration checks
  if (StageWrite > TransformLatency) begin : gen_bad_latency
    $error("gfbc_reproject_transform_sequence: pipeline longer than the transform latency");
  end
  if (RowEntries * Rows > (1 << MeshAddrWidth)) begin : gen_bad_table
    $error("gfbc_reproject_transform_sequence: vertex table does not fit the entry address");
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  StartAfterRow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i.valid |-> !read_valid_q || read_last);

  StartInTable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i.valid |-> 32'(start_i.row) < Rows && 32'(start_i.columns) <= Columns &&
      start_i.columns >= vertex_col_t'(2) && 32'(start_i.slot) < BandSlots);

  ReadInTable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_valid_q |-> 32'(read_addr_q) < RowEntries * Rows);

  ReadAddressMatchesTag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_valid_q |-> 32'(read_addr_q) ==
      Channels * (32'(read_tag_q.row) * Columns + 32'(read_tag_q.column)) +
      32'(read_tag_q.channel));

  ReciprocalAligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    recip_valid_i == stage_valid_q[StageQuotient]);

  PositionCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q[StagePosition] |-> position_q[RowV] == position_q[RowU] &&
      position_q[RowW] == position_q[RowU]);

  LeadCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q[StageHomogeneous] |->
      lead_i == {NumeratorRows{denominator_i[DenominatorFrac]}});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
