module tb_frame_memory
  import gfbc_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned Words = 1,
    parameter type mem_req_t = gfbc_mem_req_t,
    parameter type mem_rsp_t = gfbc_mem_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  mem_req_t req_i,
    output mem_rsp_t rsp_o
);

  typedef enum int {
    ReadyAlways,
    ReadyOneInEight,
    ReadyRandom,
    ReadyStall,
    ReadyScanStall
  } ready_mode_e;

  word_t           memory                   [Words];
  ready_mode_e     ready_mode = ReadyAlways;
  int unsigned     withhold_permille = 0;
  longint unsigned stall_start = 0;
  longint unsigned stall_length = 0;

  // stall placed by the sequence, "lead" clocks before the scan VSYNC of frame scan_stall_frame
  int              scan_stall_frame = -1;
  longint unsigned scan_stall_lead = 0;
  int unsigned     random_state = 1;
  longint unsigned clock_count = 0;

  // read return pipeline
  logic            read_taken = 1'b0;
  word_t           read_data = '0;

  // request seen in the clock before
  mem_req_t        last_req;
  logic            last_pending = 1'b0;

  // ready is withheld once hold_writes writes have been taken, to keep a write pending
  bit              hold_enable = 0;
  longint unsigned hold_writes = 0;

  // ready forced low by the sequence, except in the clock numbered pulse_cycle, in which it is
  // forced high whatever the ready mode asks
  bit              force_low = 0;
  longint unsigned pulse_cycle = 0;

  // rvalid with no read taken, in the clock numbered stray_cycle
  longint unsigned stray_cycle = 0;

  longint unsigned writes_taken = 0;
  longint unsigned reads_taken = 0;
  longint unsigned clocks_withheld = 0;

  initial begin
    rsp_o = '0;
    last_req = '0;
    for (int unsigned address = 0; address < Words; address++) memory[address] = '0;
  end

  function automatic void configure(string mode, int unsigned seed);
    string parameters;
    random_state = seed;
    if (mode == "always") ready_mode = ReadyAlways;
    else if (mode == "one_in_eight") ready_mode = ReadyOneInEight;
    else if (mode.substr(0, 10) == "stall_scan_") begin
      int numbers[$];
      int start;
      ready_mode = ReadyScanStall;
      parameters = mode.substr(11, mode.len() - 1);
      start = 0;
      for (int index = 0; index <= parameters.len(); index++)
      if (index == parameters.len() || parameters[index] == "_") begin
        if (index == start) fail($sformatf("bad ready mode %s", mode));
        numbers.push_back(parameters.substr(start, index - 1).atoi());
        start = index + 1;
      end
      if (numbers.size() != 3 || numbers[2] <= 0) fail($sformatf("bad ready mode %s", mode));
      scan_stall_frame = numbers[0];
      scan_stall_lead = longint'(numbers[1]);
      stall_length = longint'(numbers[2]);
    end else if (mode.substr(0, 6) == "random_") begin
      real probability;
      ready_mode  = ReadyRandom;
      parameters  = mode.substr(7, mode.len() - 1);
      probability = parameters.atoreal();
      if (probability < 0.0 || probability > 1.0) fail($sformatf("bad ready mode %s", mode));
      withhold_permille = int'(probability * 1000.0);
    end else if (mode.substr(0, 5) == "stall_") begin
      int separator;
      ready_mode = ReadyStall;
      parameters = mode.substr(6, mode.len() - 1);
      separator  = -1;
      for (int index = 0; index < parameters.len(); index++)
      if (parameters[index] == "_") separator = index;
      if (separator < 1 || separator == parameters.len() - 1)
        fail($sformatf("bad ready mode %s", mode));
      stall_start  = longint'(parameters.substr(0, separator - 1).atoi());
      stall_length = longint'(parameters.substr(separator + 1, parameters.len() - 1).atoi());
    end else fail($sformatf("unknown ready mode %s", mode));
  endfunction

  // ready high except where the sequence forces it low
  function automatic bit ready_held();
    return ready_mode == ReadyAlways || ready_mode == ReadyScanStall;
  endfunction

  function automatic longint unsigned stall_end();
    if (ready_mode == ReadyStall) return stall_start + stall_length;
    if (ready_mode == ReadyScanStall) return stall_length;
    return 0;
  endfunction

  task automatic load(string path);
    int fd;
    int count;
    word_t value;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    count = 0;
    forever begin
      if ($fscanf(fd, "%h\n", value) != 1) break;
      if (count < Words) memory[count] = value;
      count++;
    end
    $fclose(fd);
    if (count != Words) fail($sformatf("%s has %0d words, expected %0d", path, count, Words));
  endtask

  // ready for the next clock, counted in clocks since the first reset release
  function automatic logic next_ready(longint unsigned clock);
    case (ready_mode)
      ReadyAlways: return 1'b1;
      ReadyOneInEight: return (clock % 8) != 7;
      ReadyRandom: return (next_random(random_state) % 1000) >= withhold_permille;
      ReadyScanStall: return 1'b1;
      default: return !(clock >= stall_start && clock < stall_start + stall_length);
    endcase
  endfunction

  always @(posedge clk_i) begin
    logic taken;
    logic ready;
    mem_rsp_t response;
    taken = req_i.valid && rsp_o.ready && rst_ni;

    // request rules
    if (!rst_ni && req_i.valid) fail("memory request valid in reset");
    if (rst_ni && last_pending) begin
      if (!req_i.valid) fail("memory request withdrawn before it was taken");
      else if (req_i.write != last_req.write || req_i.addr != last_req.addr ||
               (req_i.write && req_i.wdata != last_req.wdata))
        fail($sformatf(
             "memory request changed before it was taken (addr %05h to %05h)",
             last_req.addr,
             req_i.addr
             ));
    end
    if (taken && 32'(req_i.addr) >= Words)
      fail($sformatf("memory address %05h out of range", req_i.addr));

    // read data two clocks after the take
    response.rvalid = read_taken;
    response.rdata  = read_taken ? read_data : word_t'({4{next_random(random_state)}});
    if (cycle + 1 == stray_cycle) response.rvalid = 1'b1;
    read_taken <= taken && !req_i.write;
    if (taken && !req_i.write) read_data <= memory[req_i.addr];

    if (taken && req_i.write) memory[req_i.addr] <= req_i.wdata;
    if (taken && req_i.write) writes_taken++;
    if (taken && !req_i.write) reads_taken++;

    last_req <= req_i;
    last_pending <= req_i.valid && !taken && rst_ni;

    if (rst_ni) clock_count++;
    ready = next_ready(clock_count);
    if (hold_enable && writes_taken >= hold_writes) ready = 1'b0;
    if (force_low) ready = cycle + 1 == pulse_cycle;
    response.ready = ready;
    rsp_o <= response;
    if (!ready) clocks_withheld++;
  end

endmodule
