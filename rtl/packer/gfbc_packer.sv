module gfbc_packer
  import gfbc_pkg::*;
#(
    // the unit has no build option, the port list is common to every unit
    /* verilator lint_off UNUSEDPARAM */
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            palette_valid_i,
    input  palette_result_t palette_i,
    input  logic            predict_valid_i,
    input  predict_result_t predict_i,
    output logic            write_valid_o,
    output write_t          write_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Latency = 2;
  localparam int unsigned SliceWidth = 32;
  localparam int unsigned Slices = WordWidth / SliceWidth;

  // decision inputs
  logic                         decide_valid_q;
  palette_result_t              palette_q;
  predict_result_t              predict_q;
  logic                         palette_wins;
  logic            [Slices-1:0] palette_wins_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid_q <= 1'b0;
    end else begin
      decide_valid_q <= palette_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    palette_q <= palette_i;
    predict_q <= predict_i;
  end

  // mode decision
  // the errors are compared before the result registers, so that the word select of every slice
  // comes from a flop of its own, kept apart from the others by the keep attribute
  assign palette_wins = palette_i.error <= predict_i.error;

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_decision
    (* keep *)
    always_ff @(posedge clk_i) begin
      palette_wins_q[slice] <= palette_wins;
    end
  end

  // word packing
  palette_word_t palette_word;
  predict_word_t predict_word;
  word_t         palette_data;
  word_t         predict_data;
  write_t        write_d;

  always_comb begin
    palette_word.mode = ModePalette;
    palette_word.index = palette_q.index;
    palette_word.entry = palette_q.entry;

    predict_word.mode = ModePredict;
    predict_word.reserved = '0;
    predict_word.residual = predict_q.residual;
    predict_word.step = predict_q.step;
    predict_word.base = predict_q.base;

    palette_data = word_t'(palette_word);
    predict_data = word_t'(predict_word);

    write_d.addr = palette_q.addr;
    for (int slice = 0; slice < Slices; slice++) begin
      write_d.data[slice*SliceWidth+:SliceWidth] = palette_wins_q[slice] ?
          palette_data[slice*SliceWidth+:SliceWidth] : predict_data[slice*SliceWidth+:SliceWidth];
    end
  end

  // write out
  logic   write_valid_q;
  write_t write_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= decide_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    write_q <= write_d;
  end

  assign write_valid_o = write_valid_q;
  assign write_o = write_q;

`ifndef SYNTHESIS
  // assertions
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  ResultsPaired :
  assert property (@(posedge clk_i) disable iff (!rst_n) palette_valid_i == predict_valid_i);

  WriteLatency :
  assert property (@(posedge clk_i) disable iff (!rst_n) palette_valid_i |-> ##Latency write_valid_o);

  WriteOrigin :
  assert property (@(posedge clk_i) disable iff (!rst_n) write_valid_o |-> $past(
      palette_valid_i, Latency
  ));

  DecisionCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    decide_valid_q |-> palette_wins_q == {Slices{palette_q.error <= predict_q.error}});

  ModeFollowsErrors :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    write_valid_o |-> write_o.data[WordWidth-1-:ModeWidth] == $past(
      (palette_q.error <= predict_q.error) ? ModePalette : ModePredict
  ));

  WordFromWinner :
  assert property (@(posedge clk_i) disable iff (!rst_n) write_valid_o |-> write_o.data == $past(
      (palette_q.error <= predict_q.error) ? palette_data : predict_data
  ));

  WriteKnown :
  assert property (@(posedge clk_i) disable iff (!rst_n) write_valid_o |-> !$isunknown(write_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
