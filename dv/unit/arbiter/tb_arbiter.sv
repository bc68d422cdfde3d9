module tb_arbiter
  import gfbc_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 16
);

  localparam gfbc_cfg_t Cfg = '{
      pixels_per_clk: GfbcCfgDefault.pixels_per_clk,
      lloyd_iters: GfbcCfgDefault.lloyd_iters,
      max_width: GfbcCfgDefault.max_width,
      max_height: GfbcCfgDefault.max_height,
      write_fifo_depth: FIFO_DEPTH
  };

  // a small address range, so reads often see words written during the test
  localparam int unsigned Words = 64;
  localparam int unsigned MaxCount = 12;
  localparam int unsigned MaxErrors = 20;

  // clocks in which the unit stays in reset after rst_n rises
  localparam int unsigned ResetLag = 1;

  typedef enum int unsigned {
    ReadyAlways,
    ReadyOneInEight,
    ReadyRandom,
    ReadyStall,
    ReadyLow
  } ready_mode_e;

  typedef struct {
    write_t      write;
    longint      arrival;
    int unsigned bound;
  } queued_write_t;

  typedef struct {
    logic        bank;
    mem_addr_t   base;
    int unsigned count;
    int unsigned next;
  } command_t;

  typedef struct packed {
    logic                       valid;
    logic                       bank;
    logic [BlockCoordWidth-1:0] word;
    logic                       dropped;
    word_t                      data;
  } record_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n;
  logic power_on_n = 1'b1;
  logic started = 1'b0;
  logic test_reset_n = 1'b1;

  always #5 clk = !clk;

  // Checks start after the first clock edge of the power-on reset. A reset stage whose random
  // initial value is zero sees no falling edge of rst_n, so in simulation its unit is cleared
  // only at that edge, although the clear is a level in silicon.
  initial begin
    #1 power_on_n = 1'b0;
    #5 started = 1'b1;
    #25 power_on_n = 1'b1;
  end

  assign rst_n = power_on_n && test_reset_n;

  logic [ResetLag-1:0] reset_release = '0;
  logic                unit_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_release <= '0;
    else reset_release <= ResetLag'({reset_release, 1'b1});
  end

  assign unit_rst_n = reset_release[ResetLag-1];

  // design under test
  logic                write_valid = 1'b0;
  write_t              write = '0;
  logic                overrun;
  logic                fetch_valid = 1'b0;
  logic                fetch_ready;
  fetch_cmd_t          fetch = '0;
  logic          [1:0] cancel = '0;
  logic                data_valid;
  fetch_data_t         data;
  gfbc_mem_req_t       mem_req;
  gfbc_mem_rsp_t       mem_rsp;

  gfbc_arbiter #(
      .Cfg(Cfg)
  ) u_arbiter (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .write_valid_i(write_valid),
      .write_i      (write),
      .overrun_o    (overrun),
      .fetch_valid_i(fetch_valid),
      .fetch_ready_o(fetch_ready),
      .fetch_i      (fetch),
      .cancel_i     (cancel),
      .data_valid_o (data_valid),
      .data_o       (data),
      .mem_req_o    (mem_req),
      .mem_rsp_i    (mem_rsp)
  );

  // properties of the formal harnesses, run on this traffic as well
  logic          held_q;
  gfbc_mem_req_t request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      request_q <= '0;
    end else begin
      held_q    <= mem_req.valid && !mem_rsp.ready;
      request_q <= mem_req;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !started)
      mem_req.valid && !mem_rsp.ready |=> mem_req == $past(
      mem_req
  ));
  assert property (@(posedge clk) started && !unit_rst_n |-> !mem_req.valid);
  assert property (@(posedge clk) started && !unit_rst_n |-> !data_valid);

  // stimulus settings
  ready_mode_e       ready_mode = ReadyAlways;
  int unsigned       write_percent = 0;
  int unsigned       fetch_percent = 0;
  int unsigned       cancel_per_mille = 0;
  longint            write_burst_end = 0;
  command_t          fetch_plan               [    $];
  bit                reset_on_read_take = 0;
  bit                reset_now = 0;

  // frame memory model, whose read pipeline ignores reset to return stale data
  word_t             memory                   [Words];
  logic              ready_now = 1'b1;
  int unsigned       stall_left = 0;
  int unsigned       run_left = 0;
  logic        [1:0] return_valid = '0;
  word_t             return_data              [    2];

  assign mem_rsp.ready  = ready_now;
  assign mem_rsp.rvalid = return_valid[1];
  assign mem_rsp.rdata  = return_data[1];

  // scoreboard
  longint        clock = 0;
  int unsigned   errors = 0;
  int unsigned   pending = 0;
  queued_write_t write_queue                 [$];
  command_t      commands                    [$];
  record_t       presented;
  record_t       stage                       [3];
  logic          dropped_before = 1'b0;
  logic          after_reset = 1'b0;
  longint        last_ready_low = -1;
  int unsigned   sequence_number = 0;

  // events seen
  int unsigned   writes_taken = 0;
  int unsigned   reads_taken = 0;
  int unsigned   reads_delivered = 0;
  int unsigned   reads_dropped_presented = 0;
  int unsigned   reads_dropped_in_flight = 0;
  int unsigned   overruns_seen = 0;
  int unsigned   overruns_expected = 0;
  int unsigned   stale_returns = 0;
  int unsigned   cancel_with_command = 0;
  int unsigned   zero_counts = 0;
  int unsigned   resets_after_take = 0;
  bit            seen_full = 0;
  bit            seen_empty_after_full = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxErrors) $display("ERROR clock %0d: %s", clock, message);
  endfunction

  function automatic word_t initial_word(int unsigned address);
    return {32'hcafe_0000 | 32'(address), 96'(address) * 96'h9e37_79b9_7f4a_7c15};
  endfunction

  function automatic logic ready_next();
    case (ready_mode)
      ReadyAlways: return 1'b1;
      ReadyOneInEight: return (clock % 8) != 6;
      ReadyRandom: return 1'($urandom % 2);
      ReadyLow: return 1'b0;
      default: begin
        if (stall_left != 0) begin
          stall_left--;
          return 1'b0;
        end
        if (run_left != 0) begin
          run_left--;
          return 1'b1;
        end
        stall_left = 20 + $urandom % 40;
        run_left   = 20 + $urandom % 80;
        return 1'b0;
      end
    endcase
  endfunction

  function automatic command_t random_command();
    command_t command;
    command.bank  = 1'($urandom);
    command.count = ($urandom % 16 == 0) ? 0 : 1 + $urandom % MaxCount;
    command.base  = mem_addr_t'($urandom % (Words - command.count + 1));
    command.next  = 0;
    return command;
  endfunction

  function automatic void clear_model();
    pending = 0;
    write_queue.delete();
    commands.delete();
    presented = '0;
    stage[0] = '0;
    stage[1] = '0;
    stage[2] = '0;
    dropped_before = 1'b0;
  endfunction

  // checks of the clock that ends at this edge, then stimulus for the next one
  always @(posedge clk iff started) begin
    logic write_taken;
    logic read_taken;
    logic accepted;
    logic dropped;
    logic read_present;
    logic reset_ends;
    record_t expected;

    clock++;
    if (!mem_rsp.ready) last_ready_low = clock;

    write_taken  = rst_n && mem_req.valid && mem_req.write && mem_rsp.ready;
    read_taken   = rst_n && mem_req.valid && !mem_req.write && mem_rsp.ready;
    read_present = mem_req.valid && !mem_req.write;
    reset_ends   = rst_n && reset_release == ResetLag'((1 << (ResetLag - 1)) - 1);

    // frame memory
    return_valid[1] <= return_valid[0];
    return_data[1]  <= return_data[0];
    return_valid[0] <= read_taken;
    if (read_taken) return_data[0] <= memory[mem_req.addr%Words];
    if (mem_req.valid && mem_req.addr >= Words)
      fail($sformatf("address %0d out of range", mem_req.addr));
    else if (write_taken) memory[mem_req.addr] = mem_req.wdata;

    if (!unit_rst_n) begin
      if (mem_req.valid) fail("request valid in reset");
      if (fetch_valid && fetch_ready) fail("fetch command accepted in reset");
      if (data_valid) fail("data valid in reset");
      if (mem_rsp.rvalid) stale_returns++;

      // a word dropped just before reset has its overrun pulse cleared
      if (dropped_before) overruns_expected--;
      clear_model();
      after_reset = 1'b1;
    end else begin
      // request held until taken
      if (held_q && mem_req != request_q) fail("presented request changed before it was taken");

      // a read is presented only when no write is waiting
      if (read_present && !held_q) begin
        if (pending != 0) fail($sformatf("new read presented with %0d writes waiting", pending));
        if (commands.size() == 0) begin
          fail($sformatf("read of %0d presented with no command", mem_req.addr));
        end else if (mem_req.addr != commands[0].base + mem_addr_t'(commands[0].next)) begin
          fail($sformatf(
               "read of %0d presented, expected %0d of bank %0d",
               mem_req.addr,
               commands[0].base + mem_addr_t'(commands[0].next),
               commands[0].bank
               ));
        end else begin
          presented = '{
              valid: 1'b1,
              bank: commands[0].bank,
              word: BlockCoordWidth'(commands[0].next),
              dropped: 1'b0,
              data: '0
          };
          commands[0].next++;
          if (commands[0].next == commands[0].count) void'(commands.pop_front());
        end
      end

      // one request per clock while writes wait
      if (pending != 0 && !mem_req.valid) fail("writes waiting and no request presented");

      // writes in order, exactly once, within the latency bound
      if (write_taken) begin
        writes_taken++;
        if (write_queue.size() == 0) begin
          fail($sformatf("write of %0d taken that was never accepted", mem_req.addr));
        end else begin
          queued_write_t head;
          head = write_queue.pop_front();
          if (mem_req.addr != head.write.addr || mem_req.wdata != head.write.data)
            fail($sformatf(
                 "write %0d:%h taken, expected %0d:%h",
                 mem_req.addr,
                 mem_req.wdata,
                 head.write.addr,
                 head.write.data
                 ));
          if (last_ready_low < head.arrival && clock - head.arrival > longint'(head.bound))
            fail($sformatf(
                 "write taken %0d clocks after arrival, bound %0d", clock - head.arrival, head.bound
                 ));
        end
      end

      // drop marking by cancels of this clock
      for (int b = 0; b < 2; b++) begin
        if (cancel[b]) begin
          if (presented.valid && presented.bank == 1'(b) && !presented.dropped) begin
            presented.dropped = 1'b1;
            reads_dropped_presented++;
          end
          for (int s = 0; s < 3; s++) begin
            if (stage[s].valid && stage[s].bank == 1'(b) && !stage[s].dropped) begin
              stage[s].dropped = 1'b1;
              reads_dropped_in_flight++;
            end
          end
          for (int i = commands.size() - 1; i >= 0; i--) begin
            if (commands[i].bank == 1'(b)) commands.delete(i);
          end
        end
      end

      // read data for reads not dropped, three clocks after the take
      expected = stage[2];
      if (data_valid && !(expected.valid && !expected.dropped)) begin
        if (!expected.valid && after_reset)
          fail("data valid after reset for a read taken before it");
        else if (!expected.valid) fail("data valid with no read taken three clocks before");
        else
          fail($sformatf(
               "data valid for a dropped read of bank %0d word %0d", expected.bank, expected.word));
      end
      if (!data_valid && expected.valid && !expected.dropped)
        fail($sformatf("no data for read of bank %0d word %0d", expected.bank, expected.word));
      if (data_valid && expected.valid && !expected.dropped) begin
        reads_delivered++;
        if (data.bank != expected.bank || data.word != expected.word || data.data != expected.data)
          fail($sformatf(
               "data bank %0d word %0d %h, expected bank %0d word %0d %h",
               data.bank,
               data.word,
               data.data,
               expected.bank,
               expected.word,
               expected.data
               ));
      end
      if (mem_rsp.rvalid && !stage[1].valid) stale_returns++;

      if (stage[1].valid) stage[1].data = mem_rsp.rdata;
      stage[2] = stage[1];
      stage[1] = stage[0];
      stage[0] = '0;
      if (read_taken) begin
        reads_taken++;
        stage[0]  = presented;
        presented = '0;
      end

      // fetch commands, at most one per bank
      if (after_reset && fetch_ready)
        fail("fetch port open in the first clock after reset");
      if (fetch_valid && fetch_ready) begin
        command_t command;
        command = '{bank: fetch.bank, base: fetch.base, count: int'(fetch.count), next: 0};
        foreach (commands[i]) begin
          if (commands[i].bank == fetch.bank)
            fail($sformatf("second command accepted for bank %0d", fetch.bank));
        end
        if (cancel[fetch.bank]) cancel_with_command++;
        if (command.count == 0) zero_counts++;
        else commands.push_back(command);
      end

      // overruns counted exactly
      if (overrun != (dropped_before && !after_reset))
        fail($sformatf("overrun %0d, expected %0d", overrun, dropped_before && !after_reset));
      if (overrun) overruns_seen++;
      accepted = write_valid && pending != FIFO_DEPTH;
      dropped  = write_valid && pending == FIFO_DEPTH;
      if (dropped) overruns_expected++;
      if (accepted) begin
        int unsigned waiting;
        waiting = pending + int'(read_present);
        write_queue.push_back('{write: write, arrival: clock, bound: (waiting == 0) ? 1 : waiting
                              });
      end
      pending = pending + int'(accepted) - int'(write_taken);
      dropped_before = dropped;
      after_reset = 1'b0;
      if (pending == FIFO_DEPTH) seen_full = 1;
      if (seen_full && pending == 0) seen_empty_after_full = 1;
    end

    // reset for one clock after a read is taken
    test_reset_n <= 1'b1;
    if ((reset_on_read_take && read_taken) || reset_now) test_reset_n <= 1'b0;
    if (reset_on_read_take && read_taken) resets_after_take++;

    // packer stand-in
    write_valid <= 1'b0;
    if (clock <= write_burst_end || ($urandom % 100) < write_percent || reset_ends) begin
      write_t next_write;
      sequence_number++;
      next_write.addr = mem_addr_t'($urandom % Words);
      next_write.data = {sequence_number, $urandom, $urandom, $urandom};
      write_valid <= 1'b1;
      write <= next_write;
    end

    // decoder stand-in, commands held until accepted
    cancel <= '0;
    if (!unit_rst_n) begin
      fetch_valid <= 1'b0;
    end else if (!fetch_valid || fetch_ready) begin
      fetch_valid <= 1'b0;
      if (fetch_plan.size() != 0 || ($urandom % 100) < fetch_percent) begin
        command_t command;
        command = (fetch_plan.size() != 0) ? fetch_plan.pop_front() : random_command();
        fetch_valid <= 1'b1;
        fetch <= '{
            bank: command.bank,
            base: command.base,
            count: BlockCoordWidth'(command.count)
        };
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (($urandom % 1000) < cancel_per_mille) cancel[b] <= 1'b1;
    end

    // a command and a word in the first clock after reset
    if (reset_ends) begin
      command_t command;
      do command = random_command(); while (command.count == 0);
      fetch_valid <= 1'b1;
      fetch <= '{bank: command.bank, base: command.base, count: BlockCoordWidth'(command.count)};
    end

    ready_now <= ready_next();
  end

  // tasks wait past the edge, so they see the scoreboard after the clock's
  // checks and their settings apply from the next edge.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic run(ready_mode_e mode, int unsigned clocks, int unsigned writes,
                     int unsigned fetches, int unsigned cancels);
    ready_mode = mode;
    write_percent = writes;
    fetch_percent = fetches;
    cancel_per_mille = cancels;
    repeat (clocks) step();
  endtask

  task automatic drain(int unsigned limit);
    int unsigned waited;
    ready_mode = ReadyAlways;
    write_percent = 0;
    fetch_percent = 0;
    cancel_per_mille = 0;
    waited = 0;
    while ((pending != 0 || commands.size() != 0 || fetch_valid || presented.valid
            || stage[0].valid || stage[1].valid || stage[2].valid) && waited < limit) begin
      step();
      waited++;
    end
    repeat (4) step();
    if (pending != 0 || commands.size() != 0 || fetch_valid)
      fail($sformatf(
           "no progress: %0d writes and %0d commands left after %0d clocks",
           pending,
           commands.size(),
           limit
           ));
  endtask

  // full FIFO, exact overruns, then a drain at one write per clock
  task automatic fill_and_drain();
    int unsigned overruns_before;
    int unsigned first_take;
    int unsigned taken_before;
    drain(500);
    overruns_before = overruns_seen;
    ready_mode = ReadyLow;
    step();
    write_burst_end = clock + FIFO_DEPTH + 5;
    repeat (FIFO_DEPTH + 10) step();
    if (pending != FIFO_DEPTH) fail($sformatf("%0d words kept with ready low", pending));
    if (overruns_seen - overruns_before != 5)
      fail($sformatf("%0d overruns for 5 extra words", overruns_seen - overruns_before));
    taken_before = writes_taken;
    ready_mode   = ReadyAlways;
    step();
    while (writes_taken == taken_before) step();
    first_take = int'(clock);
    while (pending != 0 && clock < first_take + 100) step();
    if (int'(clock) - first_take != FIFO_DEPTH - 1)
      fail($sformatf("%0d writes took %0d clocks", FIFO_DEPTH, int'(clock) - first_take + 1));
  endtask

  // two rows back to back at one read per clock
  task automatic read_rows();
    int unsigned first_take;
    int unsigned taken_before;
    drain(500);
    taken_before = reads_taken;
    fetch_plan.push_back('{bank: 1'b0, base: 0, count: MaxCount, next: 0});
    fetch_plan.push_back('{bank: 1'b1, base: 20, count: MaxCount, next: 0});
    while (reads_taken == taken_before) step();
    first_take = int'(clock);
    while (reads_taken - taken_before < 2 * MaxCount && clock < first_take + 100) step();
    if (int'(clock) - first_take != 2 * MaxCount - 1)
      fail($sformatf("%0d reads took %0d clocks", 2 * MaxCount, int'(clock) - first_take + 1));
  endtask

  // reset in the clock after a read is taken
  task automatic reset_after_reads(int unsigned count);
    ready_mode = ReadyRandom;
    write_percent = 30;
    fetch_percent = 50;
    cancel_per_mille = 0;
    repeat (count) begin
      reset_on_read_take = 1;
      while (test_reset_n) step();
      reset_on_read_take = 0;
      repeat (20 + $urandom % 40) step();
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int unsigned address = 0; address < Words; address++)
    memory[address] = initial_word(address);
    $display("tb_arbiter: FIFO depth %0d, seed %0d", FIFO_DEPTH, seed);

    wait (started);
    while (!power_on_n) step();
    repeat (2) step();

    run(ReadyAlways, 3000, 40, 30, 8);
    run(ReadyOneInEight, 3000, 45, 30, 8);
    run(ReadyRandom, 3000, 35, 30, 15);
    run(ReadyStall, 4000, 30, 30, 8);
    fill_and_drain();
    read_rows();
    reset_after_reads(20);

    // resets in mid-traffic
    repeat (10) begin
      run(ready_mode_e'($urandom % 4), 200 + $urandom % 300, 40, 40, 10);
      reset_now = 1;
      step();
      reset_now = 0;
    end
    run(ReadyRandom, 1000, 40, 40, 10);
    drain(2000);

    $display("writes %0d, reads %0d, delivered %0d, dropped %0d presented and %0d in flight",
             writes_taken, reads_taken, reads_delivered, reads_dropped_presented,
             reads_dropped_in_flight);
    $display("overruns %0d, stale returns %0d, cancel with command %0d, zero counts %0d",
             overruns_seen, stale_returns, cancel_with_command, zero_counts);
    if (!seen_full || !seen_empty_after_full) fail("FIFO not seen full and then empty");
    if (reads_dropped_presented == 0 || reads_dropped_in_flight == 0) fail("no read dropped");
    if (resets_after_take == 0 || stale_returns == 0) fail("no reset after a read take");
    if (cancel_with_command == 0 || zero_counts == 0)
      fail("cancel with command or zero count unseen");
    if (overruns_seen != overruns_expected)
      fail($sformatf("%0d overruns, expected %0d", overruns_seen, overruns_expected));

    if (errors == 0) $display("PASS tb_arbiter depth %0d seed %0d", FIFO_DEPTH, seed);
    else $display("FAIL tb_arbiter depth %0d seed %0d: %0d errors", FIFO_DEPTH, seed, errors);
    $finish;
  end

endmodule
