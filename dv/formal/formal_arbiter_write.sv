module formal_arbiter_write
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

  logic          overrun;
  gfbc_mem_req_t mem_req;
  logic          write_taken;
  logic          write_accepted;
  count_t        pending;

  formal_arbiter_env #(
      .Depth(Depth)
  ) u_env (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stimulus_i      (stimulus_i),
      .overrun_o       (overrun),
      .fetch_ready_o   (),
      .data_valid_o    (),
      .data_o          (),
      .mem_req_o       (mem_req),
      .write_taken_o   (write_taken),
      .read_taken_o    (),
      .write_accepted_o(write_accepted),
      .pending_o       (pending)
  );

  // word dropped in the clock before
  logic write_dropped;
  logic dropped_q;

  assign write_dropped = stimulus_i.write_valid && (pending == count_t'(Depth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dropped_q <= 1'b0;
    else dropped_q <= write_dropped;
  end

  // two arbitrary words, fixed for the whole trace
  // a register that only holds its value starts anywhere, so each token is a
  // free constant for the solver and a random one in simulation.
  typedef logic [3:0] token_t;

  token_t token_first;
  token_t token_second;

  always_ff @(posedge clk_i) begin
    token_first  <= token_first;
    token_second <= token_second;
  end

  token_t arriving;
  token_t leaving;
  logic   arrive_first;
  logic   arrive_second;
  logic   leave_first;
  logic   leave_second;

  assign arriving      = {stimulus_i.write_address, stimulus_i.write_data};
  assign leaving       = {mem_req.addr[1:0], mem_req.wdata[1:0]};
  assign arrive_first  = write_accepted && (arriving == token_first);
  assign arrive_second = write_accepted && (arriving == token_second);
  assign leave_first   = write_taken && (leaving == token_first);
  assign leave_second  = write_taken && (leaving == token_second);

  // a read presented in the clock of arrival is taken ahead of every queued
  // word, so it adds one clock to the bound when words are queued.
  count_t waiting;

  assign waiting = pending + count_t'(mem_req.valid && !mem_req.write);

  // token trackers
  logic   first_seen_q;
  logic   first_inside_q;
  logic   first_left_q;
  count_t first_ahead_q;
  count_t first_bound_q;
  count_t first_wait_q;
  logic   first_ready_q;
  logic   second_seen_q;
  logic   second_inside_q;
  count_t second_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_seen_q    <= 1'b0;
      first_inside_q  <= 1'b0;
      first_left_q    <= 1'b0;
      first_ahead_q   <= '0;
      first_bound_q   <= '0;
      first_wait_q    <= '0;
      first_ready_q   <= 1'b0;
      second_seen_q   <= 1'b0;
      second_inside_q <= 1'b0;
      second_ahead_q  <= '0;
    end else begin
      if (arrive_first) begin
        first_seen_q   <= 1'b1;
        first_inside_q <= 1'b1;
        first_ahead_q  <= pending - count_t'(write_taken);
        first_bound_q  <= (waiting == '0) ? count_t'(1) : waiting;
        first_wait_q   <= count_t'(1);
        first_ready_q  <= stimulus_i.ready;
      end else if (first_inside_q) begin
        if (first_wait_q <= count_t'(Depth)) first_wait_q <= first_wait_q + 1'b1;
        first_ready_q <= first_ready_q && stimulus_i.ready;
        if (write_taken) begin
          if (first_ahead_q == '0) begin
            first_inside_q <= 1'b0;
            first_left_q   <= 1'b1;
          end else begin
            first_ahead_q <= first_ahead_q - 1'b1;
          end
        end
      end

      if (arrive_second) begin
        second_seen_q   <= 1'b1;
        second_inside_q <= 1'b1;
        second_ahead_q  <= pending - count_t'(write_taken);
      end else if (second_inside_q && write_taken) begin
        if (second_ahead_q == '0) second_inside_q <= 1'b0;
        else second_ahead_q <= second_ahead_q - 1'b1;
      end
    end
  end

  logic first_due;

  assign first_due = first_inside_q && first_ready_q && stimulus_i.ready
      && (first_wait_q >= first_bound_q);

`ifdef FORMAL

  // two distinct tokens, each sent once, the first before the second
  always_comb begin
    assume (token_first != token_second);
    if (first_seen_q) assume (!(stimulus_i.write_valid && arriving == token_first));
    if (second_seen_q) assume (!(stimulus_i.write_valid && arriving == token_second));
    if (stimulus_i.write_valid && arriving == token_second) assume (first_seen_q);
  end

  // order, nothing lost or duplicated, exact overruns
  always_comb begin
    if (rst_ni) begin
      if (write_taken) assert (pending != '0);
      if (write_taken && first_inside_q && first_ahead_q == '0) assert (leaving == token_first);
      if (leave_first) assert (first_inside_q && first_ahead_q == '0);
      if (write_taken && second_inside_q && second_ahead_q == '0) assert (leaving == token_second);
      if (leave_second) assert (second_inside_q && second_ahead_q == '0);
      if (leave_second) assert (first_left_q);
      assert (overrun == dropped_q);
    end
  end

  // a queued word is taken within max(1, P + R) clocks of ready
  always_comb begin
    if (rst_ni && first_due) assert (write_taken && first_ahead_q == '0);
  end

  // triggers
  always_comb begin
    if (rst_ni) begin
      cover (leave_second && second_ahead_q == '0);
      cover (overrun && write_taken);
      cover (first_due && first_bound_q > count_t'(1));
    end
  end

`else

  // order, nothing lost or duplicated, exact overruns
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_taken |-> pending != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_taken && first_inside_q && first_ahead_q == '0 |-> leaving == token_first);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leave_first |-> first_inside_q && first_ahead_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_taken && second_inside_q && second_ahead_q == '0 |-> leaving == token_second);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leave_second |-> second_inside_q && second_ahead_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_second |-> first_left_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) overrun == dropped_q);

  // a queued word is taken within max(1, P + R) clocks of ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_due |-> write_taken && first_ahead_q == '0);

`endif

endmodule
