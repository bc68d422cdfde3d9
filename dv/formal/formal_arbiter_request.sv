module formal_arbiter_request
  import gfbc_pkg::*;
  import formal_arbiter_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic      clk_i,
    input logic      rst_ni,
    input stimulus_t stimulus_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [CountWidth-1:0] count_t;

  gfbc_mem_req_t mem_req;
  count_t        pending;

  formal_arbiter_env #(
      .Depth(Depth)
  ) u_env (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stimulus_i      (stimulus_i),
      .overrun_o       (),
      .fetch_ready_o   (),
      .data_valid_o    (),
      .data_o          (),
      .mem_req_o       (mem_req),
      .write_taken_o   (),
      .read_taken_o    (),
      .write_accepted_o(),
      .pending_o       (pending)
  );

  // request of the clock before
  logic          held_q;
  gfbc_mem_req_t request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= 1'b0;
      request_q <= '0;
    end else begin
      held_q    <= mem_req.valid && !stimulus_i.ready;
      request_q <= mem_req;
    end
  end

`ifdef FORMAL

  // request held until taken, reads behind writes, withdrawn in reset
  always_comb begin
    if (rst_ni && held_q) assert (mem_req == request_q);
    if (rst_ni && mem_req.valid && !mem_req.write && !held_q) assert (pending == '0);
    if (rst_ni && pending != '0) assert (mem_req.valid);
    if (!rst_ni) assert (!mem_req.valid);
    if (rst_ni) assert (pending <= count_t'(Depth));
  end

  // triggers
  always_comb begin
    if (rst_ni) begin
      cover (held_q && mem_req.valid && !mem_req.write && pending != '0);
      cover (mem_req.valid && !mem_req.write && !held_q);
      cover (pending == count_t'(Depth));
    end
  end

`else

  // request held until taken, reads behind writes, withdrawn in reset
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req.valid && !stimulus_i.ready |=> mem_req == $past(
      mem_req
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req.valid && !mem_req.write && !held_q |-> pending == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending != '0 |-> mem_req.valid);
  assert property (@(posedge clk_i) !rst_ni |-> !mem_req.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending <= count_t'(Depth));

`endif

endmodule
