module formal_arbiter_write_bound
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
  localparam int unsigned ClockWidth = $clog2(Depth + 2);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [ClockWidth-1:0] clocks_t;

  gfbc_mem_req_t mem_req;
  logic          write_accepted;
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
      .write_accepted_o(write_accepted),
      .pending_o       (pending)
  );

  // one arbitrary word, fixed for the whole trace
  // a register that only holds its value starts anywhere, so the token is a
  // free constant for the solver and a random one in simulation.
  typedef logic [3:0] token_t;

  token_t token;

  always_ff @(posedge clk_i) begin
    token <= token;
  end

  token_t arriving;
  token_t leaving;
  logic   arrive;
  logic   presented;
  logic   leave;

  assign arriving  = {stimulus_i.write_address, stimulus_i.write_data};
  assign leaving   = {mem_req.addr[1:0], mem_req.wdata[1:0]};
  assign arrive    = write_accepted && (arriving == token);
  assign presented = mem_req.valid && mem_req.write && (leaving == token);
  assign leave     = presented && stimulus_i.ready;

  // Requests ahead of the word are the words accepted and not yet taken at
  // the start of its clock, plus a presented read, which goes first. Each
  // clock with ready high takes one of them.
  clocks_t ahead;
  logic    taken;

  assign ahead = clocks_t'(pending) + clocks_t'(mem_req.valid && !mem_req.write);
  assign taken = mem_req.valid && stimulus_i.ready;

  logic    seen_q;
  logic    inside_q;
  clocks_t bound_q;
  clocks_t ahead_q;
  clocks_t ready_clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q         <= 1'b0;
      inside_q       <= 1'b0;
      bound_q        <= '0;
      ahead_q        <= '0;
      ready_clocks_q <= '0;
    end else if (arrive) begin
      seen_q         <= 1'b1;
      inside_q       <= 1'b1;
      bound_q        <= ahead;
      ahead_q        <= ahead - clocks_t'(taken && ahead != '0);
      ready_clocks_q <= clocks_t'(stimulus_i.ready);
    end else if (inside_q) begin
      if (leave) begin
        inside_q <= 1'b0;
      end
      if (taken && ahead_q != '0) begin
        ahead_q <= ahead_q - clocks_t'(1);
      end
      if (stimulus_i.ready && ready_clocks_q != clocks_t'(Depth + 1)) begin
        ready_clocks_q <= ready_clocks_q + clocks_t'(1);
      end
    end
  end

  logic due;
  logic waiting;

  assign due     = inside_q && ready_clocks_q >= bound_q;
  assign waiting = inside_q && ahead_q != '0;

`ifdef FORMAL

  // the token is accepted at most once
  always_comb begin
    if (seen_q) assume (!(stimulus_i.write_valid && arriving == token));
  end

  // presented once the requests ahead have been taken, and never more than Depth of them
  always_comb begin
    if (rst_ni) begin
      if (due) assert (presented);
      if (inside_q) assert (bound_q <= clocks_t'(Depth));
      if (inside_q && ahead_q == '0) assert (presented);
      if (waiting) assert (!presented && ahead_q + ready_clocks_q == bound_q);
    end
  end

  // triggers, the last one showing that no smaller bound holds
  always_comb begin
    if (rst_ni) begin
      cover (due && bound_q == clocks_t'(Depth));
      cover (arrive && mem_req.valid && !mem_req.write && pending != '0);
      cover (inside_q && bound_q == clocks_t'(Depth) && ready_clocks_q == clocks_t'(Depth - 1)
             && !presented);
    end
  end

`else

  // presented once the requests ahead have been taken, and never more than Depth of them
  assert property (@(posedge clk_i) disable iff (!rst_ni) due |-> presented);
  assert property (@(posedge clk_i) disable iff (!rst_ni) inside_q |-> bound_q <= clocks_t'(Depth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) inside_q && ahead_q == '0 |-> presented);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting |-> !presented && ahead_q + ready_clocks_q == bound_q);

`endif

endmodule
