module gfbc_palette
  import gfbc_pkg::*;
#(
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            block_valid_i,
    input  block_t          block_i,
    output logic            tap_valid_o,
    output block_t          tap_o,
    output logic            result_valid_o,
    output palette_result_t result_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Stages = Cfg.lloyd_iters;

  // pipeline shape, every latency below follows from it
  localparam int unsigned NearestLatency = 6;
  localparam int unsigned DivideStepsPerClock = 3;

  localparam int unsigned InitLatency = 5;
  localparam int unsigned UpdateOffset = NearestLatency;
  localparam int unsigned StageLatency = UpdateOffset + 3 + CentroidWidth / DivideStepsPerClock;
  localparam int unsigned FinalLatency = NearestLatency + 3;
  localparam int unsigned FinalStart = InitLatency + Stages * StageLatency;
  localparam int unsigned Latency = FinalStart + FinalLatency;
  localparam int unsigned TapStart = Latency - PredictLatency;

  if (Stages < 1) begin : gen_bad_stages
    $error("gfbc_palette: at least one Lloyd stage is needed");
  end

  // the units read a few positions of the delay line
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FinalStart:1] beat_valid;
  logic [FinalStart:1] beat_last;
  pixel_t [FinalStart:1][BlockCols-1:0] beat_point;
  /* verilator lint_on UNUSEDSIGNAL */
  mem_addr_t final_addr;

  logic [Stages:0] centroid_valid;
  centroid_t [PaletteSize-1:0] centroid[Stages+1];

  // beat delay line, address slots and tap
  gfbc_palette_beats #(
      .Depth   (FinalStart),
      .TapStart(TapStart)
  ) u_beats (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .block_valid_i(block_valid_i),
      .block_i      (block_i),
      .beat_valid_o (beat_valid),
      .beat_last_o  (beat_last),
      .beat_point_o (beat_point),
      .addr_o       (final_addr),
      .tap_valid_o  (tap_valid_o),
      .tap_o        (tap_o)
  );

  // initial centroids
  // the low and high points are picked from the block in clock 2, where the delay line holds it
  gfbc_palette_init u_init (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .block_valid_i   (block_valid_i),
      .pixel_i         (block_i.pixel),
      .held_pixel_i    ({beat_point[1], beat_point[2]}),
      .centroid_valid_o(centroid_valid[0]),
      .centroid_o      (centroid[0])
  );

  // lloyd stages
  for (genvar stage = 0; stage < Stages; stage++) begin : gen_stage
    localparam int unsigned Start = InitLatency + stage * StageLatency;

    gfbc_lloyd_stage #(
        .NearestLatency     (NearestLatency),
        .DivideStepsPerClock(DivideStepsPerClock)
    ) u_stage (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .beat_valid_i    (beat_valid[Start]),
        .beat_last_i     (beat_last[Start]),
        .beat_point_i    (beat_point[Start]),
        .centroid_i      (centroid[stage]),
        .update_point_i  (beat_point[Start+UpdateOffset]),
        .centroid_valid_o(centroid_valid[stage+1]),
        .centroid_o      (centroid[stage+1])
    );
  end

  // palette, assignment and reorder
  gfbc_palette_final #(
      .NearestLatency(NearestLatency)
  ) u_final (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .beat_valid_i  (beat_valid[FinalStart]),
      .beat_last_i   (beat_last[FinalStart]),
      .beat_point_i  (beat_point[FinalStart]),
      .centroid_i    (centroid[Stages]),
      .addr_i        (final_addr),
      .result_valid_o(result_valid_o),
      .result_o      (result_o)
  );

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  for (genvar stage = 0; stage <= Stages; stage++) begin : gen_check
    localparam int unsigned Start = InitLatency + stage * StageLatency;

    CentroidsMeetFirstBeat :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      centroid_valid[stage] == (beat_valid[Start] && !beat_last[Start]));
  end

  // a shift register in place of $past, which verilator limits in depth
  logic [PredictLatency-1:0] tap_history_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tap_history_q <= '0;
    end else begin
      tap_history_q <= {tap_history_q[PredictLatency-2:0], tap_valid_o};
    end
  end

  TapBeforeResult :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    tap_valid_o |-> ##PredictLatency result_valid_o);

  ResultAfterTap :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    result_valid_o |-> tap_history_q[PredictLatency-1]);

  FixedLatency :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    block_valid_i |-> ##Latency result_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
