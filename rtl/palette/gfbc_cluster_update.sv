module gfbc_cluster_update
  import gfbc_pkg::*;
#(
    parameter int unsigned NearestLatency = 6,
    localparam int unsigned Channels = 3,
    localparam int unsigned FractionBits = CentroidWidth - ChannelWidth,
    localparam int unsigned SumWidth = ChannelWidth + $clog2(BlockPixels),
    localparam int unsigned CountWidth = $clog2(BlockPixels) + 1,
    localparam int unsigned DividendWidth = SumWidth + FractionBits
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic                                                                beat_valid_i,
    input  logic                                                                beat_last_i,
    input  centroid_t      [PaletteSize-1:0]                                    centroid_i,
    input  logic                                                                index_valid_i,
    input  logic                                                                index_last_i,
    input  palette_index_t [  BlockCols-1:0]                                    index_i,
    input  pixel_t         [  BlockCols-1:0]                                    point_i,
    output logic                                                                dividend_valid_o,
    output logic           [PaletteSize-1:0][  Channels-1:0][DividendWidth-1:0] dividend_o,
    output logic           [PaletteSize-1:0][CountWidth-1:0]                    divisor_o
);

  localparam int unsigned BeatSumWidth = ChannelWidth + $clog2(BlockCols);
  localparam int unsigned BeatCountWidth = $clog2(BlockCols) + 1;
  localparam int unsigned CentroidCopies = (NearestLatency + 1) / 2 + 1;

  typedef channel_t [Channels-1:0] channels_t;
  typedef centroid_channel_t [Channels-1:0] coords_t;
  typedef logic [BeatSumWidth-1:0] beat_sum_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [DividendWidth-1:0] dividend_t;

  if (FractionBits + 1 != CountWidth) begin : gen_bad_fraction
    $error("gfbc_cluster_update: half the count must fill the fraction bits exactly");
  end

  channels_t [BlockCols-1:0] point_channels;
  coords_t [PaletteSize-1:0] centroid_coords;
  coords_t [PaletteSize-1:0] previous[CentroidCopies];

  logic [PaletteSize-1:0][BlockCols-1:0] member;
  beat_sum_t [PaletteSize-1:0][Channels-1:0][BlockCols-1:0] cluster_operand;
  beat_sum_t [PaletteSize-1:0][Channels-1:0] beat_sum;
  beat_count_t [PaletteSize-1:0] beat_count;
  logic [PaletteSize-1:0] beat_used;
  beat_sum_t [1:0][PaletteSize-1:0][Channels-1:0] beat_sum_q;
  beat_count_t [1:0][PaletteSize-1:0] beat_count_q;
  logic [PaletteSize-1:0] beat_used_q;
  logic sum_valid_q;
  logic [PaletteSize-1:0] empty_q;
  sum_t [PaletteSize-1:0][Channels-1:0] total_sum;
  count_t [PaletteSize-1:0] total_count;

  logic dividend_valid_q;
  dividend_t [PaletteSize-1:0][Channels-1:0] dividend_q;
  count_t [PaletteSize-1:0] divisor_q;

  assign point_channels = point_i;

  always_comb begin
    for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
      centroid_coords[centroid] = coords_t'(centroid_i[centroid]);
    end
  end

  // previous centroids
  // the input centroids are held only for the two beats, so they are relayed until the dividends
  gfbc_block_relay #(
      .data_t(coords_t[PaletteSize-1:0]),
      .Copies(CentroidCopies)
  ) u_previous (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(beat_valid_i && beat_last_i),
      .data_i(centroid_coords),
      .data_o(previous)
  );

  // cluster sums of one beat
  function automatic beat_sum_t tree_sum(beat_sum_t [BlockCols-1:0] value);
    beat_sum_t [BlockCols-1:0] node;
    node = value;
    for (int unsigned span = 1; span < BlockCols; span = span * 2) begin
      for (int unsigned left = 0; left + span < BlockCols; left = left + 2 * span) begin
        node[left] = node[left] + node[left+span];
      end
    end
    return node[0];
  endfunction

  function automatic beat_count_t tree_count(logic [BlockCols-1:0] flag);
    beat_count_t [BlockCols-1:0] node;
    for (int unsigned point = 0; point < BlockCols; point++) begin
      node[point] = beat_count_t'(flag[point]);
    end
    for (int unsigned span = 1; span < BlockCols; span = span * 2) begin
      for (int unsigned left = 0; left + span < BlockCols; left = left + 2 * span) begin
        node[left] = node[left] + node[left+span];
      end
    end
    return node[0];
  endfunction

  always_comb begin
    for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
      for (int unsigned point = 0; point < BlockCols; point++) begin
        member[centroid][point] = index_i[point] == palette_index_t'(centroid);
      end
      beat_count[centroid] = tree_count(member[centroid]);
      beat_used[centroid]  = |member[centroid];
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        for (int unsigned point = 0; point < BlockCols; point++) begin
          cluster_operand[centroid][channel][point] = member[centroid][point] ?
              beat_sum_t'(point_channels[point][channel]) : '0;
        end
        beat_sum[centroid][channel] = tree_sum(cluster_operand[centroid][channel]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= index_valid_i && index_last_i;
    end
  end

  // the beat results shift through two registers without an enable, leaving the second beat in
  // index 1 and the first in index 0, and emptiness is registered from the index matches of both
  // beats so that the dividend select is a flop and does not wait for the count adders
  always_ff @(posedge clk_i) begin
    beat_sum_q[1]   <= beat_sum;
    beat_sum_q[0]   <= beat_sum_q[1];
    beat_count_q[1] <= beat_count;
    beat_count_q[0] <= beat_count_q[1];
    beat_used_q     <= beat_used;
    empty_q         <= ~(beat_used | beat_used_q);
  end

  // both beats combined
  always_comb begin
    for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
      total_count[centroid] =
          count_t'(beat_count_q[0][centroid]) + count_t'(beat_count_q[1][centroid]);
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        total_sum[centroid][channel] = sum_t'(beat_sum_q[0][centroid][channel])
            + sum_t'(beat_sum_q[1][centroid][channel]);
      end
    end
  end

  // dividends
  // floor(n/2) is at most 8 and is concatenated into the fraction bits of 16 S, and an empty
  // cluster divides its previous centroid by one to keep it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dividend_valid_q <= 1'b0;
    end else begin
      dividend_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
      if (empty_q[centroid]) begin
        divisor_q[centroid] <= count_t'(1);
        for (int unsigned channel = 0; channel < Channels; channel++) begin
          dividend_q[centroid][channel] <=
              dividend_t'(previous[CentroidCopies-1][centroid][channel]);
        end
      end else begin
        divisor_q[centroid] <= total_count[centroid];
        for (int unsigned channel = 0; channel < Channels; channel++) begin
          dividend_q[centroid][channel] <= {
            total_sum[centroid][channel], total_count[centroid][CountWidth-1:1]
          };
        end
      end
    end
  end

  assign dividend_valid_o = dividend_valid_q;
  assign dividend_o       = dividend_q;
  assign divisor_o        = divisor_q;

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  IndexKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) index_valid_i |-> !$isunknown(index_i));

  CountsCoverBlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid_q |-> (32'(total_count[0]) + 32'(total_count[1])
      + 32'(total_count[2]) + 32'(total_count[3])) == BlockPixels);

  for (genvar centroid = 0; centroid < PaletteSize; centroid++) begin : gen_check
    EmptyMeansNoPoints :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_valid_q |-> empty_q[centroid] == (total_count[centroid] == '0));

    DivisorInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dividend_valid_q |-> divisor_q[centroid] inside {[1 : BlockPixels]});
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
