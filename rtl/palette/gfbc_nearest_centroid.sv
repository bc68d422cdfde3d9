module gfbc_nearest_centroid
  import gfbc_pkg::*;
#(
    parameter int unsigned CoordWidth = CentroidWidth,
    parameter int unsigned Points = BlockCols,
    parameter int unsigned PointGroups = 4,
    parameter int unsigned Latency = 6,
    localparam int unsigned Channels = 3,
    localparam int unsigned DistanceWidth = 2 * CoordWidth + 2
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic                                                                valid_i,
    input  logic                                                                last_i,
    input  logic           [     Points-1:0][     Channels-1:0][CoordWidth-1:0] point_i,
    input  logic           [PaletteSize-1:0][     Channels-1:0][CoordWidth-1:0] centroid_i,
    output logic                                                                valid_o,
    output logic                                                                last_o,
    output palette_index_t [     Points-1:0]                                    index_o,
    output logic           [     Points-1:0][DistanceWidth-1:0]                 distance_o
);

  localparam int unsigned Stages = 6;
  localparam int unsigned Pairs = PaletteSize / 2;
  localparam int unsigned GroupPoints = Points / PointGroups;
  localparam int unsigned LowWidth = CoordWidth / 2;
  localparam int unsigned HighWidth = CoordWidth - LowWidth;
  localparam int unsigned SquareWidth = 2 * CoordWidth;
  localparam int unsigned MiddleWidth = CoordWidth;

  typedef logic [CoordWidth-1:0] coord_t;
  typedef logic [DistanceWidth-1:0] distance_t;
  typedef coord_t [Channels-1:0] coords_t;
  typedef logic [LowWidth-1:0] low_t;
  typedef logic [HighWidth-1:0] high_t;
  typedef logic [2*LowWidth-1:0] low_square_t;
  typedef logic [2*HighWidth-1:0] high_square_t;
  typedef logic [SquareWidth-1:0] square_t;
  typedef logic [MiddleWidth-1:0] middle_t;

  // a square split at the half: sq(h 2^w + l) is {sq(h), sq(l)} plus h l 2^(w+1)
  typedef struct packed {
    square_t outer;
    middle_t middle;
  } square_parts_t;

  if (Latency != Stages) begin : gen_bad_latency
    $error("gfbc_nearest_centroid: pipeline depth does not match Latency");
  end
  if (GroupPoints * PointGroups != Points) begin : gen_bad_groups
    $error("gfbc_nearest_centroid: PointGroups must divide Points");
  end

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] last_q;

  coords_t [Points-1:0] point_q;
  coords_t [PointGroups-1:0][PaletteSize-1:0] centroid_q;
  coords_t [Points-1:0][PaletteSize-1:0] difference_d;
  coords_t [Points-1:0][PaletteSize-1:0] difference_q;
  square_parts_t [Points-1:0][PaletteSize-1:0][Channels-1:0] parts_d;
  square_parts_t [Points-1:0][PaletteSize-1:0][Channels-1:0] parts_q;
  distance_t [Points-1:0][PaletteSize-1:0] distance_d;
  distance_t [Points-1:0][PaletteSize-1:0] distance_q;
  logic [Points-1:0][Pairs-1:0] pair_closer_d;
  logic [Points-1:0][Pairs-1:0] pair_closer_q;
  distance_t [Points-1:0][PaletteSize-1:0] pair_distance_q;
  distance_t [Points-1:0][Pairs-1:0] pair_distance;
  logic [Points-1:0] second_pair_d;
  logic [Points-1:0] second_pair_q;
  logic [Points-1:0][Pairs-1:0] nearest_closer_q;
  distance_t [Points-1:0][Pairs-1:0] nearest_distance_q;

  function automatic coord_t absolute_difference(coord_t first, coord_t second);
    return (first >= second) ? first - second : second - first;
  endfunction

  function automatic square_parts_t square_parts(coord_t value);
    high_t high;
    low_t low;
    square_parts_t parts;
    high = value[CoordWidth-1:LowWidth];
    low = value[LowWidth-1:0];
    parts.outer = {
      high_square_t'(high) * high_square_t'(high), low_square_t'(low) * low_square_t'(low)
    };
    parts.middle = middle_t'(high) * middle_t'(low);
    return parts;
  endfunction

  // the right candidate wins only when strictly closer, so ties keep the lower index
  function automatic logic closer(distance_t left, distance_t right);
    return right < left;
  endfunction

  // markers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
      last_q  <= {last_q[Stages-2:0], last_i};
    end
  end

  // points and centroid copies
  // every group of points reads its own copy of the centroids, because one register driving the
  // differences of all points was limited by its load after placement, and the keep attribute
  // stops synthesis from merging the identical flops
  always_ff @(posedge clk_i) begin
    point_q <= point_i;
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < PointGroups; group++) begin
      centroid_q[group] <= centroid_i;
    end
  end

  // channel differences
  always_comb begin
    for (int unsigned group = 0; group < PointGroups; group++) begin
      for (int unsigned member = 0; member < GroupPoints; member++) begin
        for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
          for (int unsigned channel = 0; channel < Channels; channel++) begin
            difference_d[group*GroupPoints+member][centroid][channel] = absolute_difference(
                point_q[group*GroupPoints+member][channel], centroid_q[group][centroid][channel]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    difference_q <= difference_d;
  end

  // square parts
  always_comb begin
    for (int unsigned point = 0; point < Points; point++) begin
      for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
        for (int unsigned channel = 0; channel < Channels; channel++) begin
          parts_d[point][centroid][channel] = square_parts(difference_q[point][centroid][channel]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    parts_q <= parts_d;
  end

  // six-operand sum
  always_comb begin
    for (int unsigned point = 0; point < Points; point++) begin
      for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
        distance_d[point][centroid] = '0;
        for (int unsigned channel = 0; channel < Channels; channel++) begin
          distance_d[point][centroid] = distance_d[point][centroid]
                + distance_t'(parts_q[point][centroid][channel].outer)
                + (distance_t'(parts_q[point][centroid][channel].middle) << (LowWidth + 1));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    distance_q <= distance_d;
  end

  // compare tree, first level
  // only the outcome is registered here, with the distances beside it, so the compare does not
  // drive a wide select in the same clock
  always_comb begin
    for (int unsigned point = 0; point < Points; point++) begin
      for (int unsigned pair = 0; pair < Pairs; pair++) begin
        pair_closer_d[point][pair] = closer(distance_q[point][2*pair], distance_q[point][2*pair+1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_closer_q   <= pair_closer_d;
    pair_distance_q <= distance_q;
  end

  // compare tree, second level
  always_comb begin
    for (int unsigned point = 0; point < Points; point++) begin
      for (int unsigned pair = 0; pair < Pairs; pair++) begin
        pair_distance[point][pair] = pair_closer_q[point][pair] ?
            pair_distance_q[point][2*pair+1] : pair_distance_q[point][2*pair];
      end
      second_pair_d[point] = closer(pair_distance[point][0], pair_distance[point][1]);
    end
  end

  always_ff @(posedge clk_i) begin
    second_pair_q      <= second_pair_d;
    nearest_closer_q   <= pair_closer_q;
    nearest_distance_q <= pair_distance;
  end

  assign valid_o = valid_q[Stages-1];
  assign last_o  = last_q[Stages-1];

  always_comb begin
    for (int unsigned point = 0; point < Points; point++) begin
      index_o[point] = {second_pair_q[point], nearest_closer_q[point][second_pair_q[point]]};
      distance_o[point] = nearest_distance_q[point][second_pair_q[point]];
    end
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  LastNeedsValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_i |-> valid_i);

  OutputKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {index_o, distance_o}
  ));

  // inputs delayed to the output
  coords_t [Points-1:0] point_delay_q[Stages];
  coords_t [PaletteSize-1:0] centroid_delay_q[Stages];
  distance_t [Points-1:0][PaletteSize-1:0] reference_distance;

  always_ff @(posedge clk_i) begin
    point_delay_q[0]    <= point_i;
    centroid_delay_q[0] <= centroid_i;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      point_delay_q[stage]    <= point_delay_q[stage-1];
      centroid_delay_q[stage] <= centroid_delay_q[stage-1];
    end
  end

  always_comb begin
    int difference;

    for (int unsigned point = 0; point < Points; point++) begin
      for (int unsigned centroid = 0; centroid < PaletteSize; centroid++) begin
        reference_distance[point][centroid] = '0;
        for (int unsigned channel = 0; channel < Channels; channel++) begin
          difference = int'(point_delay_q[Stages-1][point][channel]) -
              int'(centroid_delay_q[Stages-1][centroid][channel]);
          reference_distance[point][centroid] = reference_distance[point][centroid] +
              distance_t'(difference * difference);
        end
      end
    end
  end

  for (genvar point = 0; point < Points; point++) begin : gen_check
    NearestDistance :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> distance_o[point] == reference_distance[point][index_o[point]]);

    for (genvar centroid = 0; centroid < PaletteSize; centroid++) begin : gen_centroid
      NearestIsMinimum :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_o |-> reference_distance[point][centroid] >= distance_o[point]);

      // lowest index among equal distances
      if (centroid < PaletteSize - 1) begin : gen_tie
        NearestLowestIndex :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          valid_o && reference_distance[point][centroid] == distance_o[point] |->
            index_o[point] <= palette_index_t'(centroid));
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
