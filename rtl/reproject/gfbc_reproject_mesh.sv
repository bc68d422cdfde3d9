module gfbc_reproject_mesh
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // requesters
    input mesh_access_t access_i,
    input mesh_read_t   read_i,

    // read data
    output mesh_entry_t entry_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Entries = mesh_entries(Cfg);
  localparam int unsigned Banks = mesh_banks(Cfg);
  localparam int unsigned EntryAddrWidth = $clog2(MeshBankDepth);
  localparam int unsigned BankIndexWidth = MeshAddrWidth - EntryAddrWidth;

  typedef logic [BankIndexWidth-1:0] bank_index_t;
  typedef logic [EntryAddrWidth-1:0] entry_addr_t;

  logic        request;
  logic        write;
  mesh_addr_t  addr;
  bank_index_t bank;
  logic        read_q;
  bank_index_t read_bank_q;
  bank_index_t entry_bank_q;
  mesh_entry_t bank_data    [Banks];
  mesh_entry_t bank_data_q  [Banks];
  mesh_entry_t entry;

  // the two requesters are never active in the same clock
  assign request = access_i.valid || read_i.valid;
  assign write = access_i.valid && access_i.write;
  assign addr = access_i.valid ? access_i.addr : read_i.addr;
  assign bank = addr[MeshAddrWidth-1:EntryAddrWidth];

  for (genvar index = 0; index < Banks; index++) begin : gen_bank
    gfbc_ram_sp #(
        .Depth(MeshBankDepth),
        .Width(MeshEntryWidth)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (request && bank == bank_index_t'(index)),
        .write_i(write),
        .addr_i (entry_addr_t'(addr)),
        .wdata_i(access_i.data),
        .wmask_i('1),
        .rdata_o(bank_data[index])
    );
  end

  // bank of the read in flight
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_q       <= 1'b0;
      read_bank_q  <= '0;
      entry_bank_q <= '0;
    end else begin
      read_q <= request && !write;
      if (request && !write) begin
        read_bank_q <= bank;
      end
      if (read_q) begin
        entry_bank_q <= read_bank_q;
      end
    end
  end

  // The macro output is registered before the bank select, because its access time leaves too
  // little of the clock for the select and the logic behind it.
  always_ff @(posedge clk_i) begin
    for (int index = 0; index < Banks; index++) begin
      if (read_q && read_bank_q == bank_index_t'(index)) begin
        bank_data_q[index] <= bank_data[index];
      end
    end
  end

  always_comb begin
    entry = '0;
    for (int index = 0; index < Banks; index++) begin
      if (entry_bank_q == bank_index_t'(index)) begin
        entry = bank_data_q[index];
      end
    end
  end

  assign entry_o = entry;

  // configuration checks
  if (Banks > (1 << BankIndexWidth)) begin : gen_bad_banks
    $error("gfbc_reproject_mesh: vertex table exceeds the entry address");
  end

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  RequestersExclusive :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(access_i.valid && read_i.valid));

  AccessInTable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    access_i.valid |-> 32'(access_i.addr) < Entries);

  ReadInTable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    read_i.valid |-> 32'(read_i.addr) < Entries);

  // the macro output holds read data only in the clock after a read
  // verilog_format: off
  CaptureAfterRead :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    read_q |-> $past(request && !write) && read_bank_q == $past(bank));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
