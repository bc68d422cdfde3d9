module tb_rp_apb_master
  import gfbc_reproject_pkg::*;
  import tb_rp_pkg::*;
#(
    parameter type apb_req_t = gfbc_reproject_apb_req_t,
    parameter type apb_rsp_t = gfbc_reproject_apb_rsp_t
) (
    input  logic     clk_i,
    input  longint   clock_i,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);

  typedef enum logic [1:0] {
    Idle,
    Setup,
    Access
  } phase_e;

  typedef struct {
    longint                  setup;
    bit                      write;
    logic [ApbAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] data;
    longint                  complete;
    bit                      error;
    logic [ApbDataWidth-1:0] read_data;
    logic [ApbDataWidth-1:0] mask;
  } transfer_t;

  int              script_file = 0;
  int              expect_file = 0;
  bit              loaded = 0;
  transfer_t       next;
  bit              next_valid = 0;
  transfer_t       current;
  phase_e          phase = Idle;
  longint unsigned transfers_read = 0;
  longint unsigned transfers_done = 0;
  longint unsigned transfers_expected = 0;
  longint unsigned reads_checked = 0;

  initial req_o = '0;

  function automatic void next_transfer();
    int count_script;
    int count_expect;
    transfer_t record;
    count_script =
        $fscanf(script_file, "%d %d %h %h\n", record.setup, record.write, record.addr, record.data);
    count_expect = $fscanf(expect_file, "%d %d %h %h\n", record.complete, record.error,
                           record.read_data, record.mask);
    next_valid = count_script == 4 && count_expect == 4;
    if (next_valid) begin
      if (record.setup < 0 || (transfers_read != 0 && record.setup <= next.complete) ||
          record.complete < record.setup + 1)
        fail(clock_i, $sformatf(
             "apb.txt: transfer %0d at clock %0d out of order or completing at %0d",
             transfers_read + 1,
             record.setup,
             record.complete
             ));
      transfers_read++;
      next = record;
      return;
    end
    if (count_script > 0 || count_expect > 0 || !$feof(script_file) || !$feof(expect_file))
      fail(clock_i, $sformatf(
           "apb.txt and apb_expect.txt disagree or do not parse at transfer %0d", transfers_read + 1
           ));
  endfunction

  task automatic load(longint unsigned transfers);
    transfers_expected = transfers;
    script_file = open_file("apb.txt");
    expect_file = open_file("apb_expect.txt");
    next_transfer();
    loaded = 1;
  endtask

  function automatic string describe(transfer_t transfer);
    if (transfer.write)
      return $sformatf(
          "apb write %03h data %08h set up at clock %0d",
          transfer.addr,
          transfer.data,
          transfer.setup
      );
    return $sformatf("apb read %03h set up at clock %0d", transfer.addr, transfer.setup);
  endfunction

  // request of clock t
  always @(posedge clk_i) begin
    #1;
    if (loaded) begin
      apb_req_t request;
      if (phase == Idle && next_valid && clock_i > next.setup)
        fail(clock_i, $sformatf("%s could not start in its clock", describe(next)));
      if (phase == Idle && next_valid && clock_i == next.setup) begin
        current = next;
        phase   = Setup;
        next_transfer();
      end else if (phase == Setup) begin
        phase = Access;
      end
      request = '0;
      if (phase != Idle) begin
        request.psel = 1'b1;
        request.penable = phase == Access;
        request.pwrite = current.write;
        request.paddr = current.addr;
        request.pwdata = current.write ? current.data : '0;
      end
      req_o = request;
    end
  end

  // response of clock t, sampled in the middle of the clock
  always @(negedge clk_i) begin
    if (loaded) begin
      if (phase == Access) begin
        if (rsp_i.pready === 1'b1) begin
          if (clock_i != current.complete)
            error(clock_i, $sformatf(
                  "%s: pready in clock %0d, expected in clock %0d",
                  describe(
                      current
                  ),
                  clock_i,
                  current.complete
                  ));
          if (rsp_i.pslverr !== current.error)
            error(clock_i, $sformatf(
                  "%s: pslverr %b, expected %b", describe(current), rsp_i.pslverr, current.error));
          if ((rsp_i.prdata & current.mask) !== (current.read_data & current.mask))
            error(clock_i, $sformatf(
                  "%s: prdata %08h, expected %08h under mask %08h",
                  describe(
                      current
                  ),
                  rsp_i.prdata,
                  current.read_data,
                  current.mask
                  ));
          if (!current.write && current.mask != 0) reads_checked++;
          transfers_done++;
          phase = Idle;
        end else if (clock_i >= current.complete) begin
          // the transfer is dropped so that the transfers after it keep their clocks
          error(clock_i, $sformatf(
                "%s: pready %b in clock %0d, where it must complete; transfer abandoned",
                describe(
                    current
                ),
                rsp_i.pready,
                clock_i
                ));
          transfers_done++;
          phase = Idle;
        end
      end else if (rsp_i.prdata !== '0 || rsp_i.pslverr !== 1'b0) begin
        error(clock_i, $sformatf(
              "prdata %08h pslverr %b outside an access phase", rsp_i.prdata, rsp_i.pslverr));
      end
    end
  end

  function automatic void finish(longint clocks);
    if (phase != Idle) fail(clocks, $sformatf("%s still open at the end", describe(current)));
    if (next_valid) fail(clocks, $sformatf("%s never started", describe(next)));
    if (transfers_done != transfers_expected)
      fail(clocks, $sformatf(
           "%0d transfers completed, args.txt says %0d", transfers_done, transfers_expected));
  endfunction

endmodule
