module formal_arbiter_env
  import gfbc_pkg::*;
  import formal_arbiter_pkg::*;
#(
    parameter  int unsigned Depth      = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  stimulus_t                      stimulus_i,
    output logic                           overrun_o,
    output logic                           fetch_ready_o,
    output logic                           data_valid_o,
    output fetch_data_t                    data_o,
    output gfbc_mem_req_t                  mem_req_o,
    output logic                           write_taken_o,
    output logic                           read_taken_o,
    output logic                           write_accepted_o,
    output logic          [CountWidth-1:0] pending_o
);

  localparam gfbc_cfg_t FormalCfg = '{
      pixels_per_clk: GfbcCfgDefault.pixels_per_clk,
      lloyd_iters: GfbcCfgDefault.lloyd_iters,
      max_width: GfbcCfgDefault.max_width,
      max_height: GfbcCfgDefault.max_height,
      write_fifo_depth: Depth
  };

  typedef logic [CountWidth-1:0] count_t;

  // narrow stimulus widened to the port types
  write_t        write;
  fetch_cmd_t    fetch;
  gfbc_mem_rsp_t mem_rsp;

  always_comb begin
    write = '0;
    write.addr[1:0] = stimulus_i.write_address;
    write.data[1:0] = stimulus_i.write_data;

    fetch = '0;
    fetch.bank = stimulus_i.fetch_bank;
    fetch.base[MemAddrWidth-1] = stimulus_i.fetch_bank;
    fetch.base[1:0] = stimulus_i.fetch_base;
    fetch.count[2:0] = stimulus_i.fetch_count;

    mem_rsp = '0;
    mem_rsp.ready = stimulus_i.ready;
    mem_rsp.rvalid = stimulus_i.rvalid;
    mem_rsp.rdata[1:0] = stimulus_i.rdata;
  end

  gfbc_arbiter #(
      .Cfg(FormalCfg)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_valid_i(stimulus_i.write_valid),
      .write_i      (write),
      .overrun_o    (overrun_o),
      .fetch_valid_i(stimulus_i.fetch_valid),
      .fetch_ready_o(fetch_ready_o),
      .fetch_i      (fetch),
      .cancel_i     (stimulus_i.cancel),
      .data_valid_o (data_valid_o),
      .data_o       (data_o),
      .mem_req_o    (mem_req_o),
      .mem_rsp_i    (mem_rsp)
  );

  // handshakes
  count_t pending_q;

  assign write_taken_o    = mem_req_o.valid && mem_req_o.write && stimulus_i.ready;
  assign read_taken_o     = mem_req_o.valid && !mem_req_o.write && stimulus_i.ready;
  assign write_accepted_o = stimulus_i.write_valid && (pending_q != count_t'(Depth));
  assign pending_o        = pending_q;

  // words accepted and not yet taken, at the start of the clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pending_q <= '0;
    else pending_q <= pending_q + count_t'(write_accepted_o) - count_t'(write_taken_o);
  end

  // The block stays in reset for one clock after rst_ni rises, and the units that drive the
  // write and fetch ports are in reset with it, so nothing is offered in that clock.
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // memory and decoder behaviour
  logic             fetch_waiting_q;
  fetch_cmd_t       fetch_q;
  logic       [1:0] read_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_waiting_q <= 1'b0;
      fetch_q         <= '0;
      read_age_q      <= '0;
    end else begin
      fetch_waiting_q <= stimulus_i.fetch_valid && !fetch_ready_o;
      fetch_q         <= fetch;
      read_age_q      <= {read_age_q[0], read_taken_o};
    end
  end

`ifdef FORMAL

  // environment
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni && fetch_waiting_q) assume (stimulus_i.fetch_valid && fetch == fetch_q);
    if (rst_ni && read_age_q[1]) assume (stimulus_i.rvalid);
    if (!live_q) assume (!stimulus_i.write_valid && !stimulus_i.fetch_valid);
  end

`else

  // environment
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_waiting_q |-> stimulus_i.fetch_valid && fetch == fetch_q);
  assume property (@(posedge clk_i) disable iff (!rst_ni) read_age_q[1] |-> stimulus_i.rvalid);
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !live_q |-> !stimulus_i.write_valid && !stimulus_i.fetch_valid);

`endif

endmodule
