module formal_rp_fetch_window
  import gfbc_reproject_pkg::*;
  import formal_rp_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = FormalRpCfg
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input coord_group_t                          group_i,
    input coord_lane_t  [Cfg.pixels_per_clk-1:0] lanes_i
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned Reach = reach(Cfg);
  localparam int unsigned PosWidth = ring_pos_width(Cfg);
  localparam int unsigned SlotWidth = PosWidth - BankSelWidth;
  localparam int unsigned WordBits = word_index_width(Cfg);
  localparam int unsigned SignedWidth = ColumnWidth + 2;

  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [WordBits-1:0] word_index_t;
  typedef logic [BankSelWidth-1:0] bank_t;
  typedef logic signed [SignedWidth-1:0] signed_t;

  logic valid;
  logic [RowBanks-1:0][WindowWords-1:0] write;
  logic [RowBanks-1:0][WindowWords-1:0] need;
  logic [RowBanks-1:0][SlotWidth-1:0] slot;
  logic [WindowWords-1:0][WordBits-1:0] word;
  bank_t top_bank;
  logic word0_odd;
  tap_lane_t [Ppc-1:0] taps;
  logic [Ppc-1:0] in_window;

  gfbc_reproject_fetch_window #(
      .Cfg(Cfg)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .group_i    (group_i),
      .lanes_i    (lanes_i),
      .valid_o    (valid),
      .write_o    (write),
      .need_o     (need),
      .slot_o     (slot),
      .word_o     (word),
      .top_bank_o (top_bank),
      .word0_odd_o(word0_odd),
      .taps_o     (taps),
      .in_window_o(in_window)
  );

  // blended lanes of the last three clocks, which the tap records of a group follow
  logic [2:0][Ppc-1:0] blended_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Ppc; lane++) begin
      blended_q[0][lane] <= lanes_i[lane].kind == LaneBlend;
    end
    blended_q[2:1] <= blended_q[1:0];
  end

  // updates only for a group, a read only for a written word, and tap records whose blend bit is
  // that of their lane and whose window check matches their offsets
  logic updates_legal;
  logic [Ppc-1:0] record_legal;

  assign updates_legal = (need & ~write) == '0 && (valid || write == '0);

  for (genvar lane = 0; lane < Ppc; lane++) begin : gen_record
    logic [WindowColWidth:0] col_right;

    assign col_right = (WindowColWidth + 1)'(taps[lane].col_left) +
        (WindowColWidth + 1)'(taps[lane].col_step);

    assign record_legal[lane] = (!valid || taps[lane].blend == blended_q[2][lane]) &&
        (!in_window[lane] || (32'(taps[lane].row_top) + 32'(taps[lane].row_step) < WindowRows &&
                              32'(col_right) < WindowWords * WordPixels));
  end

  // lanes as the coordinate unit sends them, rows within the reach of the line and columns
  // within the frame
  logic [Ppc-1:0] lane_legal;
  logic group_legal;
  logic line_open_q;
  coord_group_t line_q;

  for (genvar lane = 0; lane < Ppc; lane++) begin : gen_lane_legal
    assign lane_legal[lane] = lanes_i[lane].kind == LaneVoid ||
        (signed_t'(lanes_i[lane].row) >= signed_t'(group_i.y) - signed_t'(Reach) &&
         signed_t'(lanes_i[lane].row) <= signed_t'(group_i.y) + signed_t'(Reach) &&
         lanes_i[lane].col < column_t'(group_i.width));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) line_open_q <= 1'b0;
    else if (group_i.valid && group_i.first) line_open_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (group_i.valid) line_q <= group_i;
  end

  assign group_legal = !group_i.valid || (&lane_legal && group_i.width != '0 &&
      32'(group_i.width) <= Cfg.max_width && (group_i.first || (line_open_q &&
      group_i.y == line_q.y && group_i.width == line_q.width &&
      group_i.ring_base == line_q.ring_base)));

`ifdef FORMAL

  // environment
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (group_legal);
  end

  // slot updates and tap records as the slot logic takes them
  always_comb begin
    if (started_q && rst_ni) begin
      assert (updates_legal);
      assert (&record_legal);
    end
  end

  // triggers
  always_comb begin
    if (started_q && rst_ni) begin
      cover (valid && need != '0 && need != write);
      cover (in_window[0] && taps[0].row_step && taps[0].col_step && taps[0].blend);
    end
  end

`else

  // slot updates and tap records as the slot logic takes them
  assert property (@(posedge clk_i) disable iff (!rst_ni) updates_legal);
  assert property (@(posedge clk_i) disable iff (!rst_ni) &record_legal);

  // triggers
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid && need != '0 && need != write);

`endif

endmodule
