module tb_formal;

  localparam int unsigned Depth = 4;
  localparam int unsigned EpisodeClocks = 400;

  typedef enum int unsigned {
    ReadyAlways,
    ReadyOneInEight,
    ReadyRandom,
    ReadyStall
  } ready_mode_e;

  logic clk = 1'b0;
  logic rst_n;
  logic power_on_n;
  logic episode_reset_n = 1'b1;

  always #5 clk = !clk;

  // a real falling edge at the start, so the asynchronous reset is seen
  initial begin
    power_on_n = 1'b1;
    #1 power_on_n = 1'b0;
    #20 power_on_n = 1'b1;
  end

  assign rst_n = power_on_n && episode_reset_n;

  // fifo stimulus, requests masked by the flags of the same clock
  logic       push_request = 1'b0;
  logic       pop_request = 1'b0;
  logic [7:0] push_data = '0;
  logic       push;
  logic       pop;

  assign push = push_request && !u_fifo_order.full;
  assign pop  = pop_request && !u_fifo_order.empty;

  // arbiter stimulus
  formal_arbiter_pkg::stimulus_t stimulus = '0;

  formal_fifo_order #(
      .Depth(Depth)
  ) u_fifo_order (
      .clk_i (clk),
      .rst_ni(rst_n),
      .push_i(push),
      .data_i(push_data),
      .pop_i (pop)
  );

  formal_arbiter_request #(
      .Depth(Depth)
  ) u_request (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus)
  );

  formal_arbiter_write #(
      .Depth(Depth)
  ) u_write (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus)
  );

  formal_arbiter_drop #(
      .Depth(Depth)
  ) u_drop (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus)
  );

  formal_arbiter_write_bound #(
      .Depth(Depth)
  ) u_write_bound (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus)
  );

  formal_arbiter_fetch_bound #(
      .Depth(Depth)
  ) u_fetch_bound (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus)
  );

  // scan side stimulus of the row cache harness
  formal_decoder_pkg::decoder_stimulus_t scan_stimulus;

  logic scan_de = 1'b0;
  logic scan_hsync = 1'b0;
  logic scan_vsync = 1'b0;
  logic scan_enable = 1'b0;
  logic [formal_decoder_pkg::WidthBits-1:0] scan_width = 1;
  logic [formal_decoder_pkg::HeightBits-1:0] scan_height = 1;
  logic fetch_ready = 1'b0;
  logic deliver = 1'b0;
  logic deliver_bank = 1'b0;
  logic [1:0] deliver_data = '0;

  always_comb begin
    scan_stimulus = '{
        scan_de: scan_de,
        scan_hsync: scan_hsync,
        scan_vsync: scan_vsync,
        enable: scan_enable,
        width: scan_width,
        height: scan_height,
        fetch_ready: fetch_ready,
        deliver: deliver,
        deliver_bank: deliver_bank,
        data: deliver_data
    };
  end

  formal_decoder_cache u_cache (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(scan_stimulus)
  );

  // episode state
  ready_mode_e ready_mode = ReadyAlways;
  int unsigned episode_clock = 0;
  int unsigned stall_left = 0;
  logic read_taken = 1'b0;
  bit fifo_first_sent = 0;
  bit fifo_second_sent = 0;
  bit write_first_sent = 0;
  bit write_second_sent = 0;
  bit write_bound_sent = 0;
  bit writes_quiet = 0;
  bit reset_after_take = 0;

  // events seen
  int unsigned fifo_tokens_left = 0;
  int unsigned write_tokens_left = 0;
  int unsigned write_tokens_due = 0;
  int unsigned overruns = 0;
  int unsigned reads_delivered = 0;
  int unsigned reads_dropped = 0;
  int unsigned write_bounds_due = 0;
  int unsigned fetches_done = 0;
  int unsigned fetch_bounds_reached = 0;

  // scan timing, frames of blank and active lines with DE gaps and stray syncs
  typedef enum int unsigned {
    ScanVsync,
    ScanHsync,
    ScanPorch,
    ScanActive
  } scan_phase_e;

  scan_phase_e scan_phase = ScanVsync;
  int unsigned scan_left = 1;
  int unsigned beats_left = 0;
  int unsigned lines_left = 0;
  int unsigned blank_lines = 0;

  int unsigned cache_words = 0;
  int unsigned cache_reads = 0;
  int unsigned stale_words = 0;
  int unsigned refetches = 0;

  always @(posedge clk) begin
    logic de;
    logic hsync;
    logic vsync;

    de = 1'b0;
    hsync = 1'b0;
    vsync = 1'b0;
    case (scan_phase)
      ScanVsync: begin
        vsync = 1'b1;
        scan_left--;
        if (scan_left == 0) begin
          scan_phase  = ScanHsync;
          blank_lines = $urandom % 4;
          lines_left  = blank_lines + 1 + $urandom % 9;
        end
      end
      ScanHsync: begin
        hsync = 1'b1;
        scan_phase = ScanPorch;
        scan_left = $urandom % 4;
        beats_left = blank_lines != 0 ? 0 : 1 + $urandom % 10;
        if (blank_lines != 0) blank_lines--;
      end
      ScanPorch: begin
        if (scan_left != 0) scan_left--;
        else scan_phase = ScanActive;
      end
      default: begin
        if (beats_left != 0) begin
          if ($urandom % 4 != 0) begin
            de = 1'b1;
            beats_left--;
          end
        end else if (lines_left > 1) begin
          lines_left--;
          scan_phase = ScanHsync;
        end else begin
          scan_phase = ScanVsync;
          scan_left  = 1 + $urandom % 2;
        end
      end
    endcase
    if ($urandom % 500 == 0) begin
      de = 1'b0;
      hsync = 1'b1;
    end
    if ($urandom % 700 == 0) begin
      de = 1'b0;
      vsync = 1'b1;
    end
    scan_de <= de;
    scan_hsync <= hsync;
    scan_vsync <= vsync;

    // fetch port, words returned at random
    fetch_ready <= 1'($urandom % 2);
    deliver <= $urandom % 4 != 0;
    deliver_bank <= 1'($urandom);
    deliver_data <= 2'($urandom);

    if (rst_n && |u_cache.ram_write) cache_words <= cache_words + 1;
    if (rst_n && |u_cache.scan_read) cache_reads <= cache_reads + 1;
    if (rst_n && u_cache.delivered_q.valid && u_cache.delivered_stale)
      stale_words <= stale_words + 1;
    if (rst_n && u_cache.fresh && u_cache.row_q[u_cache.fetch.bank] >= 2)
      refetches <= refetches + 1;
  end

  // scan settings change only in reset and in the clock the decoder takes a scan VSYNC
  always @(negedge clk) begin
    if (!rst_n || u_cache.frame_start) begin
      scan_enable <= $urandom % 8 != 0;
      scan_width  <= formal_decoder_pkg::WidthBits'(1 + $urandom % 16);
      scan_height <= formal_decoder_pkg::HeightBits'(1 + $urandom % 6);
    end
  end

  function automatic logic [7:0] fifo_word();
    logic [7:0] word;
    do
    word = 8'($urandom);
    while (word == u_fifo_order.token_first || word == u_fifo_order.token_second);
    return word;
  endfunction

  function automatic logic [3:0] write_word();
    logic [3:0] word;
    do
    word = 4'($urandom);
    while (word == u_write.token_first || word == u_write.token_second ||
           word == u_write_bound.token);
    return word;
  endfunction

  function automatic logic ready_next();
    case (ready_mode)
      ReadyAlways: return 1'b1;
      ReadyOneInEight: return (episode_clock % 8) != 7;
      ReadyRandom: return 1'(($urandom % 2));
      default: begin
        if (stall_left != 0) begin
          stall_left--;
          return 1'b0;
        end
        if ($urandom % 40 == 0) stall_left = 8 + $urandom % 24;
        return 1'b1;
      end
    endcase
  endfunction

  always_ff @(posedge clk) begin
    logic [3:0] word;
    bit restart;
    bit first_sent;
    bit second_sent;
    bit bound_sent;

    if (u_fifo_order.pop_first || u_fifo_order.pop_second) fifo_tokens_left <= fifo_tokens_left + 1;
    if (rst_n && (u_write.leave_first || u_write.leave_second))
      write_tokens_left <= write_tokens_left + 1;
    if (rst_n && u_write.first_due) write_tokens_due <= write_tokens_due + 1;
    if (rst_n && u_write.overrun) overruns <= overruns + 1;
    if (rst_n && u_drop.data_valid) reads_delivered <= reads_delivered + 1;
    if (rst_n && u_drop.stage_now[2].valid && u_drop.stage_now[2].dropped)
      reads_dropped <= reads_dropped + 1;
    if (rst_n && u_write_bound.due) write_bounds_due <= write_bounds_due + 1;
    if (rst_n && |u_fetch_bound.last_read) fetches_done <= fetches_done + 1;
    if (rst_n && |u_fetch_bound.overdue) fetch_bounds_reached <= fetch_bounds_reached + 1;

    // reset between episodes, and once right after a read is taken
    restart = 0;
    episode_clock <= episode_clock + 1;
    if (episode_clock == EpisodeClocks) begin
      restart = 1;
      episode_clock <= 0;
      ready_mode <= ready_mode_e'($urandom % 4);
      writes_quiet <= 1'($urandom % 2);
      reset_after_take <= 1'($urandom % 2);
    end else if (reset_after_take && rst_n && u_drop.read_taken && episode_clock > 50) begin
      restart = 1;
      reset_after_take <= 0;
    end
    episode_reset_n <= !restart;

    // fifo words, each token once per episode
    push_request <= $urandom % 2 == 0;
    pop_request <= $urandom % 2 == 0;
    first_sent  = fifo_first_sent || (push && push_data == u_fifo_order.token_first);
    second_sent = fifo_second_sent || (push && push_data == u_fifo_order.token_second);
    if (restart) begin
      first_sent  = 0;
      second_sent = 0;
    end
    fifo_first_sent <= first_sent;
    fifo_second_sent <= second_sent;
    push_data <= fifo_word();
    if (!first_sent && $urandom % 16 == 0) push_data <= u_fifo_order.token_first;
    else if (first_sent && !second_sent && $urandom % 8 == 0)
      push_data <= u_fifo_order.token_second;

    // words from the packer, each token once per episode, with pauses that let fetches finish
    // behind the words already queued
    stimulus.write_valid <= writes_quiet ? ($urandom % 16) == 0 : ($urandom % 5) < 2;
    word = write_word();
    first_sent = write_first_sent && !restart;
    second_sent = write_second_sent && !restart;
    bound_sent = write_bound_sent && !restart;
    if (!first_sent && !restart && $urandom % 16 == 0) begin
      word = u_write.token_first;
      first_sent = 1;
      stimulus.write_valid <= 1'b1;
    end else if (u_write.first_seen_q && !second_sent && !restart && $urandom % 8 == 0) begin
      word = u_write.token_second;
      second_sent = 1;
      stimulus.write_valid <= 1'b1;
    end else if (!bound_sent && !restart && $urandom % 16 == 0) begin
      word = u_write_bound.token;
      bound_sent = 1;
      stimulus.write_valid <= 1'b1;
    end
    write_first_sent <= first_sent;
    write_second_sent <= second_sent;
    write_bound_sent <= bound_sent;
    stimulus.write_address <= word[3:2];
    stimulus.write_data <= word[1:0];

    // row fetches held until accepted, cancels at random
    if (!stimulus.fetch_valid || u_drop.fetch_ready || !rst_n) begin
      stimulus.fetch_valid <= $urandom % 4 == 0;
      stimulus.fetch_bank  <= 1'($urandom);
      stimulus.fetch_base  <= 2'($urandom);
      stimulus.fetch_count <= 3'($urandom);
    end
    stimulus.cancel <= {$urandom % 24 == 0, $urandom % 24 == 0};

    // the packer and the decoder are still in reset in the clock after rst_n rises
    if (!rst_n) begin
      stimulus.write_valid <= 1'b0;
      stimulus.fetch_valid <= 1'b0;
    end

    // memory response, with stray rvalid when no read is due
    stimulus.ready <= ready_next();
    read_taken <= u_drop.read_taken;
    stimulus.rvalid <= read_taken || ($urandom % 8 == 0);
    stimulus.rdata <= 2'($urandom);
  end

  initial begin
    int unsigned seed;
    int unsigned clocks;
    logic [7:0] fifo_first;
    logic [7:0] fifo_second;
    logic [3:0] write_first;
    logic [3:0] write_second;
    logic [3:0] write_bound;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("clocks=%d", clocks)) clocks = 200000;
    void'($urandom(seed));

    // The harnesses leave their tokens free, and two equal tokens cannot be told apart, so
    // distinct values are forced here.
    fifo_first = 8'($urandom);
    do fifo_second = 8'($urandom); while (fifo_second == fifo_first);
    write_first = 4'($urandom);
    do write_second = 4'($urandom); while (write_second == write_first);
    do
    write_bound = 4'($urandom);
    while (write_bound == write_first || write_bound == write_second);
    force u_fifo_order.token_first = fifo_first;
    force u_fifo_order.token_second = fifo_second;
    force u_write.token_first = write_first;
    force u_write.token_second = write_second;
    force u_write_bound.token = write_bound;

    repeat (clocks) @(posedge clk);

    $display("fifo tokens left %0d, write tokens left %0d, bound checks %0d", fifo_tokens_left,
             write_tokens_left, write_tokens_due);
    $display("overruns %0d, reads delivered %0d, reads dropped %0d", overruns, reads_delivered,
             reads_dropped);
    $display("write bounds due %0d, fetches done %0d, fetch bounds reached %0d", write_bounds_due,
             fetches_done, fetch_bounds_reached);
    $display("cache words %0d, cache reads %0d, stale words %0d, refetches %0d", cache_words,
             cache_reads, stale_words, refetches);
    if (fifo_tokens_left == 0 || write_tokens_left == 0 || write_tokens_due == 0 || overruns == 0
        || reads_delivered == 0 || reads_dropped == 0 || write_bounds_due == 0 ||
        fetches_done == 0 || fetch_bounds_reached == 0 || cache_words == 0 || cache_reads == 0 ||
        stale_words == 0 || refetches == 0) begin
      $display("FAIL formal-sva: a property was never exercised");
      $fatal(1);
    end else begin
      $display("PASS formal-sva");
      $finish;
    end
  end

endmodule
