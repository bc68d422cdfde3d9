module gfbc_palette_beats
  import gfbc_pkg::*;
#(
    // positions of the default build with three Lloyd stages
    parameter int unsigned Depth = 44,
    parameter int unsigned TapStart = 39
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               block_valid_i,
    input  block_t                             block_i,
    output logic      [Depth:1]                beat_valid_o,
    output logic      [Depth:1]                beat_last_o,
    output pixel_t    [Depth:1][BlockCols-1:0] beat_point_o,
    output mem_addr_t                          addr_o,
    output logic                               tap_valid_o,
    output block_t                             tap_o
);

  localparam int unsigned AddressSlots = Depth / 2 + 1;
  localparam int unsigned PointsPerSelect = 2;
  localparam int unsigned SelectCopies = BlockCols / PointsPerSelect;

  if (TapStart < 2 || TapStart > Depth) begin : gen_bad_tap
    $error("gfbc_palette_beats: the tap must follow both beats into the delay line");
  end

  // a beat of block b is at position p of the delay line in clock t_b + p, where t_b is the
  // clock of its block_valid_i, and the second beat is one position behind the first
  logic [Depth:1] beat_valid_q;
  logic [Depth:1] beat_last_q;
  // packed, so that synthesis keeps the delay line in flops and never infers a memory
  pixel_t [Depth:1][BlockCols-1:0] beat_point_q;
  pixel_t [BlockCols-1:0] upper_q;

  // addresses move at block rate: slot m holds the address while the first beat sits at position
  // 2 m or 2 m + 1
  mem_addr_t address[AddressSlots];

  logic second_beat;
  logic [SelectCopies-1:0] second_beat_q;

  // beat delay line
  assign second_beat = beat_valid_q[1] && !beat_last_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
      beat_last_q  <= '0;
    end else begin
      beat_valid_q <= {beat_valid_q[Depth-1:1], block_valid_i || second_beat};
      beat_last_q  <= {beat_last_q[Depth-1:1], second_beat};
    end
  end

  // the entry of the delay line selects the bottom row in the clock after block_valid_i, from a
  // copy of the registered valid for every two points, kept by the keep attribute
  for (genvar copy = 0; copy < SelectCopies; copy++) begin : gen_select
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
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
    for (int unsigned position = 2; position <= Depth; position++) begin
      beat_point_q[position] <= beat_point_q[position-1];
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_last_o  = beat_last_q;
  assign beat_point_o = beat_point_q;

  // address slots
  gfbc_block_relay #(
      .data_t(mem_addr_t),
      .Copies(AddressSlots)
  ) u_address (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(block_valid_i),
      .data_i(block_i.addr),
      .data_o(address)
  );

  assign addr_o = address[Depth/2];

  // tap for the predictive path
  assign tap_valid_o = beat_valid_q[TapStart-1] && beat_last_q[TapStart-1];
  assign tap_o.pixel = {beat_point_q[TapStart-1], beat_point_q[TapStart]};
  assign tap_o.addr = address[TapStart/2];

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  InputSpacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_valid_i |=> !block_valid_i);

  SelectCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    second_beat_q == {SelectCopies{second_beat}});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
