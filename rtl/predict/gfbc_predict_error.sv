module gfbc_predict_error
  import gfbc_pkg::*;
#(
    parameter int unsigned Channels = 3,
    parameter int unsigned Latency = 4,
    parameter type sideband_t = logic
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      valid_i,
    input  channel_t  [Channels-1:0][BlockPixels-1:0] source_i,
    input  channel_t  [Channels-1:0][BlockPixels-1:0] recon_i,
    input  sideband_t                                 sideband_i,
    output logic                                      valid_o,
    output error_t                                    error_o,
    output sideband_t                                 sideband_o
);

  localparam int unsigned Stages = 4;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned Groups = BlockPixels / GroupSize;
  localparam int unsigned SquareWidth = 2 * ChannelWidth;
  localparam int unsigned GroupWidth = SquareWidth + $clog2(GroupSize);
  localparam int unsigned ChannelSumWidth = GroupWidth + $clog2(Groups);

  typedef logic [SquareWidth-1:0] square_t;
  typedef logic [GroupWidth-1:0] group_sum_t;
  typedef logic [ChannelSumWidth-1:0] channel_sum_t;

  if (Latency != Stages) begin : gen_bad_latency
    $error("gfbc_predict_error: Latency must be 4");
  end
  if (ErrorWidth < ChannelSumWidth + $clog2(Channels)) begin : gen_bad_width
    $error("gfbc_predict_error: ErrorWidth too small for the sum");
  end

  logic [Stages-1:0] valid_q;
  sideband_t sideband_q[Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // sideband delay
  always_ff @(posedge clk_i) begin
    sideband_q[0] <= sideband_i;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      sideband_q[stage] <= sideband_q[stage-1];
    end
  end

  // squares
  square_t [Channels-1:0][BlockPixels-1:1] square_d;
  square_t [Channels-1:0][BlockPixels-1:1] square_q;

  always_comb begin
    channel_t magnitude;

    for (int unsigned channel = 0; channel < Channels; channel++) begin
      for (int unsigned pixel = 1; pixel < BlockPixels; pixel++) begin
        if (recon_i[channel][pixel] > source_i[channel][pixel]) begin
          magnitude = recon_i[channel][pixel] - source_i[channel][pixel];
        end else begin
          magnitude = source_i[channel][pixel] - recon_i[channel][pixel];
        end
        square_d[channel][pixel] = SquareWidth'(magnitude) * SquareWidth'(magnitude);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    square_q <= square_d;
  end

  // group sums
  group_sum_t [Channels-1:0][Groups-1:0] group_d;
  group_sum_t [Channels-1:0][Groups-1:0] group_q;

  always_comb begin
    int unsigned pixel;

    for (int unsigned channel = 0; channel < Channels; channel++) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        group_d[channel][group] = '0;
        for (int unsigned member = 0; member < GroupSize; member++) begin
          pixel = group * GroupSize + member + 1;
          if (pixel < BlockPixels) begin
            group_d[channel][group] = group_d[channel][group] +
                GroupWidth'(square_q[channel][pixel]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_d;
  end

  // channel sums
  channel_sum_t [Channels-1:0] channel_d;
  channel_sum_t [Channels-1:0] channel_q;

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      channel_d[channel] = '0;
      for (int unsigned group = 0; group < Groups; group++) begin
        channel_d[channel] = channel_d[channel] + ChannelSumWidth'(group_q[channel][group]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    channel_q <= channel_d;
  end

  // block sum
  error_t error_d;
  error_t error_q;

  always_comb begin
    error_d = '0;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      error_d = error_d + ErrorWidth'(channel_q[channel]);
    end
  end

  always_ff @(posedge clk_i) begin
    error_q <= error_d;
  end

  assign valid_o = valid_q[Stages-1];
  assign error_o = error_q;
  assign sideband_o = sideband_q[Stages-1];

`ifndef SYNTHESIS
  // assertions
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  OutputLatency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##Latency valid_o);

  OutputKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(error_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
