module gfbc_lloyd_stage
  import gfbc_pkg::*;
#(
    parameter int unsigned NearestLatency = 6,
    parameter int unsigned DivideStepsPerClock = 3
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        beat_valid_i,
    input  logic                        beat_last_i,
    input  pixel_t    [  BlockCols-1:0] beat_point_i,
    input  centroid_t [PaletteSize-1:0] centroid_i,
    input  pixel_t    [  BlockCols-1:0] update_point_i,
    output logic                        centroid_valid_o,
    output centroid_t [PaletteSize-1:0] centroid_o
);

  localparam int unsigned Channels = 3;
  localparam int unsigned FractionBits = CentroidWidth - ChannelWidth;
  localparam int unsigned SumWidth = ChannelWidth + $clog2(BlockPixels);
  localparam int unsigned CountWidth = $clog2(BlockPixels) + 1;
  localparam int unsigned DividendWidth = SumWidth + FractionBits;
  localparam int unsigned DistanceWidth = 2 * CentroidWidth + 2;

  typedef channel_t [Channels-1:0] channels_t;
  typedef centroid_channel_t [Channels-1:0] coords_t;

  localparam centroid_channel_t CentroidMax = centroid_channel_t'(255 << FractionBits);

  channels_t [BlockCols-1:0] beat_channels;
  coords_t [BlockCols-1:0] scaled_point;
  coords_t [PaletteSize-1:0] centroid_coords;

  logic nearest_valid;
  logic nearest_last;
  palette_index_t [BlockCols-1:0] nearest_index;
  // the update needs only the index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BlockCols-1:0][DistanceWidth-1:0] nearest_distance;
  /* verilator lint_on UNUSEDSIGNAL */

  logic cluster_valid;
  logic [PaletteSize-1:0][Channels-1:0][DividendWidth-1:0] cluster_dividend;
  logic [PaletteSize-1:0][CountWidth-1:0] cluster_divisor;

  logic [PaletteSize-1:0][Channels-1:0][CentroidWidth-1:0] quotient;

  // assignment
  assign beat_channels = beat_point_i;

  always_comb begin
    for (int unsigned point = 0; point < BlockCols; point++) begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        scaled_point[point][channel] = {beat_channels[point][channel], FractionBits'(0)};
      end
    end
    for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
      centroid_coords[centroid] = coords_t'(centroid_i[centroid]);
    end
  end

  gfbc_nearest_centroid #(
      .CoordWidth(CentroidWidth),
      .Points    (BlockCols),
      .Latency   (NearestLatency)
  ) u_nearest (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (beat_valid_i),
      .last_i    (beat_last_i),
      .point_i   (scaled_point),
      .centroid_i(centroid_coords),
      .valid_o   (nearest_valid),
      .last_o    (nearest_last),
      .index_o   (nearest_index),
      .distance_o(nearest_distance)
  );

  // cluster sums and dividends
  gfbc_cluster_update #(
      .NearestLatency(NearestLatency)
  ) u_cluster (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .beat_valid_i    (beat_valid_i),
      .beat_last_i     (beat_last_i),
      .centroid_i      (centroid_i),
      .index_valid_i   (nearest_valid),
      .index_last_i    (nearest_last),
      .index_i         (nearest_index),
      .point_i         (update_point_i),
      .dividend_valid_o(cluster_valid),
      .dividend_o      (cluster_dividend),
      .divisor_o       (cluster_divisor)
  );

  // update
  gfbc_centroid_divider #(
      .Divisors     (PaletteSize),
      .Lanes        (Channels),
      .DividendWidth(DividendWidth),
      .DivisorWidth (CountWidth),
      .QuotientWidth(CentroidWidth),
      .StepsPerClock(DivideStepsPerClock)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (cluster_valid),
      .dividend_i(cluster_dividend),
      .divisor_i (cluster_divisor),
      .valid_o   (centroid_valid_o),
      .quotient_o(quotient)
  );

  always_comb begin
    for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
      centroid_o[centroid] = centroid_t'(quotient[centroid]);
    end
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  BeatsInPairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && !beat_last_i |=> beat_valid_i && beat_last_i);

  for (genvar centroid = 0; centroid < PaletteSize; centroid++) begin : gen_check
    for (genvar channel = 0; channel < Channels; channel++) begin : gen_channel
      CentroidInRange :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        centroid_valid_o |-> quotient[centroid][channel] <= CentroidMax);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
