module formal_rp_fetch_order
  import gfbc_reproject_pkg::*;
#(
    parameter int unsigned Requests = 20
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic       [   Requests-1:0] request_i,
    input bank_addr_t [   Requests-1:0] addr_i,
    input logic                         forced_i,
    input logic       [WindowWords-1:0] pop_next_i,
    input logic                         low_parity_next_i
);

  localparam int unsigned Parities = WindowWords;
  localparam int unsigned SequenceWidth = 3;
  localparam int unsigned CountWidth = $clog2(ReadQueueDepth + 1) + 1;

  typedef logic [SequenceWidth-1:0] sequence_t;
  typedef logic [CountWidth-1:0] count_t;

  logic [Requests-1:0] grant;
  logic issue;
  ring_read_t read;
  ring_data_t data;
  word_t [Parities-1:0] head;

  // pops as the channel announces them a clock ahead, with the parity of the low word
  logic [Parities-1:0] pop_q;
  logic low_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q <= '0;
      low_parity_q <= 1'b0;
    end else begin
      pop_q <= pop_next_i;
      low_parity_q <= low_parity_next_i;
    end
  end

  gfbc_reproject_fetch_bank #(
      .Requests(Requests)
  ) u_bank (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .request_i        (request_i),
      .addr_i           (addr_i),
      .grant_o          (grant),
      .issue_o          (issue),
      .read_o           (read),
      .data_i           (data),
      .forced_i         (forced_i),
      .pop_i            (pop_q),
      .pop_next_i       (pop_next_i),
      .low_parity_next_i(low_parity_next_i),
      .head_o           (head)
  );

  // requests of the clock before, which the grant of this clock indexes
  logic [Requests-1:0] request_q;
  bank_addr_t [Requests-1:0] addr_q;
  bank_addr_t granted_addr;

  always_ff @(posedge clk_i) begin
    request_q <= request_i;
    addr_q <= addr_i;
  end

  always_comb begin
    granted_addr = '0;
    for (int index = 0; index < Requests; index++) begin
      if (grant[index]) granted_addr = granted_addr | addr_q[index];
    end
  end

  // each read is numbered in issue order, and the ring returns the number
  sequence_t issued_q;
  sequence_t popped_q;
  logic ring_valid_q;
  sequence_t ring_number_q;
  sequence_t [Parities-1:0] head_number;
  sequence_t [Parities-1:0] expected_number;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      popped_q <= '0;
      ring_valid_q <= 1'b0;
    end else begin
      ring_valid_q <= issue;
      if (issue) issued_q <= issued_q + 1'b1;
      popped_q <= popped_q + sequence_t'(pop_q[0]) + sequence_t'(pop_q[1]);
    end
  end

  always_ff @(posedge clk_i) ring_number_q <= issued_q;

  // the low word of an update leaves first, so the high word of a double pop is the second oldest
  always_comb begin
    data = '0;
    data.valid = ring_valid_q;
    data.data[SequenceWidth-1:0] = ring_number_q;
    for (int parity = 0; parity < Parities; parity++) begin
      head_number[parity] = head[parity][SequenceWidth-1:0];
      expected_number[parity] = popped_q +
          sequence_t'(1'(parity) != low_parity_q && pop_q[1'(parity)^1'b1]);
    end
  end

  // words there for the pops of the next clock
  count_t available_next;
  logic   pop_next_legal;

  assign available_next = count_t'(u_bank.count_d) + count_t'(data.valid);
  assign pop_next_legal = count_t'(pop_next_i[0]) + count_t'(pop_next_i[1]) <= available_next;

  logic grant_legal;
  logic read_legal;
  logic [Parities-1:0] pop_in_order;

  assign grant_legal = (grant & (grant - 1'b1)) == '0 && (grant & ~request_q) == '0;
  assign read_legal = read.valid == issue && (!issue || (grant != '0 && !forced_i &&
      read.addr == granted_addr));

  for (genvar parity = 0; parity < Parities; parity++) begin : gen_parity
    assign pop_in_order[parity] = !pop_q[parity] || head_number[parity] == expected_number[parity];
  end

`ifdef FORMAL

  // environment
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (rst_ni ? pop_next_legal : pop_next_i == '0);
  end

  // reads go out as granted and their words come back in issue order
  always_comb begin
    if (started_q && rst_ni) begin
      assert (grant_legal);
      assert (read_legal);
      assert (pop_in_order[0]);
      assert (pop_in_order[1]);
    end
  end

  // triggers
  always_comb begin
    if (started_q && rst_ni) begin
      cover (pop_q[0] && popped_q == sequence_t'(5));
      cover (pop_q == '1 && u_bank.outstanding_q == 3'd4 && forced_i);
      cover (pop_q == '1 && !low_parity_q && u_bank.count_q == 3'd3);
    end
  end

`else

  // reads go out as granted and their words come back in issue order
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_legal);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read.valid |-> !forced_i && grant != '0 && read.addr == granted_addr);
  assert property (@(posedge clk_i) disable iff (!rst_ni) read.valid == issue);
  for (genvar parity = 0; parity < Parities; parity++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_q[parity] |-> head_number[parity] == expected_number[parity]);
  end

  // triggers
  cover property (@(posedge clk_i) disable iff (!rst_ni) pop_q[0] && popped_q == 3'd5);
  cover property (@(posedge clk_i) disable iff (!rst_ni) pop_q == '1 && !low_parity_q);

`endif

endmodule
