module formal_arbiter_fetch_bound
  import gfbc_pkg::*;
  import formal_arbiter_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic      clk_i,
    input logic      rst_ni,
    input stimulus_t stimulus_i
);

  localparam int unsigned WordsWidth = $bits(stimulus_i.fetch_count);
  localparam int unsigned MaxWords = 2 ** WordsWidth - 1;
  localparam int unsigned ClockWidth = $clog2(Depth + 2 * MaxWords + 2);

  typedef logic [WordsWidth-1:0] words_t;
  typedef logic [ClockWidth-1:0] clocks_t;
  typedef logic [3:0] offset_t;

  logic          fetch_ready;
  gfbc_mem_req_t mem_req;

  formal_arbiter_env #(
      .Depth(Depth)
  ) u_env (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stimulus_i      (stimulus_i),
      .overrun_o       (),
      .fetch_ready_o   (fetch_ready),
      .data_valid_o    (),
      .data_o          (),
      .mem_req_o       (mem_req),
      .write_taken_o   (),
      .read_taken_o    (),
      .write_accepted_o(),
      .pending_o       ()
  );

  // first presentation of each read
  // the bank of a read is the top address bit, because every command base
  // carries its bank there.
  logic    fetch_accepted;
  logic    read_presented;
  logic    read_held_q;
  logic    read_first;
  logic    read_bank;
  offset_t read_offset;

  assign fetch_accepted = stimulus_i.fetch_valid && fetch_ready;
  assign read_presented = mem_req.valid && !mem_req.write;
  assign read_first     = read_presented && !read_held_q;
  assign read_bank      = mem_req.addr[MemAddrWidth-1];
  assign read_offset    = mem_req.addr[3:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_held_q <= 1'b0;
    else read_held_q <= read_presented && !stimulus_i.ready;
  end

  // Each bank's command is tracked with the reads first presented so far.
  // The bound restarts at the acceptance and at every word that arrives,
  // and counts the clocks with ready high from the clock after. It is the
  // FIFO depth plus the reads still due on both banks at the restart.
  logic    [RowBanks-1:0] active_q;
  offset_t [RowBanks-1:0] base_q;
  words_t  [RowBanks-1:0] count_q;
  words_t  [RowBanks-1:0] issued_q;
  clocks_t [RowBanks-1:0] bound_q;
  clocks_t [RowBanks-1:0] ready_clocks_q;
  clocks_t [RowBanks-1:0] remaining;

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      remaining[bank] = active_q[bank] ? clocks_t'(count_q[bank]) - clocks_t'(issued_q[bank]) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= '0;
      base_q         <= '0;
      count_q        <= '0;
      issued_q       <= '0;
      bound_q        <= '0;
      ready_clocks_q <= '0;
    end else begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        if (fetch_accepted && stimulus_i.fetch_bank == 1'(bank)) begin
          active_q[bank] <= stimulus_i.fetch_count != '0;
          base_q[bank] <= offset_t'(stimulus_i.fetch_base);
          count_q[bank] <= stimulus_i.fetch_count;
          issued_q[bank] <= '0;
          bound_q[bank] <= clocks_t'(Depth) + clocks_t'(stimulus_i.fetch_count) + remaining[1-bank];
          ready_clocks_q[bank] <= '0;
        end else begin
          if (stimulus_i.cancel[bank]) begin
            active_q[bank] <= 1'b0;
          end
          if (read_first && read_bank == 1'(bank)) begin
            issued_q[bank] <= issued_q[bank] + words_t'(1);
            if (issued_q[bank] + words_t'(1) == count_q[bank]) begin
              active_q[bank] <= 1'b0;
            end
          end
          if (stimulus_i.write_valid) begin
            bound_q[bank]        <= clocks_t'(Depth) + remaining[bank] + remaining[1-bank];
            ready_clocks_q[bank] <= '0;
          end else if (stimulus_i.ready && ready_clocks_q[bank] != '1) begin
            ready_clocks_q[bank] <= ready_clocks_q[bank] + clocks_t'(1);
          end
        end
      end
    end
  end

  logic [RowBanks-1:0] read_in_order;
  logic [RowBanks-1:0] overdue;
  logic [RowBanks-1:0] last_read;

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      read_in_order[bank] = active_q[bank] &&
          read_offset == base_q[bank] + offset_t'(issued_q[bank]);
      overdue[bank] = active_q[bank] && ready_clocks_q[bank] >= bound_q[bank];
      last_read[bank] = read_first && read_bank == 1'(bank) &&
          issued_q[bank] + words_t'(1) == count_q[bank];
    end
  end

`ifdef FORMAL

  // each read once, in order, and the last one within the bound
  always_comb begin
    if (rst_ni) begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        if (read_first && read_bank == 1'(bank)) assert (read_in_order[bank]);
        if (overdue[bank]) assert (last_read[bank]);
      end
    end
  end

  // triggers, the first one showing that the bound is reached exactly
  always_comb begin
    if (rst_ni) begin
      cover (last_read[1] && ready_clocks_q[1] == bound_q[1] &&
             bound_q[1] > clocks_t'(Depth) + clocks_t'(count_q[1]));
      cover (read_first && read_bank && issued_q[1] == words_t'(2) && active_q[0]);
      cover (last_read[0] && bound_q[0] > clocks_t'(Depth + 1));
    end
  end

`else

  // each read once, in order, and the last one within the bound
  for (genvar bank = 0; bank < RowBanks; bank++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_first && read_bank == 1'(bank) |-> read_in_order[bank]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) overdue[bank] |-> last_read[bank]);
  end

`endif

endmodule
