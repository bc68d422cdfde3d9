module formal_fifo_order #(
    parameter int unsigned Depth = 4,
    parameter int unsigned DataWidth = 8
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 push_i,
    input logic [DataWidth-1:0] data_i,
    input logic                 pop_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CountWidth-1:0] count_t;

  data_t  data_out;
  logic   full;
  logic   empty;
  count_t count;

  gfbc_fifo #(
      .data_t(data_t),
      .Depth (Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (data_out),
      .empty_o(empty),
      .count_o(count)
  );

  // two arbitrary words, fixed for the whole trace
  // a register that only holds its value starts anywhere, so each token is a
  // free constant for the solver and a random one in simulation.
  data_t token_first;
  data_t token_second;

  always_ff @(posedge clk_i) begin
    token_first  <= token_first;
    token_second <= token_second;
  end

  // occupancy expected from the handshakes
  count_t occupancy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) occupancy_q <= '0;
    else occupancy_q <= occupancy_q + count_t'(push_i) - count_t'(pop_i);
  end

  // token trackers
  logic   first_pushed_q;
  logic   first_inside_q;
  count_t first_ahead_q;
  logic   second_pushed_q;
  logic   second_inside_q;
  count_t second_ahead_q;
  logic   first_popped_q;

  logic   push_first;
  logic   push_second;
  logic   pop_first;
  logic   pop_second;

  assign push_first  = push_i && (data_i == token_first);
  assign push_second = push_i && (data_i == token_second);
  assign pop_first   = pop_i && (data_out == token_first);
  assign pop_second  = pop_i && (data_out == token_second);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pushed_q  <= 1'b0;
      first_inside_q  <= 1'b0;
      first_ahead_q   <= '0;
      second_pushed_q <= 1'b0;
      second_inside_q <= 1'b0;
      second_ahead_q  <= '0;
      first_popped_q  <= 1'b0;
    end else begin
      if (push_first) begin
        first_pushed_q <= 1'b1;
        first_inside_q <= 1'b1;
        first_ahead_q  <= occupancy_q - count_t'(pop_i);
      end else if (pop_i && first_inside_q) begin
        if (first_ahead_q == '0) begin
          first_inside_q <= 1'b0;
          first_popped_q <= 1'b1;
        end else begin
          first_ahead_q <= first_ahead_q - 1'b1;
        end
      end

      if (push_second) begin
        second_pushed_q <= 1'b1;
        second_inside_q <= 1'b1;
        second_ahead_q  <= occupancy_q - count_t'(pop_i);
      end else if (pop_i && second_inside_q) begin
        if (second_ahead_q == '0) second_inside_q <= 1'b0;
        else second_ahead_q <= second_ahead_q - 1'b1;
      end
    end
  end

`ifdef FORMAL

  // environment
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (token_first != token_second);
    if (push_i) assume (!full);
    if (pop_i) assume (!empty);
    if (first_pushed_q) assume (!push_first);
    if (second_pushed_q) assume (!push_second);
    if (push_second) assume (first_pushed_q);
  end

  // flags and count
  always_comb begin
    if (rst_ni) begin
      assert (count == occupancy_q);
      assert (empty == (occupancy_q == '0));
      assert (full == (occupancy_q == count_t'(Depth)));
    end
  end

  // each token leaves exactly after the words ahead of it
  always_comb begin
    if (rst_ni) begin
      if (pop_i && first_inside_q && first_ahead_q == '0) assert (data_out == token_first);
      if (pop_first) assert (first_inside_q && first_ahead_q == '0);
      if (pop_i && second_inside_q && second_ahead_q == '0) assert (data_out == token_second);
      if (pop_second) assert (second_inside_q && second_ahead_q == '0);
      if (pop_second) assert (first_popped_q || !first_pushed_q);
    end
  end

  // triggers
  always_comb begin
    if (rst_ni) begin
      cover (pop_second && first_popped_q);
      cover (full && pop_i);
    end
  end

`else

  // environment
  assume property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full);
  assume property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty);

  // flags and count
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == occupancy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty == (occupancy_q == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) full == (occupancy_q == count_t'(Depth)));

  // each token leaves exactly after the words ahead of it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i && first_inside_q && first_ahead_q == '0 |-> data_out == token_first);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_first |-> first_inside_q && first_ahead_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i && second_inside_q && second_ahead_q == '0 |-> data_out == token_second);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_second |-> second_inside_q && second_ahead_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_second |-> first_popped_q || !first_pushed_q);

`endif

endmodule
