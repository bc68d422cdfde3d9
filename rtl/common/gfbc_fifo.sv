module gfbc_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        push_i,
    input  data_t                       data_i,
    output logic                        full_o,
    input  logic                        pop_i,
    output data_t                       data_o,
    output logic                        empty_o,
    output logic  [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned StorageBitsMax = 4096;
  localparam int unsigned DataWidth = $bits(data_t);

  // copies of the entry selects, one for every slice of the word
  localparam int unsigned SliceWidthMax = 48;
  localparam int unsigned Slices = (DataWidth + SliceWidthMax - 1) / SliceWidthMax;
  localparam int unsigned SliceWidth = (DataWidth + Slices - 1) / Slices;

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [Depth-1:0] entry_t;
  typedef logic [DataWidth-1:0] bits_t;

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : gen_bad_depth
    $error("gfbc_fifo: Depth must be a power of two of at least 2");
  end
  if (Depth * DataWidth > StorageBitsMax) begin : gen_too_large
    $error("gfbc_fifo: %0d x %0d bits exceeds the flop array limit", Depth, DataWidth);
  end

  bits_t    [ Depth-1:0] storage_q;
  pointer_t              write_pointer_q;
  pointer_t              read_pointer_q;
  count_t                count_q;
  entry_t   [Slices-1:0] write_select_q;
  entry_t   [Slices-1:0] read_select_q;
  logic     [Slices-1:0] empty_q;

  pointer_t              write_pointer_d;
  pointer_t              read_pointer_d;
  count_t                count_d;
  entry_t                write_select_d;
  entry_t                read_select_d;
  bits_t                 data_in;
  bits_t                 data_out;

  // pointers and count
  always_comb begin
    write_pointer_d = write_pointer_q;
    read_pointer_d  = read_pointer_q;
    count_d         = count_q;
    if (push_i) begin
      write_pointer_d = write_pointer_q + pointer_t'(1);
    end
    if (pop_i) begin
      read_pointer_d = read_pointer_q + pointer_t'(1);
    end
    if (push_i && !pop_i) begin
      count_d = count_q + count_t'(1);
    end else if (pop_i && !push_i) begin
      count_d = count_q - count_t'(1);
    end
  end

  always_comb begin
    write_select_d = '0;
    read_select_d = '0;
    write_select_d[write_pointer_d] = 1'b1;
    read_select_d[read_pointer_d] = count_d != '0;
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

  assign full_o  = count_q == count_t'(Depth);
  assign empty_o = count_q == '0;
  assign count_o = count_q;

  // storage and head, one slice at a time
  // the read select is zero while empty, which makes the head an and-or with no inverted select
  assign data_in = data_i;

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
    localparam int unsigned Low = slice * SliceWidth;
    localparam int unsigned Width = slice == Slices - 1 ? DataWidth - Low : SliceWidth;

    logic [Width-1:0] head;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_select_q[slice] <= entry_t'(1);
        read_select_q[slice]  <= '0;
        empty_q[slice]        <= 1'b1;
      end else begin
        write_select_q[slice] <= write_select_d;
        read_select_q[slice]  <= read_select_d;
        empty_q[slice]        <= count_d == '0;
      end
    end

    for (genvar entry = 0; entry < Depth; entry++) begin : gen_entry
      always_ff @(posedge clk_i) begin
        if (push_i && write_select_q[slice][entry]) begin
          storage_q[entry][Low+:Width] <= data_in[Low+:Width];
        end
      end
    end

    // an empty fifo shows the word being pushed, so a push and a pop in one clock pass it through
    always_comb begin
      head = data_in[Low+:Width] & {Width{empty_q[slice]}};
      for (int entry = 0; entry < Depth; entry++) begin
        head = head | (storage_q[entry][Low+:Width] & {Width{read_select_q[slice][entry]}});
      end
    end

    assign data_out[Low+:Width] = head;
  end

  assign data_o = data_t'(data_out);

  // assertions
`ifndef SYNTHESIS
  entry_t write_entry;
  entry_t read_entry;

  assign write_entry = entry_t'(1) << write_pointer_q;
  assign read_entry  = empty_o ? '0 : entry_t'(1) << read_pointer_q;

  // disable iff samples rst_ni, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  NoPushWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);

  NoPopWhenEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o || push_i);

  CountInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth));

  PointersMatchCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_pointer_q - read_pointer_q == pointer_t'(count_q));

  FullPointersMeet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_pointer_q == read_pointer_q |-> empty_o || full_o);

  SelectCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_select_q == {Slices{write_entry}} && read_select_q == {Slices{read_entry}} &&
      empty_q == {Slices{empty_o}});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
