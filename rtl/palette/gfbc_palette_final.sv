module gfbc_palette_final
  import gfbc_pkg::*;
#(
    parameter int unsigned NearestLatency = 6
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              beat_valid_i,
    input  logic                              beat_last_i,
    input  pixel_t          [  BlockCols-1:0] beat_point_i,
    input  centroid_t       [PaletteSize-1:0] centroid_i,
    input  mem_addr_t                         addr_i,
    output logic                              result_valid_o,
    output palette_result_t                   result_o
);

  localparam int unsigned Channels = 3;
  localparam int unsigned DistanceWidth = 2 * ChannelWidth + 2;

  typedef channel_t [Channels-1:0] channels_t;
  typedef channels_t [PaletteSize-1:0] palette_t;
  typedef logic [DistanceWidth-1:0] distance_t;

  palette_t palette;
  channels_t [BlockCols-1:0] point;

  logic nearest_valid;
  logic nearest_last;
  palette_index_t [BlockCols-1:0] nearest_index;
  distance_t [BlockCols-1:0] nearest_distance;

  // palette, error and reorder
  gfbc_palette_result #(
      .NearestLatency(NearestLatency)
  ) u_result (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (beat_valid_i),
      .beat_last_i   (beat_last_i),
      .centroid_i    (centroid_i),
      .addr_i        (addr_i),
      .palette_o     (palette),
      .index_valid_i (nearest_valid),
      .index_last_i  (nearest_last),
      .index_i       (nearest_index),
      .distance_i    (nearest_distance),
      .result_valid_o(result_valid_o),
      .result_o      (result_o)
  );

  // assignment to the palette
  assign point = beat_point_i;

  gfbc_nearest_centroid #(
      .CoordWidth(ChannelWidth),
      .Points    (BlockCols),
      .Latency   (NearestLatency)
  ) u_nearest (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (beat_valid_i),
      .last_i    (beat_last_i),
      .point_i   (point),
      .centroid_i(palette),
      .valid_o   (nearest_valid),
      .last_o    (nearest_last),
      .index_o   (nearest_index),
      .distance_o(nearest_distance)
  );

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  BeatsInPairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && !beat_last_i |=> beat_valid_i && beat_last_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
