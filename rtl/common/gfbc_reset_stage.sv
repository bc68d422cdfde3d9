module gfbc_reset_stage (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // release waits one edge to launch the reset tree from a flop with a whole period for
  // recovery and removal, and the keep attribute stops synthesis from merging the identical
  // stages of the units into one tree
  logic released_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  assign rst_no = released_q;

  // assertions
`ifndef SYNTHESIS
  ClearedWithInput :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);

  ReleasedOneEdgeLate :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !rst_no ##1 (rst_no || !rst_ni));
`endif

endmodule
