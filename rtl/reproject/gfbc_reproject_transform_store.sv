module gfbc_reproject_transform_store
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // transformed vertex
    input logic                           write_valid_i,
    input logic    [   BandSlotWidth-1:0] write_slot_i,
    input logic    [  VertexColWidth-1:0] write_column_i,
    input logic    [$clog2(Channels)-1:0] write_channel_i,
    input vertex_t                        write_vertex_i,

    // column reads
    input  vertex_read_t   vertex_read_i,
    output vertex_column_t vertex_column_o,

    // only checked against the reads and writes
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rules_kept_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Columns = vertex_columns(Cfg);
  localparam int unsigned BufferAddrWidth = $clog2(Columns);
  localparam int unsigned ChannelIndexWidth = $clog2(Channels);
  localparam int unsigned VertexWidth = $bits(vertex_t);
  localparam int unsigned ColumnCopies = 2 * Channels;
  localparam int unsigned SlotHalves = 2;
  localparam int unsigned HalfU = 0;
  localparam int unsigned HalfV = 1;

  typedef logic [ChannelIndexWidth-1:0] channel_index_t;
  typedef logic [BandSlotWidth-1:0] slot_t;

  vertex_channels_t write_data;
  vertex_channels_t write_mask;
  logic [BandSlots-1:0] buffer_write;
  logic [BandSlots-1:0] buffer_read;
  logic [BufferAddrWidth-1:0] buffer_addr[BandSlots];
  vertex_channels_t buffer_data[BandSlots];
  logic [ColumnCopies-1:0] column_valid_q;
  slot_t [ColumnCopies-1:0][SlotHalves-1:0] column_slot_q;
  vertex_column_t vertex_column_q;

  // row buffer write, one channel through the mask
  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      write_data[channel] = write_vertex_i;
      write_mask[channel] = {VertexWidth{write_channel_i == channel_index_t'(channel)}};
    end
  end

  // row buffers, the coordinate unit reads two rows that are never the one being written
  for (genvar slot = 0; slot < BandSlots; slot++) begin : gen_buffer
    assign buffer_write[slot] = write_valid_i && write_slot_i == slot_t'(slot);
    assign buffer_read[slot] = vertex_read_i.valid &&
        (vertex_read_i.top_slot == slot_t'(slot) ||
         next_slot(
        vertex_read_i.top_slot
    ) == slot_t'(slot));
    assign buffer_addr[slot] = buffer_write[slot] ? BufferAddrWidth'(write_column_i) :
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
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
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

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  WriteInRow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_valid_i |-> 32'(write_column_i) < Columns);

  ReadInRow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vertex_read_i.valid |-> 32'(vertex_read_i.column) < Columns &&
      32'(vertex_read_i.top_slot) < BandSlots);

  // a frame that breaks the timing rules may read a row while it is written
  ReadNotWritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rules_kept_i |-> (buffer_write & buffer_read) == '0);

  ColumnValidCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    column_valid_q == {ColumnCopies{column_valid_q[0]}});

  ColumnSlotCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    column_valid_q[0] |-> column_slot_q == {(ColumnCopies * SlotHalves) {column_slot_q[0][HalfU]}});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
