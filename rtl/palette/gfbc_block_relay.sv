module gfbc_block_relay #(
    parameter type data_t = logic,
    parameter int unsigned Copies = 2,
    parameter int unsigned SliceWidth = 48
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  load_i,
    input  data_t data_i,
    output data_t data_o[Copies]
);

  localparam int unsigned Width = $bits(data_t);
  localparam int unsigned Slices = (Width + SliceWidth - 1) / SliceWidth;
  localparam int unsigned Strobes = 2 * Copies - 3;

  typedef logic [Width-1:0] bits_t;

  if (Copies < 2) begin : gen_bad_copies
    $error("gfbc_block_relay: at least two copies are needed");
  end

  logic [Slices-1:0][Strobes-1:0] strobe_q;
  // packed, so that synthesis keeps the copies in flops and never infers a memory
  bits_t [Copies-1:0] copy_q;

  // load strobes
  // every slice of the copies has its own strobe chain, kept by the keep attribute, so that no
  // strobe drives more than SliceWidth enables
  for (genvar slice = 0; slice < Slices; slice++) begin : gen_strobe
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        strobe_q[slice] <= '0;
      end else begin
        strobe_q[slice] <= Strobes'({strobe_q[slice], load_i});
      end
    end
  end

  // copies
  // copy 0 follows the input every clock and copy k loads 2 k - 1 clocks after the value, so with
  // loads at least two clocks apart copy k holds it 2 k and 2 k + 1 clocks after the load
  always_ff @(posedge clk_i) begin
    copy_q[0] <= bits_t'(data_i);
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned copy = 1; copy < Copies; copy++) begin
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        if (strobe_q[slice][2*copy-2]) begin
          for (int unsigned offset = 0; offset < SliceWidth; offset++) begin
            if (slice * SliceWidth + offset < Width) begin
              copy_q[copy][slice*SliceWidth+offset] <= copy_q[copy-1][slice*SliceWidth+offset];
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      data_o[copy] = data_t'(copy_q[copy]);
    end
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  LoadSpacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |=> !load_i);

  for (genvar slice = 1; slice < Slices; slice++) begin : gen_check
    StrobeCopiesAgree :
    assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_q[slice] == strobe_q[0]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
