module formal_rp_fetch_order
  import gfbc_reproject_pkg::*;
#(
    parameter int unsigned Requests = 20
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic       [   Requests-1:0] request_i,
    input bank_addr_t [   Requests-1:0] addr_i,
    input logic       [   Requests-1:0] parity_i,
    input logic                         forced_i,
    input logic       [WindowWords-1:0] pop_i
);

  localparam int unsigned Parities = WindowWords;
  localparam int unsigned SequenceWidth = 3;

  typedef logic [SequenceWidth-1:0] sequence_t;

  // tag of a read in the data the ring returns for it
  typedef struct packed {
    logic parity;
    sequence_t number;
  } tag_t;

  logic [Requests-1:0] grant;
  logic issue;
  ring_read_t read;
  ring_data_t data;
  word_t [Parities-1:0] head;

  gfbc_reproject_fetch_bank #(
      .Requests(Requests)
  ) u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request_i),
      .addr_i   (addr_i),
      .parity_i (parity_i),
      .grant_o  (grant),
      .issue_o  (issue),
      .read_o   (read),
      .data_i   (data),
      .forced_i (forced_i),
      .pop_i    (pop_i),
      .head_o   (head)
  );

  // requests of the clock before, which the grant of this clock indexes
  logic [Requests-1:0] request_q;
  bank_addr_t [Requests-1:0] addr_q;
  logic [Requests-1:0] parity_q;
  bank_addr_t granted_addr;
  logic granted_parity;

  always_ff @(posedge clk_i) begin
    request_q <= request_i;
    addr_q <= addr_i;
    parity_q <= parity_i;
  end

  always_comb begin
    granted_addr   = '0;
    granted_parity = 1'b0;
    for (int index = 0; index < Requests; index++) begin
      if (grant[index]) begin
        granted_addr   = granted_addr | addr_q[index];
        granted_parity = granted_parity | parity_q[index];
      end
    end
  end

  // each read is numbered in issue order within its parity, and the ring returns the number
  sequence_t [Parities-1:0] issued_q;
  sequence_t [Parities-1:0] popped_q;
  logic ring_valid_q;
  tag_t ring_tag_q;
  tag_t [Parities-1:0] head_tag;
  tag_t [Parities-1:0] expected_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      popped_q <= '0;
      ring_valid_q <= 1'b0;
    end else begin
      ring_valid_q <= issue;
      if (issue) issued_q[granted_parity] <= issued_q[granted_parity] + 1'b1;
      for (int parity = 0; parity < Parities; parity++) begin
        if (pop_i[parity]) popped_q[parity] <= popped_q[parity] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ring_tag_q <= '{parity: granted_parity, number: issued_q[granted_parity]};
  end

  always_comb begin
    data = '0;
    data.valid = ring_valid_q;
    data.data[$bits(tag_t)-1:0] = ring_tag_q;
    for (int parity = 0; parity < Parities; parity++) begin
      head_tag[parity] = head[parity][$bits(tag_t)-1:0];
      expected_tag[parity] = '{parity: 1'(parity), number: popped_q[parity]};
    end
  end

  logic grant_legal;
  logic read_legal;
  logic [Parities-1:0] word_ready;
  logic [Parities-1:0] pop_in_order;

  assign grant_legal = (grant & (grant - 1'b1)) == '0 && (grant & ~request_q) == '0;
  assign read_legal = read.valid == issue && (!issue || (grant != '0 && !forced_i &&
      read.addr == granted_addr));

  for (genvar parity = 0; parity < Parities; parity++) begin : gen_parity
    assign word_ready[parity]   = !u_bank.empty[parity] || u_bank.push[parity];
    assign pop_in_order[parity] = !pop_i[parity] || head_tag[parity] == expected_tag[parity];
  end

`ifdef FORMAL

  // environment
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    for (int parity = 0; parity < Parities; parity++) begin
      if (pop_i[parity]) assume (word_ready[parity]);
    end
  end

  // reads go out as granted and their words come back in issue order
  always_comb begin
    if (started_q && rst_ni) begin
      assert (grant_legal);
      assert (read_legal);
      assert (pop_in_order[0]);
      assert (pop_in_order[1]);
    end
  end

  // triggers
  always_comb begin
    if (started_q && rst_ni) begin
      cover (pop_i[0] && popped_q[0] == sequence_t'(5));
      cover (pop_i == '1 && u_bank.outstanding_q == 3'd4 && forced_i);
    end
  end

`else

  // reads go out as granted and their words come back in issue order
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_legal);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read.valid |-> !forced_i && grant != '0 && read.addr == granted_addr);
  assert property (@(posedge clk_i) disable iff (!rst_ni) read.valid == issue);
  for (genvar parity = 0; parity < Parities; parity++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i[parity] |-> head_tag[parity] == expected_tag[parity]);
  end

  // triggers
  cover property (@(posedge clk_i) disable iff (!rst_ni) pop_i[0] && popped_q[0] == 3'd5);

`endif

endmodule
