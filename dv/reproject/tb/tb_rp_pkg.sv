package tb_rp_pkg;

  // mismatches printed before the run stops
  localparam int unsigned MaxReported = 20;

  string case_name = "unnamed";
  string case_dir = ".";
  int unsigned errors = 0;
  string first_error = "";
  bit verdict_given = 0;

  function automatic void verdict(bit passed, string reason = "");
    if (verdict_given) return;
    verdict_given = 1;
    if (passed) $display("PASS %s", case_name);
    else $display("FAIL %s: %s", case_name, reason);
  endfunction

  // a broken file or an impossible state ends the run at once
  function automatic void fail(longint clock, string reason);
    $display("error at clock %0d: %s", clock, reason);
    verdict(0, reason);
    $fatal(1, "run stopped at clock %0d", clock);
  endfunction

  // a mismatch is counted and printed, and the run goes on until MaxReported
  function automatic void error(longint clock, string reason);
    errors++;
    if (errors == 1) first_error = $sformatf("clock %0d: %s", clock, reason);
    $display("mismatch at clock %0d: %s", clock, reason);
    if (errors >= MaxReported)
      fail(clock, $sformatf("%0d mismatches, first at %s", errors, first_error));
  endfunction

  function automatic int open_file(string name);
    int fd;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) fail(-1, $sformatf("cannot open %s/%s", case_dir, name));
    return fd;
  endfunction

  function automatic string channel_name(int unsigned channel);
    case (channel)
      0: return "red";
      1: return "green";
      default: return "blue";
    endcase
  endfunction

endpackage
