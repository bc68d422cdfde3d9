module formal_rp_fetch_queue
  import gfbc_reproject_pkg::*;
  import formal_rp_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = FormalRpCfg,
    // bank whose reads are followed
    parameter int unsigned Bank = 0
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input coord_group_t                          group_i,
    input coord_lane_t  [Cfg.pixels_per_clk-1:0] lanes_i,
    input logic         [RowBanks-1:0]           forced_i,
    input logic                                  watch_i
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned PosWidth = ring_pos_width(Cfg);
  localparam int unsigned SlotWidth = PosWidth - BankSelWidth;
  localparam int unsigned WordBits = word_index_width(Cfg);
  localparam int unsigned ApplyStage = LookaheadClocks - FetchApplyLead - 4;
  localparam int unsigned StageWidth = $clog2(ApplyStage + 2);

  typedef logic [StageWidth-1:0] stage_t;

  ring_read_t [RowBanks-1:0] read;
  ring_data_t [RowBanks-1:0] data;
  window_t window;
  tap_lane_t [Ppc-1:0] taps;
  logic window_error;
  logic late;

  gfbc_reproject_fetch_channel #(
      .Cfg(Cfg)
  ) u_channel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .group_i       (group_i),
      .lanes_i       (lanes_i),
      .read_o        (read),
      .data_i        (data),
      .forced_i      (forced_i),
      .window_o      (window),
      .taps_o        (taps),
      .window_error_o(window_error),
      .late_o        (late)
  );

  // one arbitrary read of the bank is followed from its issue to the slot update of its group,
  // and the ring returns a set bit 0 for it and a clear one for every other read
  logic [2*(LookaheadClocks-FetchApplyLead-2-4+1)-1:0] grant;
  logic issue;
  logic follow;
  logic followed_q;
  logic live_q;
  stage_t stage_q;
  logic order_q;
  bank_addr_t addr_q;
  stage_t grant_stage;
  logic grant_order;

  assign grant = u_channel.grant[Bank];
  assign issue = u_channel.issue[Bank];
  assign follow = issue && watch_i && !followed_q;

  always_comb begin
    grant_stage = '0;
    grant_order = 1'b0;
    for (int index = 0; index < $bits(grant); index++) begin
      if (grant[index]) begin
        grant_stage = stage_t'(index / 2 + 1);
        grant_order = 1'(1 - index % 2);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      followed_q <= 1'b0;
      live_q <= 1'b0;
      stage_q <= '0;
    end else begin
      if (follow) begin
        followed_q <= 1'b1;
        live_q <= 1'b1;
        stage_q <= grant_stage;
      end else if (live_q) begin
        live_q <= stage_q != stage_t'(ApplyStage);
        stage_q <= stage_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (follow) begin
      order_q <= grant_order;
      addr_q <= read[Bank].addr;
    end
  end

  // ring model, every read served in its clock
  logic [RowBanks-1:0] data_valid_q;
  logic data_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) data_valid_q <= '0;
    else for (int bank = 0; bank < RowBanks; bank++) data_valid_q[bank] <= read[bank].valid;
  end

  always_ff @(posedge clk_i) data_mark_q <= follow;

  always_comb begin
    data = '0;
    for (int bank = 0; bank < RowBanks; bank++) data[bank].valid = data_valid_q[bank];
    data[Bank].data[0] = data_mark_q;
  end

  // the followed update takes its own word from the queue of its parity, at the address of its
  // slot and word, and every other update of the bank takes another word
  logic applied;
  logic parity;
  logic [WindowWords-1:0] pop;
  logic [WindowWords-1:0] head_mark;
  logic applied_own;
  logic others_clear;
  logic read_legal;

  assign applied = live_q && stage_q == stage_t'(ApplyStage);
  assign parity = u_channel.index_q[ApplyStage].word0_odd ^ order_q;
  assign pop = u_channel.apply_pop[Bank];

  for (genvar word_parity = 0; word_parity < WindowWords; word_parity++) begin : gen_parity
    assign head_mark[word_parity] = u_channel.queue_head[Bank][word_parity][0];
  end

  assign applied_own = !applied || (pop[parity] && head_mark[parity] &&
      addr_q == bank_addr_t'({u_channel.place_q[ApplyStage].slot[Bank],
                              u_channel.place_q[ApplyStage].word[order_q]}));
  assign others_clear = (pop & head_mark & ~(applied ? WindowWords'(1) << parity : '0)) == '0;
  assign read_legal = !read[Bank].valid || !forced_i[Bank];

  // updates only for a placed group and a read only for a written word
  logic window_contract;

  assign window_contract = (u_channel.u_window.need_o & ~u_channel.u_window.write_o) == '0 &&
      (u_channel.u_window.valid_o || u_channel.u_window.write_o == '0);

`ifdef FORMAL

  // environment
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (window_contract);
  end

  always_comb begin
    if (started_q && rst_ni) begin
      assert (applied_own);
      assert (others_clear);
      assert (read_legal);
    end
  end

  // triggers
  always_comb begin
    if (started_q && rst_ni) begin
      cover (applied && stage_q == stage_t'(ApplyStage) && pop == '1);
      cover (applied && u_channel.gen_bank[Bank].u_bank.outstanding_q == 3'd4);
    end
  end

`else

  assert property (@(posedge clk_i) disable iff (!rst_ni) applied_own);
  assert property (@(posedge clk_i) disable iff (!rst_ni) others_clear);
  assert property (@(posedge clk_i) disable iff (!rst_ni) read[Bank].valid |-> !forced_i[Bank]);

  // triggers
  cover property (@(posedge clk_i) disable iff (!rst_ni) applied && pop == '1);

`endif

endmodule
