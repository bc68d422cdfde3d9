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

    // read of this clock, one-hot over the requests
    output logic [Requests-1:0] grant_o,
    output logic                issue_o,

    // ring port of the bank
    output ring_read_t read_o,
    input  ring_data_t data_i,
    input  logic       forced_i,

    // queue heads per word parity, taken at the slot update, with the pops of the next clock and
    // the parity of their low word
    input  logic  [WindowWords-1:0] pop_i,
    input  logic  [WindowWords-1:0] pop_next_i,
    input  logic                    low_parity_next_i,
    output word_t [WindowWords-1:0] head_o
);

  localparam int unsigned Parities = WindowWords;
  localparam int unsigned OutstandingWidth = $clog2(ReadQueueDepth + 1);
  localparam int unsigned PointerWidth = $clog2(ReadQueueDepth);

  // copies of the entry selects, one for every slice of the word
  localparam int unsigned SliceWidthMax = 48;
  localparam int unsigned Slices = (WordWidth + SliceWidthMax - 1) / SliceWidthMax;
  localparam int unsigned SliceWidth = (WordWidth + Slices - 1) / Slices;

  typedef logic [Requests-1:0] request_t;
  typedef logic [OutstandingWidth-1:0] outstanding_t;
  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [ReadQueueDepth-1:0] entry_t;

  if (ReadQueueDepth < 2 || (ReadQueueDepth & (ReadQueueDepth - 1)) != 0) begin : gen_bad_depth
    $error("gfbc_reproject_fetch_bank: ReadQueueDepth must be a power of two of at least 2");
  end

  request_t first;
  request_t second;
  request_t pick_q;
  logic pick_last;
  logic pick_second;
  bank_addr_t first_addr;
  bank_addr_t second_addr;
  bank_addr_t addr_q;
  logic room;
  logic issue;
  logic issue_q;
  outstanding_t outstanding_q;

  // registered read data
  logic data_valid_q;
  word_t data_q;

  // read queue
  word_t [ReadQueueDepth-1:0] storage_q;
  pointer_t write_pointer_q;
  pointer_t read_pointer_q;
  outstanding_t count_q;
  pointer_t write_pointer_d;
  pointer_t read_pointer_d;
  outstanding_t count_d;
  entry_t write_select_d;
  entry_t [Parities-1:0] head_select_d;
  logic [Parities-1:0] head_bypass_d;
  entry_t [Slices-1:0] write_select_q;
  entry_t [Slices-1:0][Parities-1:0] head_select_q;
  logic [Slices-1:0][Parities-1:0] head_bypass_q;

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
    for (int index = 0; index < Requests; index++) begin
      if (first[index]) begin
        first_addr = first_addr | addr_i[index];
      end
      if (second[index]) begin
        second_addr = second_addr | addr_i[index];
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
      issue_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      pick_q <= pick_second ? second : first;
      issue_q <= issue;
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
  // the queue in the clock of its slot update and passes through to its slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= data_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_i.data;
  end

  // read queue
  // Both word parities share one queue of ReadQueueDepth words, because the outstanding count
  // never lets more reads wait. Words leave in the order they were read, the low word of an
  // update first, so a slot update takes the oldest word, or the two oldest, and the head of each
  // parity is selected a clock ahead from the pops of the next clock.
  always_comb begin
    logic [Parities-1:0] offset;

    write_pointer_d = write_pointer_q + pointer_t'(data_valid_q);
    read_pointer_d = read_pointer_q + pointer_t'(pop_i[0]) + pointer_t'(pop_i[1]);
    count_d = count_q + outstanding_t'(data_valid_q) - outstanding_t'(pop_i[0]) -
        outstanding_t'(pop_i[1]);

    write_select_d = '0;
    write_select_d[write_pointer_d] = 1'b1;
    for (int word_parity = 0; word_parity < Parities; word_parity++) begin
      offset[word_parity] = 1'(word_parity) != low_parity_next_i &&
          pop_next_i[1'(word_parity)^1'b1];
      head_select_d[word_parity] = '0;
      head_select_d[word_parity][read_pointer_d+pointer_t'(offset[word_parity])] =
          count_d > outstanding_t'(offset[word_parity]);
      head_bypass_d[word_parity] = count_d <= outstanding_t'(offset[word_parity]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      write_pointer_q <= write_pointer_d;
      read_pointer_q  <= read_pointer_d;
      count_q         <= count_d;
    end
  end

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
    localparam int unsigned Low = slice * SliceWidth;
    localparam int unsigned Width = slice == Slices - 1 ? WordWidth - Low : SliceWidth;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_select_q[slice] <= entry_t'(1);
        head_select_q[slice]  <= '0;
        head_bypass_q[slice]  <= '1;
      end else begin
        write_select_q[slice] <= write_select_d;
        head_select_q[slice]  <= head_select_d;
        head_bypass_q[slice]  <= head_bypass_d;
      end
    end

    for (genvar entry = 0; entry < ReadQueueDepth; entry++) begin : gen_entry
      always_ff @(posedge clk_i) begin
        if (data_valid_q && write_select_q[slice][entry]) begin
          storage_q[entry][Low+:Width] <= data_q[Low+:Width];
        end
      end
    end

    // a word still in the data register is shown as it is pushed
    always_comb begin
      for (int word_parity = 0; word_parity < Parities; word_parity++) begin
        head_o[word_parity][Low+:Width] =
            data_q[Low+:Width] & {Width{head_bypass_q[slice][word_parity]}};
        for (int entry = 0; entry < ReadQueueDepth; entry++) begin
          head_o[word_parity][Low+:Width] = head_o[word_parity][Low+:Width] |
              (storage_q[entry][Low+:Width] & {Width{head_select_q[slice][word_parity][entry]}});
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  ReadDataOnlyForIssuedRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_i.valid == issue_q);

  AppliedReadHasData :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(pop_i[0]) + 32'(pop_i[1]) <= 32'(count_q) + 32'(data_valid_q));

  QueueNeverOverflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) + 32'(data_valid_q) <= ReadQueueDepth + 32'(pop_i[0]) + 32'(pop_i[1]));

  QueueWithinOutstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= outstanding_q);

  PopsAsAnnounced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> pop_i == $past(pop_next_i));

  for (genvar word_parity = 0; word_parity < Parities; word_parity++) begin : gen_parity_checks
    PoppedHeadHasSource :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i[word_parity] |-> head_select_q[0][word_parity] != '0 ||
        (head_bypass_q[0][word_parity] && data_valid_q));
  end

  SelectCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_select_q == {Slices{write_select_q[0]}} &&
      head_select_q == {Slices{head_select_q[0]}} && head_bypass_q == {Slices{head_bypass_q[0]}});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
