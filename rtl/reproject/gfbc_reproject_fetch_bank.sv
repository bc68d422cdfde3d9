module gfbc_reproject_fetch_bank
  import gfbc_reproject_pkg::*;
#(
    parameter int unsigned Requests = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // update words still to be read, oldest at the highest index
    input logic       [Requests-1:0] request_i,
    input bank_addr_t [Requests-1:0] addr_i,
    input logic       [Requests-1:0] parity_i,

    // read of this clock, one-hot over the requests
    output logic [Requests-1:0] grant_o,
    output logic                issue_o,

    // ring port of the bank
    output ring_read_t read_o,
    input  ring_data_t data_i,
    input  logic       forced_i,

    // queue heads per word parity, taken at the slot update
    input  logic  [WindowWords-1:0] pop_i,
    output word_t [WindowWords-1:0] head_o
);

  localparam int unsigned Parities = WindowWords;
  localparam int unsigned OutstandingWidth = $clog2(ReadQueueDepth + 1);

  typedef logic [Requests-1:0] request_t;
  typedef logic [OutstandingWidth-1:0] outstanding_t;

  request_t first;
  request_t second;
  request_t pick_q;
  logic pick_last;
  logic pick_second;
  bank_addr_t first_addr;
  bank_addr_t second_addr;
  bank_addr_t addr_q;
  logic first_parity;
  logic second_parity;
  logic parity_q;
  logic room;
  logic issue;
  logic issue_q;
  logic issue_parity_q;
  outstanding_t outstanding_q;

  // registered read data
  logic data_valid_q;
  logic data_parity_q;
  word_t data_q;
  logic [Parities-1:0] push;
  logic [Parities-1:0] empty;

  // oldest and second oldest request, from a suffix tree of at least one and at least two
  always_comb begin
    request_t any_one;
    request_t any_two;
    request_t older_one;
    request_t older_two;

    any_one = request_i;
    any_two = '0;
    for (int span = 1; span < Requests; span = span * 2) begin
      for (int index = 0; index + span < Requests; index++) begin
        any_two[index] = any_two[index] || any_two[index+span] ||
            (any_one[index] && any_one[index+span]);
        any_one[index] = any_one[index] || any_one[index+span];
      end
    end
    older_one = any_one >> 1;
    older_two = any_two >> 1;
    first = request_i & ~older_one;
    second = request_i & older_one & ~older_two;

    first_addr = '0;
    second_addr = '0;
    first_parity = 1'b0;
    second_parity = 1'b0;
    for (int index = 0; index < Requests; index++) begin
      if (first[index]) begin
        first_addr   = first_addr | addr_i[index];
        first_parity = first_parity | parity_i[index];
      end
      if (second[index]) begin
        second_addr   = second_addr | addr_i[index];
        second_parity = second_parity | parity_i[index];
      end
    end
  end

  // the read of each clock is picked in the clock before, and a read picked in the last request
  // leaves the requests after it goes out
  assign pick_last   = pick_q[Requests-1] || pick_q[Requests-2];
  assign pick_second = issue && !pick_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
      parity_q <= 1'b0;
      issue_q <= 1'b0;
      issue_parity_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      pick_q <= pick_second ? second : first;
      parity_q <= pick_second ? second_parity : first_parity;
      issue_q <= issue;
      issue_parity_q <= parity_q;
      outstanding_q <= outstanding_q + outstanding_t'(issue) - outstanding_t'(pop_i[0]) -
          outstanding_t'(pop_i[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    addr_q <= pick_second ? second_addr : first_addr;
  end

  assign room  = outstanding_q < outstanding_t'(ReadQueueDepth);
  assign issue = |pick_q && room && !forced_i;

  always_comb begin
    read_o = '0;
    read_o.valid = issue;
    read_o.addr = addr_q;
  end

  assign grant_o = pick_q;
  assign issue_o = issue;

  // read data register
  // The macro output is registered before any mux. A read issued in the last issue clock reaches
  // the queue in the clock of its slot update and passes through the empty queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q  <= 1'b0;
      data_parity_q <= 1'b0;
    end else begin
      data_valid_q  <= data_i.valid;
      data_parity_q <= issue_parity_q;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_i.data;
  end

  // read data waits per word parity until the slot update
  for (genvar word_parity = 0; word_parity < Parities; word_parity++) begin : gen_queue
    // the queue cannot overflow while the issue counts outstanding reads, which is checked
    // inside the fifo
    /* verilator lint_off UNUSEDSIGNAL */
    logic full;
    logic [$clog2(ReadQueueDepth+1)-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign push[word_parity] = data_valid_q && data_parity_q == 1'(word_parity);

    gfbc_fifo #(
        .data_t(word_t),
        .Depth (ReadQueueDepth)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push[word_parity]),
        .data_i (data_q),
        .full_o (full),
        .pop_i  (pop_i[word_parity]),
        .data_o (head_o[word_parity]),
        .empty_o(empty[word_parity]),
        .count_o(count)
    );
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  ReadDataOnlyForIssuedRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_i.valid == issue_q);

  AppliedReadHasData :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_i & empty & ~push) == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
