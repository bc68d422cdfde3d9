module gfbc_reproject_transform
  import gfbc_reproject_pkg::*;
  import gfbc_reproject_arith_pkg::*;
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

  localparam int unsigned Columns = vertex_columns(Cfg);
  localparam int unsigned Rows = vertex_rows(Cfg);
  localparam int unsigned RowEntries = Channels * Columns;
  localparam int unsigned BufferAddrWidth = $clog2(Columns);
  localparam int unsigned ChannelIndexWidth = $clog2(Channels);
  localparam int unsigned VertexWidth = $bits(vertex_t);

  // clocks after the vertex table read
  localparam int unsigned StageEntry = MeshReadLatency;
  localparam int unsigned StagePosition = StageEntry + 1;
  localparam int unsigned StageProduct = StagePosition + 1;
  localparam int unsigned StageSum = StageProduct + 1;
  localparam int unsigned StageHomogeneous = StageSum + 1;
  localparam int unsigned StageReciprocal = StageHomogeneous + 1;
  localparam int unsigned ReciprocalLatency = 9;
  localparam int unsigned StageQuotient = StageReciprocal + ReciprocalLatency;
  localparam int unsigned StageQuotientSum = StageQuotient + 1;
  localparam int unsigned StageRound = StageQuotientSum + 1;
  localparam int unsigned StageWrite = StageRound + 1;

  // homogeneous rows and position operands
  localparam int unsigned RowU = 0;
  localparam int unsigned RowV = 1;
  localparam int unsigned RowW = 2;
  localparam int unsigned HomogeneousRows = 3;
  localparam int unsigned Operands = 2;
  localparam int unsigned NumeratorRows = 2;

  // partial product rows and widths
  localparam int unsigned PositionSign = VertexPosWidth - 1;
  localparam int unsigned ProductRows = VertexPosWidth + 1;
  localparam int unsigned SumRows = HomogeneousRows * Operands - Operands + 1;
  localparam int unsigned ConstantShift = NumeratorFrac - TranslationFrac;
  localparam int unsigned QuotientRows = RecipWidth + 1;
  localparam int unsigned QuotientWidth = ProductWidth + 1;
  localparam int unsigned QuotientShift = NumeratorShortFrac + RecipFrac - TransformedFrac;
  localparam int unsigned RoundedWidth = ProductWidth + 1 - QuotientShift;
  localparam int unsigned ColumnCopies = 2 * Channels;
  localparam int unsigned SlotHalves = 2;
  localparam int unsigned HalfU = 0;
  localparam int unsigned HalfV = 1;

  typedef logic [ChannelIndexWidth-1:0] channel_index_t;
  typedef logic [VertexColWidth-1:0] vertex_col_t;
  typedef logic [VertexRowWidth-1:0] vertex_row_t;
  typedef logic [BandSlotWidth-1:0] slot_t;
  typedef logic signed [NumeratorShortWidth:0] numerator_scaled_t;
  typedef logic signed [RoundedWidth-1:0] rounded_t;
  typedef logic [ArithWidth-1:0] wide_t;

  typedef struct packed {
    logic [NumeratorWidth-1:0] carry;
    logic [NumeratorWidth-1:0] sum;
  } numerator_pair_t;

  typedef struct packed {
    logic [QuotientWidth-1:0] carry;
    logic [QuotientWidth-1:0] sum;
  } quotient_pair_t;

  typedef struct packed {
    logic first;
    vertex_row_t row;
    slot_t slot;
    vertex_col_t column;
    channel_index_t channel;
  } tag_t;

  typedef struct packed {
    logic in_domain;
    numerator_scaled_t [NumeratorRows-1:0] numerator;
  } pending_t;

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
  linear_t linear_q[HomogeneousRows][Operands];
  linear_t constant_q[HomogeneousRows];

  // homogeneous sums, each row with a copy of the position of its own
  vertex_pos_t position[Operands];
  vertex_pos_t [HomogeneousRows-1:0][Operands-1:0] position_q;
  arith_rows_t product_rows[HomogeneousRows][Operands];
  arith_pair_t product[HomogeneousRows][Operands];
  numerator_pair_t product_q[HomogeneousRows][Operands];
  arith_rows_t sum_rows[HomogeneousRows];
  arith_pair_t sum[HomogeneousRows];
  numerator_pair_t sum_q[HomogeneousRows];
  wide_t homogeneous_total[HomogeneousRows];
  numerator_t homogeneous_q[HomogeneousRows];
  logic [NumeratorRows-1:0] denominator_lead_q;

  // reciprocal and quotients
  logic normalize_in_domain;
  mantissa_t normalize_mantissa;
  mantissa_t mantissa_q;
  pending_t pending_q[StageReciprocal:StageRound];
  logic recip_valid;
  recip_t recip;
  arith_rows_t quotient_rows[NumeratorRows];
  arith_pair_t quotient[NumeratorRows];
  quotient_pair_t quotient_q[NumeratorRows];
  wide_t quotient_total[NumeratorRows];
  rounded_t rounded_q[NumeratorRows];
  vertex_t result_q;

  // row buffers
  logic write_valid;
  slot_t write_slot;
  vertex_col_t write_column;
  channel_index_t write_channel;
  vertex_channels_t write_data;
  vertex_channels_t write_mask;
  logic [BandSlots-1:0] buffer_write;
  logic [BandSlots-1:0] buffer_read;
  logic [BufferAddrWidth-1:0] buffer_addr[BandSlots];
  vertex_channels_t buffer_data[BandSlots];
  logic [ColumnCopies-1:0] column_valid_q;
  slot_t [ColumnCopies-1:0][SlotHalves-1:0] column_slot_q;
  vertex_column_t vertex_column_q;

  // read sequence, one entry a clock from the clock after the start
  assign read_last = read_tag_q.column == last_column_q &&
      read_tag_q.channel == channel_index_t'(Channels - 1);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  // coefficient times position, the sign bit of the position subtracting its row
  always_comb begin
    for (int row = 0; row < HomogeneousRows; row++) begin
      for (int operand = 0; operand < Operands; operand++) begin
        product_rows[row][operand] = '0;
        for (int unsigned index = 0; index < PositionSign; index++) begin
          if (position_q[row][operand][index]) begin
            product_rows[row][operand][index] = wide_t'(linear_q[row][operand]) << index;
          end
        end
        if (position_q[row][operand][PositionSign]) begin
          product_rows[row][operand][PositionSign] =
              ~wide_t'(linear_q[row][operand]) << PositionSign;
          product_rows[row][operand][PositionSign+1] = wide_t'(1) << PositionSign;
        end
      end
    end
  end

  always_comb begin
    for (int row = 0; row < HomogeneousRows; row++) begin
      for (int operand = 0; operand < Operands; operand++) begin
        product[row][operand] = carry_save_compress(product_rows[row][operand], ProductRows);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < HomogeneousRows; row++) begin
      for (int operand = 0; operand < Operands; operand++) begin
        product_q[row][operand] <= '{
            carry: NumeratorWidth'(product[row][operand].carry),
            sum: NumeratorWidth'(product[row][operand].sum)
        };
      end
    end
  end

  // both products and the translation
  always_comb begin
    for (int row = 0; row < HomogeneousRows; row++) begin
      sum_rows[row] = '0;
      for (int operand = 0; operand < Operands; operand++) begin
        sum_rows[row][2*operand]   = wide_t'(product_q[row][operand].sum);
        sum_rows[row][2*operand+1] = wide_t'(product_q[row][operand].carry);
      end
      sum_rows[row][2*Operands] = wide_t'(constant_q[row]) << ConstantShift;
    end
  end

  always_comb begin
    for (int row = 0; row < HomogeneousRows; row++) begin
      sum[row] = carry_save_compress(sum_rows[row], SumRows);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < HomogeneousRows; row++) begin
      sum_q[row] <= '{carry: NumeratorWidth'(sum[row].carry), sum: NumeratorWidth'(sum[row].sum)};
    end
  end

  always_comb begin
    for (int row = 0; row < HomogeneousRows; row++) begin
      homogeneous_total[row] = segmented_add(wide_t'(sum_q[row].sum), wide_t'(sum_q[row].carry));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < HomogeneousRows; row++) begin
      homogeneous_q[row] <= numerator_t'(homogeneous_total[row]);
    end
  end

  // each numerator shift takes a copy of the leading denominator bit, which also selects the
  // mantissa
  for (genvar row = 0; row < NumeratorRows; row++) begin : gen_lead_copy
    (* keep *)
    always_ff @(posedge clk_i) begin
      denominator_lead_q[row] <= homogeneous_total[RowW][DenominatorFrac];
    end
  end

  // denominator domain and mantissa
  always_comb begin
    normalize_in_domain = homogeneous_q[RowW][DenominatorWidth-1:DenominatorFrac+1] == '0 &&
        (homogeneous_q[RowW][DenominatorFrac] || homogeneous_q[RowW][DenominatorFrac-1]);
    if (!normalize_in_domain) begin
      normalize_mantissa = mantissa_t'(1) << MantissaFrac;
    end else if (homogeneous_q[RowW][DenominatorFrac]) begin
      normalize_mantissa = homogeneous_q[RowW][DenominatorFrac-:MantissaWidth];
    end else begin
      normalize_mantissa = homogeneous_q[RowW][DenominatorFrac-1-:MantissaWidth];
    end
  end

  // the numerators take the exponent of the mantissa before the quotient
  always_ff @(posedge clk_i) begin
    mantissa_q <= normalize_mantissa;
    pending_q[StageReciprocal].in_domain <= normalize_in_domain;
    for (int row = 0; row < NumeratorRows; row++) begin
      pending_q[StageReciprocal].numerator[row] <= numerator_scaled_t
          '($signed(homogeneous_q[row][NumeratorWidth-1-:NumeratorShortWidth])) <<<
          !denominator_lead_q[row];
    end
    for (int stage = StageReciprocal + 1; stage <= StageRound; stage++) begin
      pending_q[stage] <= pending_q[stage-1];
    end
  end

  // reciprocal of the mantissa
  gfbc_reproject_reciprocal #(
      .Latency(ReciprocalLatency)
  ) u_reciprocal (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .valid_i   (stage_valid_q[StageReciprocal]),
      .mantissa_i(mantissa_q),
      .valid_o   (recip_valid),
      .recip_o   (recip)
  );

  // quotients with the rounding constant as one more row
  always_comb begin
    for (int row = 0; row < NumeratorRows; row++) begin
      quotient_rows[row] = '0;
      for (int unsigned index = 0; index < RecipWidth; index++) begin
        if (recip[index]) begin
          quotient_rows[row][index] = wide_t'(pending_q[StageQuotient].numerator[row]) << index;
        end
      end
      quotient_rows[row][RecipWidth] = wide_t'(1) << (QuotientShift - 1);
    end
  end

  always_comb begin
    for (int row = 0; row < NumeratorRows; row++) begin
      quotient[row] = carry_save_compress(quotient_rows[row], QuotientRows);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < NumeratorRows; row++) begin
      quotient_q[row] <= '{
          carry: QuotientWidth'(quotient[row].carry),
          sum: QuotientWidth'(quotient[row].sum)
      };
    end
  end

  always_comb begin
    for (int row = 0; row < NumeratorRows; row++) begin
      quotient_total[row] =
          segmented_add(wide_t'(quotient_q[row].sum), wide_t'(quotient_q[row].carry));
    end
  end

  // round to the transformed format
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < NumeratorRows; row++) begin
      rounded_q[row] <= quotient_total[row][QuotientWidth-1:QuotientShift];
    end
  end

  // saturate, an invalid vertex is written as zero
  always_ff @(posedge clk_i) begin
    result_q.valid <= pending_q[StageRound].in_domain;
    result_q.u <= saturate(rounded_q[RowU]);
    result_q.v <= saturate(rounded_q[RowV]);
    if (!pending_q[StageRound].in_domain) begin
      result_q.u <= '0;
      result_q.v <= '0;
    end
  end

  function automatic transformed_t saturate(rounded_t value);
    if (value > rounded_t'(transformed_t'({1'b0, {(TransformedWidth - 1) {1'b1}}}))) begin
      return {1'b0, {(TransformedWidth - 1) {1'b1}}};
    end
    if (value < rounded_t'(transformed_t'({1'b1, {(TransformedWidth - 1) {1'b0}}}))) begin
      return {1'b1, {(TransformedWidth - 1) {1'b0}}};
    end
    return transformed_t'(value);
  endfunction

  // row buffer write, one channel through the mask
  assign write_valid = stage_valid_q[StageWrite];
  assign write_slot = stage_tag_q[StageWrite].slot;
  assign write_column = stage_tag_q[StageWrite].column;
  assign write_channel = stage_tag_q[StageWrite].channel;

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      write_data[channel] = result_q;
      write_mask[channel] = {VertexWidth{write_channel == channel_index_t'(channel)}};
    end
  end

  assign pose_error_o = write_valid && !result_q.valid;

  // row buffers, the coordinate unit reads two rows that are never the one being written
  for (genvar slot = 0; slot < BandSlots; slot++) begin : gen_buffer
    assign buffer_write[slot] = write_valid && write_slot == slot_t'(slot);
    assign buffer_read[slot] = vertex_read_i.valid &&
        (vertex_read_i.top_slot == slot_t'(slot) ||
         next_slot(
        vertex_read_i.top_slot
    ) == slot_t'(slot));
    assign buffer_addr[slot] = buffer_write[slot] ? BufferAddrWidth'(write_column) :
        BufferAddrWidth'(vertex_read_i.column);

    gfbc_ram_sp #(
        .Depth(Columns),
        .Width($bits(vertex_channels_t))
    ) u_buffer (
        .clk_i  (clk_i),
        .req_i  (buffer_write[slot] || buffer_read[slot]),
        .write_i(buffer_write[slot]),
        .addr_i (buffer_addr[slot]),
        .wdata_i(write_data),
        .wmask_i(write_mask),
        .rdata_o(buffer_data[slot])
    );
  end

  function automatic slot_t next_slot(slot_t slot);
    return slot == slot_t'(BandSlots - 1) ? '0 : slot + slot_t'(1);
  endfunction

  // column read data
  // each channel of the top and bottom row loads under copies of the valid and slot of its own,
  // because a single pair drove every enable and select of the column register, and the slot is
  // copied again for the u and v halves of the vertex
  for (genvar copy = 0; copy < ColumnCopies; copy++) begin : gen_column_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        column_valid_q[copy] <= 1'b0;
      end else begin
        column_valid_q[copy] <= vertex_read_i.valid;
      end
    end

    for (genvar half = 0; half < SlotHalves; half++) begin : gen_half
      (* keep *)
      always_ff @(posedge clk_i) begin
        column_slot_q[copy][half] <= vertex_read_i.top_slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < Channels; channel++) begin
      if (column_valid_q[channel]) begin
        vertex_column_q.top[channel].valid <=
            buffer_data[column_slot_q[channel][HalfU]][channel].valid;
        vertex_column_q.top[channel].u <= buffer_data[column_slot_q[channel][HalfU]][channel].u;
        vertex_column_q.top[channel].v <= buffer_data[column_slot_q[channel][HalfV]][channel].v;
      end
      if (column_valid_q[Channels+channel]) begin
        vertex_column_q.bottom[channel].valid <= buffer_data[next_slot(
            column_slot_q[Channels+channel][HalfU]
        )][channel].valid;
        vertex_column_q.bottom[channel].u <= buffer_data[next_slot(
            column_slot_q[Channels+channel][HalfU]
        )][channel].u;
        vertex_column_q.bottom[channel].v <= buffer_data[next_slot(
            column_slot_q[Channels+channel][HalfV]
        )][channel].v;
      end
    end
  end

  assign vertex_column_o = vertex_column_q;

  // configuration checks
  if (StageWrite > TransformLatency) begin : gen_bad_latency
    $error("gfbc_reproject_transform: pipeline longer than the transform latency");
  end
  if (RowEntries * Rows > (1 << MeshAddrWidth)) begin : gen_bad_table
    $error("gfbc_reproject_transform: vertex table does not fit the entry address");
  end
  if (QuotientRows > ArithRows || ProductRows > ArithRows) begin : gen_bad_rows
    $error("gfbc_reproject_transform: more product rows than the compressor takes");
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  StartAfterRow :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    start_i.valid |-> !read_valid_q || read_last);

  StartInTable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    start_i.valid |-> 32'(start_i.row) < Rows && 32'(start_i.columns) <= Columns &&
      start_i.columns >= vertex_col_t'(2) && 32'(start_i.slot) < BandSlots);

  ReadInTable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    read_valid_q |-> 32'(read_addr_q) < RowEntries * Rows);

  ReadAddressMatchesTag :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    read_valid_q |-> 32'(read_addr_q) ==
      Channels * (32'(read_tag_q.row) * Columns + 32'(read_tag_q.column)) +
      32'(read_tag_q.channel));

  ReciprocalAligned :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    recip_valid == stage_valid_q[StageQuotient]);

  WriteInRow :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    write_valid |-> 32'(write_column) < Columns);

  ReadInRow :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    vertex_read_i.valid |-> 32'(vertex_read_i.column) < Columns &&
      32'(vertex_read_i.top_slot) < BandSlots);

  // a frame that breaks the timing rules may read a row while it is written
  ReadNotWritten :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    start_i.rules_kept |-> (buffer_write & buffer_read) == '0);

  PositionCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    stage_valid_q[StagePosition] |-> position_q[RowV] == position_q[RowU] &&
      position_q[RowW] == position_q[RowU]);

  LeadCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    stage_valid_q[StageHomogeneous] |->
      denominator_lead_q == {NumeratorRows{homogeneous_q[RowW][DenominatorFrac]}});

  ColumnValidCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    column_valid_q == {ColumnCopies{column_valid_q[0]}});

  ColumnSlotCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    column_valid_q[0] |-> column_slot_q == {(ColumnCopies * SlotHalves) {column_slot_q[0][HalfU]}});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
