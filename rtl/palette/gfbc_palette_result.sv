module gfbc_palette_result
  import gfbc_pkg::*;
#(
    parameter int unsigned NearestLatency = 6,
    localparam int unsigned Channels = 3,
    localparam int unsigned DistanceWidth = 2 * ChannelWidth + 2
) (
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    input  logic                                                                   beat_valid_i,
    input  logic                                                                   beat_last_i,
    input  centroid_t       [PaletteSize-1:0]                                      centroid_i,
    input  mem_addr_t                                                              addr_i,
    output logic            [PaletteSize-1:0][     Channels-1:0][ChannelWidth-1:0] palette_o,
    input  logic                                                                   index_valid_i,
    input  logic                                                                   index_last_i,
    input  palette_index_t  [  BlockCols-1:0]                                      index_i,
    input  logic            [  BlockCols-1:0][DistanceWidth-1:0]                   distance_i,
    output logic                                                                   result_valid_o,
    output palette_result_t                                                        result_o
);

  localparam int unsigned FractionBits = CentroidWidth - ChannelWidth;
  localparam int unsigned Halves = 2;
  localparam int unsigned HalfPoints = BlockCols / Halves;
  localparam int unsigned HalfErrorWidth = DistanceWidth + $clog2(HalfPoints);
  localparam int unsigned BeatErrorWidth = DistanceWidth + $clog2(BlockCols);
  localparam int unsigned PaletteCopies = (NearestLatency + 1) / 2 + 1;
  localparam int unsigned AddressCopies = (NearestLatency + 2) / 2 + 1;

  localparam centroid_channel_t RoundingBias = centroid_channel_t'(1 << (FractionBits - 1));
  localparam centroid_channel_t CentroidMax = centroid_channel_t'(255 << FractionBits);

  typedef channel_t [Channels-1:0] channels_t;
  typedef channels_t [PaletteSize-1:0] palette_t;
  typedef centroid_channel_t [Channels-1:0] coords_t;
  typedef logic [DistanceWidth-1:0] distance_t;
  typedef logic [HalfErrorWidth-1:0] half_error_t;
  typedef logic [BeatErrorWidth-1:0] beat_error_t;

  logic error_valid_q;
  logic error_last_q;
  logic result_valid_q;

  coords_t [PaletteSize-1:0] centroid_coords;
  palette_t palette;
  palette_t palette_copy[PaletteCopies];
  mem_addr_t addr_copy[AddressCopies];
  distance_t [BlockCols-1:0] distance;

  palette_index_t [BlockCols-1:0] first_index_q;
  palette_index_t anchor;
  palette_index_t [PaletteSize-1:0] entry_select_q;
  half_error_t [Halves-1:0] half_error;
  half_error_t [Halves-1:0] half_error_q;
  beat_error_t partial_error_q;
  palette_index_t [BlockPixels-1:1] index_q;
  palette_result_t result_q;

  function automatic channel_t round_channel(centroid_channel_t value);
    centroid_channel_t biased;
    biased = value + RoundingBias;
    return channel_t'(biased >> FractionBits);
  endfunction

  // swaps 0 and the anchor, which is its own inverse and so serves entries and indices alike
  function automatic palette_index_t reorder(palette_index_t index, palette_index_t anchor_index);
    if (index == anchor_index) begin
      return '0;
    end
    if (index == '0) begin
      return anchor_index;
    end
    return index;
  endfunction

  // markers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q  <= 1'b0;
      error_last_q   <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      error_valid_q  <= index_valid_i;
      error_last_q   <= index_last_i;
      result_valid_q <= error_valid_q && error_last_q;
    end
  end

  // palette
  always_comb begin
    for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
      centroid_coords[centroid] = coords_t'(centroid_i[centroid]);
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        palette[centroid][channel] = round_channel(centroid_coords[centroid][channel]);
      end
    end
  end

  assign palette_o = palette;

  // palette and address kept for the result
  // the centroids are held only for the two beats and the address only for the first, so both are
  // relayed until the result register
  gfbc_block_relay #(
      .data_t(palette_t),
      .Copies(PaletteCopies)
  ) u_palette_relay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(beat_valid_i && beat_last_i),
      .data_i(palette),
      .data_o(palette_copy)
  );

  gfbc_block_relay #(
      .data_t(mem_addr_t),
      .Copies(AddressCopies)
  ) u_address_relay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(beat_valid_i && !beat_last_i),
      .data_i(addr_i),
      .data_o(addr_copy)
  );

  // error of each half beat
  assign distance = distance_i;

  always_comb begin
    for (int unsigned half = 0; half < Halves; half++) begin
      half_error[half] = '0;
      for (int unsigned point = 0; point < HalfPoints; point++) begin
        half_error[half] = half_error[half] + half_error_t'(distance[half*HalfPoints+point]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    half_error_q <= half_error;
  end

  // reorder
  // the first beat's indices wait a clock so that both beats are remapped with the entry of pixel 0
  // as the anchor, and the entry selects are registered so that the result takes entries from flops
  assign anchor = first_index_q[0];

  always_ff @(posedge clk_i) begin
    first_index_q <= index_i;
    for (int unsigned entry = 0; entry < PaletteSize; entry++) begin
      entry_select_q[entry] <= reorder(palette_index_t'(entry), anchor);
    end
    for (int unsigned pixel = 1; pixel < BlockCols; pixel++) begin
      index_q[pixel] <= reorder(first_index_q[pixel], anchor);
    end
    for (int unsigned pixel = 0; pixel < BlockCols; pixel++) begin
      index_q[BlockCols+pixel] <= reorder(index_i[pixel], anchor);
    end
  end

  // block error and result
  always_ff @(posedge clk_i) begin
    partial_error_q <= beat_error_t'(half_error_q[0]) + beat_error_t'(half_error_q[1]);
    for (int unsigned entry = 0; entry < PaletteSize; entry++) begin
      result_q.entry[entry] <= pixel_t'(palette_copy[PaletteCopies-1][entry_select_q[entry]]);
    end
    result_q.index <= index_q;
    result_q.error <= error_t'(partial_error_q) + error_t'(half_error_q[0])
        + error_t'(half_error_q[1]);
    result_q.addr <= addr_copy[AddressCopies-1];
  end

  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  for (genvar centroid = 0; centroid < PaletteSize; centroid++) begin : gen_check
    for (genvar channel = 0; channel < Channels; channel++) begin : gen_channel
      CentroidInRange :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        beat_valid_i |-> centroid_coords[centroid][channel] <= CentroidMax);
    end
  end

  // palette and indices before the reorder
  palette_t shown_palette_q;
  palette_index_t [BlockPixels-1:0] shown_index_q;

  always_ff @(posedge clk_i) begin
    if (index_valid_i && index_last_i) begin
      shown_palette_q <= palette_copy[PaletteCopies-1];
      shown_index_q   <= {index_i, first_index_q};
    end
  end

  PixelZeroShowsEntryZero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o |-> result_o.entry[0] == pixel_t'(shown_palette_q[shown_index_q[0]]));

  for (genvar pixel = 1; pixel < BlockPixels; pixel++) begin : gen_reorder_check
    ReorderKeepsColor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o |-> result_o.entry[result_o.index[pixel]] ==
        pixel_t'(shown_palette_q[shown_index_q[pixel]]));
  end

  ResultKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> !$isunknown(result_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
