module tb_formal_rp;

  import gfbc_reproject_pkg::*;
  import formal_rp_pkg::*;

  localparam gfbc_reproject_cfg_t Cfg = FormalRpCfg;
  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned Reach = reach(Cfg);
  localparam int unsigned EpisodeClocks = 600;
  localparam int unsigned Requests = 20;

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

  // control
  gfbc_reproject_apb_req_t apb_req = '0;
  logic frame_start = 1'b0;
  logic in_frame = 1'b0;
  logic line_start = 1'b0;
  mesh_entry_t mesh_entry = '0;
  logic [RangePixelsWidth-1:0] range_pixels = '0;
  logic [3:0] events = '0;

  formal_rp_control_commit u_control_commit (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .apb_req_i     (apb_req),
      .in_frame_i    (in_frame),
      .frame_start_i (frame_start),
      .line_start_i  (line_start),
      .mesh_entry_i  (mesh_entry),
      .range_pixels_i(range_pixels),
      .events_i      (events)
  );

  // transform
  transform_start_t start = '0;
  pose_t pose = '0;
  mesh_entry_t transform_entry = '0;
  vertex_read_t vertex_read = '0;
  logic watch = 1'b0;

  formal_rp_transform_pose u_transform_pose (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .pose_i       (pose),
      .mesh_entry_i (transform_entry),
      .vertex_read_i(vertex_read),
      .watch_i      (watch)
  );

  // ring
  in_beat_t in_beat = '0;
  pixel_t [Ppc-1:0] in_pixel = '0;
  ring_read_t [Channels-1:0][RowBanks-1:0] ring_read = '0;
  logic ring_watch = 1'b0;

  formal_rp_ring_buffer u_ring_buffer (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .in_beat_i (in_beat),
      .in_pixel_i(in_pixel),
      .line_i    ('0),
      .read_i    (ring_read),
      .watch_i   (ring_watch)
  );

  // fetch bank
  logic [Requests-1:0] request = '0;
  bank_addr_t [Requests-1:0] request_addr = '0;
  logic bank_forced = 1'b0;
  logic [WindowWords-1:0] bank_pop_next = '0;
  logic bank_low_parity_next = 1'b0;

  formal_rp_fetch_order #(
      .Requests(Requests)
  ) u_fetch_order (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .request_i        (request),
      .addr_i           (request_addr),
      .forced_i         (bank_forced),
      .pop_next_i       (bank_pop_next),
      .low_parity_next_i(bank_low_parity_next)
  );

  // fetch window and slots, driven by one group stream
  coord_group_t group = '0;
  coord_lane_t [Ppc-1:0] lanes = '0;
  logic [RowBanks-1:0] fetch_forced = '0;

  formal_rp_fetch_window u_fetch_window (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .group_i(group),
      .lanes_i(lanes)
  );

  formal_rp_fetch_slots u_fetch_slots (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .group_i (group),
      .lanes_i (lanes),
      .forced_i(fetch_forced)
  );

  // events seen
  int unsigned commits = 0;
  int unsigned frame_poses = 0;
  int unsigned rows_checked = 0;
  int unsigned rows_overlapped = 0;
  int unsigned forced_writes = 0;
  int unsigned followed_pops = 0;
  int unsigned bank_pops = 0;
  int unsigned skipped_words = 0;
  int unsigned blended_taps = 0;
  int unsigned late_groups = 0;
  int unsigned watched_taps = 0;

  // window words that hold the watched ring word
  logic [WindowRows-1:0][WindowWords-1:0] window_marks;

  always_comb begin
    for (int row = 0; row < WindowRows; row++) begin
      for (int word = 0; word < WindowWords; word++) begin
        window_marks[row][word] = u_fetch_slots.window[row][word][0];
      end
    end
  end

  always @(posedge clk) begin
    if (u_control_commit.checked && u_control_commit.commit_done_q &&
        u_control_commit.committed != u_control_commit.committed_q)
      commits <= commits + 1;
    if (u_control_commit.checked && u_control_commit.frame_start_q &&
        u_control_commit.frame_pose != u_control_commit.frame_pose_q)
      frame_poses <= frame_poses + 1;
    if (u_transform_pose.linear_checked) rows_checked <= rows_checked + 1;
    if (u_transform_pose.linear_checked &&
        u_transform_pose.u_transform.u_sequence.pose_q != u_transform_pose.watched_pose_q)
      rows_overlapped <= rows_overlapped + 1;
    if (u_ring_buffer.released && u_ring_buffer.forced_due[0] && u_ring_buffer.push)
      forced_writes <= forced_writes + 1;
    if (u_ring_buffer.released && u_ring_buffer.followed_due[0]) followed_pops <= followed_pops + 1;
    if (rst_n && u_fetch_order.pop_q == 2'b11) bank_pops <= bank_pops + 1;
    if (rst_n && u_fetch_window.valid && u_fetch_window.need != u_fetch_window.write)
      skipped_words <= skipped_words + 1;
    if (rst_n && u_fetch_slots.taps[0].blend) blended_taps <= blended_taps + 1;
    if (rst_n && u_fetch_slots.late) late_groups <= late_groups + 1;
    if (rst_n && u_fetch_slots.taps[0].blend && |(u_fetch_slots.gen_lane[0].used & window_marks))
      watched_taps <= watched_taps + 1;
  end

  // resets between episodes, and reads that fill the ring write buffers in every other one
  int unsigned episode_clock = 0;
  bit heavy_reads = 0;

  always @(posedge clk) begin
    episode_clock   <= episode_clock == EpisodeClocks ? 0 : episode_clock + 1;
    episode_reset_n <= !(episode_clock == EpisodeClocks);
    if (episode_clock == EpisodeClocks) heavy_reads <= !heavy_reads;
  end

  // apb master, addresses among the pose, COMMIT and CTRL
  function automatic gfbc_reproject_apb_req_t apb_setup();
    gfbc_reproject_apb_req_t setup_phase;
    int unsigned pick;
    setup_phase = '0;
    setup_phase.psel = 1'b1;
    setup_phase.pwrite = $urandom % 8 != 0;
    setup_phase.pwdata = $urandom;
    pick = $urandom % 16;
    if (pick < 9) setup_phase.paddr = RegPose0 + 12'(4 * pick);
    else if (pick < 13) setup_phase.paddr = RegCommit;
    else if (pick < 15) setup_phase.paddr = RegCtrl;
    else setup_phase.paddr = RegStatus;
    return setup_phase;
  endfunction

  always @(posedge clk) begin
    if (apb_req.psel && apb_req.penable) begin
      if (u_control_commit.apb_rsp.pready) begin
        apb_req <= $urandom % 2 == 0 ? apb_setup() : '0;
      end
    end else if (apb_req.psel) begin
      apb_req.penable <= 1'b1;
    end else if ($urandom % 3 == 0) begin
      apb_req <= apb_setup();
    end
    frame_start <= $urandom % 40 == 0;
    in_frame <= $urandom % 40 == 0;
    line_start <= $urandom % 8 == 0;
    mesh_entry <= $urandom;
    range_pixels <= RangePixelsWidth'($urandom % 3);
    events <= 4'($urandom);
  end

  // transform starts after the last table read of the row before
  always @(negedge clk) begin
    start <= '0;
    if (u_transform_pose.start_ready && $urandom % 3 == 0) begin
      start.valid <= 1'b1;
      start.row <= VertexRowWidth'($urandom % vertex_rows(Cfg));
      start.columns <= VertexColWidth'(2 + $urandom % (vertex_columns(Cfg) - 1));
      start.slot <= BandSlotWidth'($urandom % BandSlots);
    end
    pose <= pose_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    watch <= $urandom % 3 == 0;
    transform_entry <= $urandom;
    vertex_read.valid <= 1'($urandom);
    vertex_read.column <= VertexColWidth'($urandom % vertex_columns(Cfg));
    vertex_read.top_slot <= BandSlotWidth'($urandom % BandSlots);
  end

  // ring input beats at random, reads at random but never on a forced bank or in reset, as the
  // fetcher makes them
  always @(posedge clk) begin
    in_beat.valid <= $urandom % 4 != 0;
    in_beat.first <= $urandom % 32 == 0;
    in_beat.last <= $urandom % 32 == 0;
    in_beat.ring_pos <= RingPosWidth'($urandom);
    in_beat.beat <= BeatWidth'($urandom);
    for (int lane = 0; lane < Ppc; lane++) in_pixel[lane] <= PixelWidth'($urandom);
    ring_watch <= $urandom % 4 == 0;
  end

  always @(negedge clk) begin
    for (int channel = 0; channel < Channels; channel++) begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        ring_read[channel][bank].valid <= $urandom % (heavy_reads ? 32 : 4) != 0 &&
            u_ring_buffer.released &&
            !u_ring_buffer.forced[channel][bank];
        ring_read[channel][bank].addr <= bank_addr_t'($urandom % 16);
      end
    end
  end

  // fetch bank requests at random, pops of words that have arrived
  always @(posedge clk) begin
    request <= Requests'($urandom % 8 == 0 ? '0 : {$urandom, $urandom});
    for (int index = 0; index < Requests; index++) request_addr[index] <= bank_addr_t'($urandom);
    bank_forced <= $urandom % 8 == 0;
  end

  // pops announced a clock ahead, of words there by then
  always @(negedge clk) begin
    int unsigned pops;
    pops = rst_n ? $urandom % 3 : 0;
    if (pops > 32'(u_fetch_order.available_next)) pops = 32'(u_fetch_order.available_next);
    bank_pop_next <= pops == 2 ? 2'b11 : pops == 1 ? 2'(1 << ($urandom % 2)) : 2'b00;
    bank_low_parity_next <= 1'($urandom);
  end

  // coordinate groups, lines of beats whose rows drift within the reach
  int unsigned beats_left = 0;
  int unsigned gap_left = 0;
  int line_row = 0;
  int unsigned beat = 0;

  always @(posedge clk) begin
    coord_group_t next;
    next = group;
    next.valid = 1'b0;
    next.first = 1'b0;
    if (gap_left != 0) begin
      gap_left <= gap_left - 1;
    end else if (beats_left == 0) begin
      next.valid = 1'b1;
      next.first = 1'b1;
      next.y = row_t'($urandom % 40);
      next.width = size_t'(1 + $urandom % Cfg.max_width);
      next.ring_base = ring_pos_t'($urandom % Cfg.ring_lines);
      line_row = int'(next.y) - int'(Reach) + int'($urandom % (2 * Reach));
      beats_left <= 4 + $urandom % 40;
      beat = 0;
    end else begin
      next.valid = $urandom % 8 != 0;
      if ($urandom % 6 == 0) line_row = line_row + ($urandom % 2 == 0 ? 1 : -1);
      if (beats_left == 1) gap_left <= $urandom % 6;
      beats_left <= beats_left - 1;
      beat = beat + 1;
    end
    if (line_row < int'(next.y) - int'(Reach)) line_row = int'(next.y) - int'(Reach);
    if (line_row > int'(next.y) + int'(Reach) - 1) line_row = int'(next.y) + int'(Reach) - 1;
    if (line_row < 0) line_row = 0;
    group <= next;
    for (int lane = 0; lane < Ppc; lane++) begin
      int unsigned pick;
      pick = $urandom % 16;
      lanes[lane].kind <= pick < 10 ? LaneBlend : pick < 12 ? LaneFill : pick < 14 ? LaneRange :
          LaneVoid;
      lanes[lane].row <= row_t'(line_row + int'($urandom % 2));
      lanes[lane].row_edge <= $urandom % 8 == 0;
      lanes[lane].col <= column_t'((beat * Ppc + lane + $urandom % 3) % int'(next.width));
      lanes[lane].col_edge <= $urandom % 16 == 0;
      lanes[lane].frac_x <= frac_t'($urandom);
      lanes[lane].frac_y <= frac_t'($urandom);
    end
    fetch_forced <= RowBanks'($urandom % 32 == 0 ? $urandom : 0);
  end

  initial begin
    int unsigned seed;
    int unsigned clocks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("clocks=%d", clocks)) clocks = 100000;
    void'($urandom(seed));
    repeat (clocks) @(posedge clk);

    $display("commits %0d, frame poses %0d, rows checked %0d, rows overlapped %0d", commits,
             frame_poses, rows_checked, rows_overlapped);
    $display("forced writes %0d, followed pops %0d, bank pops %0d, skipped words %0d",
             forced_writes, followed_pops, bank_pops, skipped_words);
    $display("blended taps %0d, late %0d, watched taps %0d", blended_taps, late_groups,
             watched_taps);
    if (commits == 0 || frame_poses == 0 || rows_checked == 0 || rows_overlapped == 0 ||
        forced_writes == 0 || followed_pops == 0 || bank_pops == 0 || skipped_words == 0 ||
        blended_taps == 0 || late_groups == 0 || watched_taps == 0) begin
      $display("FAIL formal-sva: a property was never exercised");
      $fatal(1);
    end else begin
      $display("PASS formal-sva");
      $finish;
    end
  end

endmodule
