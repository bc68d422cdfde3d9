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
  localparam int unsigned AddressSlots = FinalStart / 2 + 1;
  localparam int unsigned PointsPerSelect = 2;
  localparam int unsigned SelectCopies = BlockCols / PointsPerSelect;

  if (Stages < 1) begin : gen_bad_stages
    $error("gfbc_palette: at least one Lloyd stage is needed");
  end
  if (TapStart < 2) begin : gen_bad_tap
    $error("gfbc_palette: the tap must follow both beats into the delay line");
  end

  // a beat of block b is at position p of the delay line in clock t_b + p, where t_b is the
  // clock of its block_valid_i, and the second beat is one position behind the first
  logic [FinalStart:1] beat_valid_q;
  logic [FinalStart:1] beat_last_q;
  // packed, so that synthesis keeps the delay line in flops and never infers a memory
  pixel_t [FinalStart:1][BlockCols-1:0] beat_point_q;
  pixel_t [BlockCols-1:0] upper_q;

  // addresses move at block rate: slot m holds the address while the first beat sits at position
  // 2 m or 2 m + 1
  mem_addr_t address[AddressSlots];

  logic second_beat;
  logic [SelectCopies-1:0] second_beat_q;

  logic [Stages:0] centroid_valid;
  centroid_t [PaletteSize-1:0] centroid[Stages+1];

  // beat delay line
  assign second_beat = beat_valid_q[1] && !beat_last_q[1];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= '0;
      beat_last_q  <= '0;
    end else begin
      beat_valid_q <= {beat_valid_q[FinalStart-1:1], block_valid_i || second_beat};
      beat_last_q  <= {beat_last_q[FinalStart-1:1], second_beat};
    end
  end

  // the entry of the delay line selects the bottom row in the clock after block_valid_i, from a
  // copy of the registered valid for every two points, kept by the keep attribute
  for (genvar copy = 0; copy < SelectCopies; copy++) begin : gen_select
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        second_beat_q[copy] <= 1'b0;
      end else begin
        second_beat_q[copy] <= block_valid_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    upper_q <= block_i.pixel[BlockPixels-1:BlockCols];
    for (int unsigned copy = 0; copy < SelectCopies; copy++) begin
      for (int unsigned member = 0; member < PointsPerSelect; member++) begin
        if (second_beat_q[copy]) begin
          beat_point_q[1][copy*PointsPerSelect+member] <= upper_q[copy*PointsPerSelect+member];
        end else begin
          beat_point_q[1][copy*PointsPerSelect+member] <= block_i.pixel[copy*PointsPerSelect+member];
        end
      end
    end
    for (int unsigned position = 2; position <= FinalStart; position++) begin
      beat_point_q[position] <= beat_point_q[position-1];
    end
  end

  // address slots
  gfbc_block_relay #(
      .data_t(mem_addr_t),
      .Copies(AddressSlots)
  ) u_address (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .load_i(block_valid_i),
      .data_i(block_i.addr),
      .data_o(address)
  );

  // initial centroids
  // the low and high points are picked from the block in clock 2, where the delay line holds it
  gfbc_palette_init u_init (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .block_valid_i   (block_valid_i),
      .pixel_i         (block_i.pixel),
      .held_pixel_i    ({beat_point_q[1], beat_point_q[2]}),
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
        .beat_valid_i    (beat_valid_q[Start]),
        .beat_last_i     (beat_last_q[Start]),
        .beat_point_i    (beat_point_q[Start]),
        .centroid_i      (centroid[stage]),
        .update_point_i  (beat_point_q[Start+UpdateOffset]),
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
      .beat_valid_i  (beat_valid_q[FinalStart]),
      .beat_last_i   (beat_last_q[FinalStart]),
      .beat_point_i  (beat_point_q[FinalStart]),
      .centroid_i    (centroid[Stages]),
      .addr_i        (address[FinalStart/2]),
      .result_valid_o(result_valid_o),
      .result_o      (result_o)
  );

  // tap for the predictive path
  assign tap_valid_o = beat_valid_q[TapStart-1] && beat_last_q[TapStart-1];
  assign tap_o.pixel = {beat_point_q[TapStart-1], beat_point_q[TapStart]};
  assign tap_o.addr  = address[TapStart/2];

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  InputSpacing :
  assert property (@(posedge clk_i) disable iff (!rst_n) block_valid_i |=> !block_valid_i);

  SelectCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    second_beat_q == {SelectCopies{second_beat}});

  for (genvar stage = 0; stage <= Stages; stage++) begin : gen_check
    localparam int unsigned Start = InitLatency + stage * StageLatency;

    CentroidsMeetFirstBeat :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      centroid_valid[stage] == (beat_valid_q[Start] && !beat_last_q[Start]));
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
