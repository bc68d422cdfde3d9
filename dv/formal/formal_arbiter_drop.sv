module formal_arbiter_drop
  import gfbc_pkg::*;
  import formal_arbiter_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic      clk_i,
    input logic      rst_ni,
    input stimulus_t stimulus_i
);

  logic          fetch_ready;
  logic          data_valid;
  fetch_data_t   data;
  gfbc_mem_req_t mem_req;
  logic          read_taken;

  formal_arbiter_env #(
      .Depth(Depth)
  ) u_env (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stimulus_i      (stimulus_i),
      .overrun_o       (),
      .fetch_ready_o   (fetch_ready),
      .data_valid_o    (data_valid),
      .data_o          (data),
      .mem_req_o       (mem_req),
      .write_taken_o   (),
      .read_taken_o    (read_taken),
      .write_accepted_o(),
      .pending_o       ()
  );

  // handshakes
  logic read_presented;
  logic fetch_accepted;

  assign read_presented = mem_req.valid && !mem_req.write;
  assign fetch_accepted = stimulus_i.fetch_valid && fetch_ready;

  // command base of each bank
  typedef logic [3:0] offset_t;

  offset_t base_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q[0] <= '0;
      base_q[1] <= '0;
    end else if (fetch_accepted) begin
      base_q[stimulus_i.fetch_bank] <= offset_t'(stimulus_i.fetch_base);
    end
  end

  // the bank of a read is the top address bit, because every command base
  // carries its bank there.
  typedef struct packed {
    logic valid;
    logic bank;
    offset_t word;
    logic dropped;
    logic [1:0] data;
  } record_t;

  logic    held_q;
  record_t presented_q;
  record_t presented;
  record_t stage_q[3];
  record_t stage_now[3];

  always_comb begin
    presented = '0;
    if (read_presented) begin
      presented.valid = 1'b1;
      presented.bank  = mem_req.addr[MemAddrWidth-1];
      if (held_q) begin
        presented.word    = presented_q.word;
        presented.dropped = presented_q.dropped;
      end else begin
        presented.word = offset_t'(mem_req.addr[3:0] - base_q[presented.bank]);
      end
      presented.dropped = presented.dropped || stimulus_i.cancel[presented.bank];
    end

    for (int i = 0; i < 3; i++) begin
      stage_now[i] = stage_q[i];
      stage_now[i].dropped = stage_q[i].dropped || stimulus_i.cancel[stage_q[i].bank];
    end
    stage_now[1].data = stimulus_i.rdata;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      presented_q <= '0;
      stage_q[0]  <= '0;
      stage_q[1]  <= '0;
      stage_q[2]  <= '0;
    end else begin
      held_q      <= read_presented && !stimulus_i.ready;
      presented_q <= presented;
      stage_q[0]  <= read_taken ? presented : '0;
      stage_q[1]  <= stage_now[0];
      stage_q[2]  <= stage_now[1];
    end
  end

  logic expected;

  assign expected = stage_now[2].valid && !stage_now[2].dropped;

`ifdef FORMAL

  // data only for reads not dropped, with bank, word and data
  always_comb begin
    if (rst_ni) begin
      assert (data_valid == expected);
      if (data_valid) assert (data.bank == stage_q[2].bank);
      if (data_valid) assert (data.word == BlockCoordWidth'(stage_q[2].word));
      if (data_valid) assert (data.data == word_t'(stage_q[2].data));
    end
  end

  // triggers
  always_comb begin
    if (rst_ni) begin
      cover (data_valid && stage_q[2].word != '0);
      cover (stage_now[2].valid && stage_now[2].dropped && stimulus_i.rvalid);
    end
  end

`else

  // data only for reads not dropped, with bank, word and data
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid == expected);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_valid |-> data.bank == stage_q[2].bank);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_valid |-> data.word == BlockCoordWidth'(stage_q[2].word));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_valid |-> data.data == word_t'(stage_q[2].data));

`endif

endmodule
