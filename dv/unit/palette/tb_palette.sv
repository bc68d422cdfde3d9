module tb_palette
  import gfbc_pkg::*;
#(
    parameter int ITERS = 3
);

  localparam gfbc_cfg_t Cfg = '{
      pixels_per_clk: 4,
      lloyd_iters: ITERS,
      max_width: 1920,
      max_height: 1200,
      write_fifo_depth: 16
  };
  localparam int unsigned Latency = 14 + 13 * ITERS;
  localparam int unsigned TapLatency = Latency - PredictLatency;
  localparam int unsigned MaxBlocks = 8192;
  localparam int unsigned BlockBits = $bits(block_t);
  localparam int unsigned ResultBits = $bits(palette_result_t);

  // clocks in which the unit stays in reset after rst_n rises
  localparam int unsigned ResetLag = 1;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #6.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic [ResetLag-1:0] reset_release = '0;
  logic                unit_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_release <= '0;
    else reset_release <= ResetLag'({reset_release, 1'b1});
  end

  assign unit_rst_n = reset_release[ResetLag-1];

  // design under test
  logic            block_valid;
  block_t          block;
  logic            tap_valid;
  block_t          tap;
  logic            result_valid;
  palette_result_t result;

  gfbc_palette #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .block_valid_i (block_valid),
      .block_i       (block),
      .tap_valid_o   (tap_valid),
      .tap_o         (tap),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  // stimulus and expected values
  logic [BlockBits-1:0] blocks[MaxBlocks];
  logic [ResultBits-1:0] expected[MaxBlocks];
  logic [15:0] schedule[MaxBlocks];
  int block_count;
  string data_dir;

  // scoreboard
  int issued[$];
  int tapped[$];
  longint unsigned issue_cycle[MaxBlocks];
  longint unsigned tap_cycle[MaxBlocks];
  int results_checked = 0;
  int taps_checked = 0;
  int dropped = 0;
  int errors = 0;
  bit checking = 1'b0;
  int block_number;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic string pixel_text(pixel_t pixel);
    return $sformatf("%02x%02x%02x", pixel.red, pixel.green, pixel.blue);
  endfunction

  task automatic check_latency(input int n, input string what, input longint unsigned clocks,
                               input int unsigned wanted);
    if (clocks != longint'(wanted)) begin
      fail($sformatf("block %0d %s after %0d clocks, expected %0d", n, what, clocks, wanted));
    end
  endtask

  task automatic compare_result(input int n);
    palette_result_t want;
    want = palette_result_t'(expected[n]);
    for (int k = 0; k < PaletteSize; k++) begin
      if (result.entry[k] !== want.entry[k]) begin
        string got = pixel_text(result.entry[k]);
        fail($sformatf(
             "block %0d entry %0d is %s, expected %s", n, k, got, pixel_text(want.entry[k])));
      end
    end
    for (int i = 1; i < BlockPixels; i++) begin
      if (result.index[i] !== want.index[i]) begin
        fail($sformatf(
             "block %0d index %0d is %0d, expected %0d", n, i, result.index[i], want.index[i]));
      end
    end
    if (result.error !== want.error) begin
      fail($sformatf("block %0d error is %0d, expected %0d", n, result.error, want.error));
    end
    if (result.addr !== want.addr) begin
      fail($sformatf("block %0d address is %05x, expected %05x", n, result.addr, want.addr));
    end
  endtask

  // monitor
  always @(posedge clk) begin
    if (checking && !unit_rst_n) begin
      dropped += issued.size();
      issued.delete();
      tapped.delete();
      if (tap_valid || result_valid) fail("valid output in reset");
    end else if (checking) begin
      if (block_valid) begin
        issued.push_back(block_number);
        tapped.push_back(block_number);
        issue_cycle[block_number] = cycle;
      end

      if (tap_valid) begin
        if (tapped.size() == 0) begin
          fail("tap with no block in flight");
        end else begin
          automatic int n = tapped.pop_front();
          tap_cycle[n] = cycle;
          taps_checked++;
          check_latency(n, "tap", cycle - issue_cycle[n], TapLatency);
          if (tap !== block_t'(blocks[n])) fail($sformatf("block %0d tap differs from input", n));
        end
      end

      if (result_valid) begin
        if (issued.size() == 0) begin
          fail("result with no block in flight");
        end else begin
          automatic int n = issued.pop_front();
          results_checked++;
          check_latency(n, "result", cycle - issue_cycle[n], Latency);
          check_latency(n, "result after its tap", cycle - tap_cycle[n], PredictLatency);
          compare_result(n);
        end
      end
    end
  end

  // driver
  task automatic idle_clock();
    logic [13*32-1:0] filler;
    for (int i = 0; i < 13; i++) filler[32*i+:32] = $urandom;
    @(posedge clk);
    block_valid <= 1'b0;
    block <= filler[BlockBits-1:0];
  endtask

  task automatic issue(input int n);
    block_valid <= 1'b1;
    block <= block_t'(blocks[n]);
    block_number <= n;
  endtask

  // Blocks offered while in reset must never come out, including one in each clock the unit
  // still spends in reset after rst_n rises. The task returns at the edge that ends the last of
  // those clocks, so that the caller drives the first clock after reset.
  task automatic reset_pulse(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    for (int i = 0; i < length; i++) begin
      @(posedge clk);
      block_valid <= i[0];
      block <= block_t'(blocks[i]);
    end
    @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < ResetLag; i++) begin
      block_valid <= 1'b1;
      block <= block_t'(blocks[length+i]);
      @(posedge clk);
    end
    block_valid <= 1'b0;
  endtask

  initial begin
    int gap;
    int reset_length;

    if (!$value$plusargs("blocks=%d", block_count) || !$value$plusargs("dir=%s", data_dir)) begin
      $fatal(1, "FAIL tb_palette: +blocks and +dir are required");
    end
    if (!$value$plusargs("iters=%d", gap) || gap != ITERS) begin
      $fatal(1, "FAIL tb_palette: data for %0d stages, build has %0d", gap, ITERS);
    end
    if (block_count > MaxBlocks) $fatal(1, "FAIL tb_palette: too many blocks");
    $readmemh({data_dir, "/blocks.hex"}, blocks, 0, block_count - 1);
    $readmemh({data_dir, "/results.hex"}, expected, 0, block_count - 1);
    $readmemh({data_dir, "/schedule.hex"}, schedule, 0, block_count - 1);

    block_valid = 1'b0;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    checking = 1'b1;

    for (int n = 0; n < block_count; n++) begin
      gap = int'(schedule[n][7:0]);
      reset_length = int'(schedule[n][15:8]);
      if (n == 0 || reset_length != 0) begin
        if (n != 0) reset_pulse(reset_length);
        else begin
          @(posedge clk);
          rst_n <= 1'b1;
          repeat (ResetLag) @(posedge clk);
        end
        for (int i = 0; i < gap; i++) idle_clock();
      end else begin
        for (int i = 1; i < gap; i++) idle_clock();
        @(posedge clk);
      end
      issue(n);
      idle_clock();
    end

    repeat (Latency + 8) idle_clock();

    if (issued.size() != 0 || tapped.size() != 0) begin
      fail($sformatf("%0d results and %0d taps never came", issued.size(), tapped.size()));
    end
    if (results_checked + dropped != block_count) begin
      fail($sformatf("%0d of %0d blocks accounted for", results_checked + dropped, block_count));
    end
    $display("tb_palette: %0d stages, %0d blocks, %0d results, %0d taps, %0d dropped by reset",
             ITERS, block_count, results_checked, taps_checked, dropped);
    if (errors == 0) $display("PASS palette_i%0d", ITERS);
    else $display("FAIL palette_i%0d: %0d errors", ITERS, errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL palette_i%0d: watchdog", ITERS);
    $finish;
  end

  // assertions
  property p_quiet_in_reset;
    @(posedge clk) checking && !unit_rst_n |-> !tap_valid && !result_valid;
  endproperty

  property p_tap_before_result;
    @(posedge clk) disable iff (!unit_rst_n || !checking)
        tap_valid |-> ##PredictLatency result_valid;
  endproperty

  property p_result_spacing;
    @(posedge clk) disable iff (!unit_rst_n || !checking) result_valid |=> !result_valid;
  endproperty

  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else fail("assertion quiet_in_reset");

  a_tap_before_result :
  assert property (p_tap_before_result)
  else fail("assertion tap_before_result");

  a_result_spacing :
  assert property (p_result_spacing)
  else fail("assertion result_spacing");

endmodule
