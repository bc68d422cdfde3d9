module tb_apb_master
  import gfbc_pkg::*;
  import tb_pkg::*;
#(
    parameter type apb_req_t = gfbc_apb_req_t,
    parameter type apb_rsp_t = gfbc_apb_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);

  int unsigned transfers = 0;

  bit busy = 0;

  initial req_o = '0;

  // The simulator keeps the first of two nonblocking writes to req_o in one time step, which
  // would drop the setup phase of a transfer that follows another, so the bus idles at negedge.
  always @(negedge clk_i) if (!busy) req_o <= '0;

  // Setup phase, then an access phase that must complete after exactly wait_states clocks with
  // PREADY low. Only a transfer whose setup phase is in reset expects a wait state.
  task automatic transfer(bit write, logic [ApbAddrWidth-1:0] address,
                          logic [ApbDataWidth-1:0] write_data,
                          output logic [ApbDataWidth-1:0] read_data, output logic error,
                          input int unsigned wait_states = 0);
    apb_req_t request;
    busy = 1;
    request = '0;
    request.psel = 1'b1;
    request.pwrite = write;
    request.paddr = address;
    request.pwdata = write ? write_data : '0;
    req_o <= request;
    @(posedge clk_i);
    if (wait_states != 0 && rst_ni)
      fail($sformatf("apb setup phase to %03h was meant to be in reset", address));
    request.penable = 1'b1;
    req_o <= request;
    for (int unsigned clock = 0; clock < wait_states; clock++) begin
      @(posedge clk_i);
      if (rsp_i.pready !== 1'b0)
        fail($sformatf(
             "apb access to %03h with its setup phase in reset: pready %b in access clock %0d, expected %0d wait states",
             address,
             rsp_i.pready,
             clock,
             wait_states
             ));
    end
    @(posedge clk_i);
    if (!rst_ni) fail($sformatf("apb access to %03h during reset", address));
    if (rsp_i.pready !== 1'b1)
      fail($sformatf("apb access to %03h has a wait state (pready %b)", address, rsp_i.pready));
    read_data = rsp_i.prdata;
    error = rsp_i.pslverr;
    busy = 0;
    transfers++;
  endtask

  // a transfer whose access phase is cut by a reset, which must hold PREADY low
  task automatic transfer_into_reset(bit write, logic [ApbAddrWidth-1:0] address,
                                     logic [ApbDataWidth-1:0] write_data);
    apb_req_t request;
    busy = 1;
    request = '0;
    request.psel = 1'b1;
    request.pwrite = write;
    request.paddr = address;
    request.pwdata = write ? write_data : '0;
    req_o <= request;
    @(posedge clk_i);
    request.penable = 1'b1;
    req_o <= request;
    @(posedge clk_i);
    if (rst_ni) fail($sformatf("apb access to %03h was not cut by a reset", address));
    if (rsp_i.pready !== 1'b0)
      fail($sformatf("apb access to %03h completed in reset (pready %b)", address, rsp_i.pready));
    busy = 0;
  endtask

  task automatic write(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] data,
                       bit expect_error = 0, int unsigned wait_states = 0);
    logic [ApbDataWidth-1:0] unused;
    logic error;
    transfer(1'b1, address, data, unused, error, wait_states);
    if (error !== expect_error)
      fail($sformatf("apb write %03h: pslverr %b, expected %b", address, error, expect_error));
  endtask

  task automatic read(logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] data,
                      input bit expect_error = 0);
    logic error;
    transfer(1'b0, address, '0, data, error);
    if (error !== expect_error)
      fail($sformatf("apb read %03h: pslverr %b, expected %b", address, error, expect_error));
    if ($isunknown(data)) fail($sformatf("apb read %03h returned unknown bits", address));
  endtask

  task automatic read_check(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] expected,
                            logic [ApbDataWidth-1:0] mask = '1);
    logic [ApbDataWidth-1:0] data;
    read(address, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("apb read %03h: %08h, expected %08h (mask %08h)", address, data, expected, mask
           ));
  endtask

endmodule
