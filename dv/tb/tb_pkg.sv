package tb_pkg;

  import gfbc_pkg::*;

  // clocks in which the block is still in reset after rst_ni rises
  localparam int unsigned ResetLag = 1;

  string case_name = "unnamed";
  string stage = "start";
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  // settings as software programs them
  typedef struct {
    bit          in_enable;
    bit          scan_enable;
    int unsigned width;
    int unsigned height;
    int unsigned window_x0;
    int unsigned window_x1;
    int unsigned window_y0;
    int unsigned window_y1;
    int unsigned fill;
  } settings_t;

  // timing of one frame on either side
  typedef struct {
    int unsigned beats;
    int unsigned active_lines;
    int unsigned gaps;
    int unsigned slots;
    int unsigned h_blank;
    int unsigned v_sync;
    int unsigned v_back;
    int unsigned v_front;
  } frame_timing_t;

  function automatic void fail(string reason);
    errors++;
    $display("FAIL %s: %s", case_name, reason);
    $fatal(1, "test failed at cycle %0d in %s", cycle, stage);
  endfunction

  function automatic int unsigned div_up(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic int unsigned line_clocks(frame_timing_t timing);
    return timing.h_blank + timing.slots;
  endfunction

  function automatic int unsigned frame_lines(frame_timing_t timing);
    return timing.v_sync + timing.v_back + timing.active_lines + timing.v_front;
  endfunction

  // xorshift streams, one state per user so that streams stay independent
  function automatic int unsigned next_random(inout int unsigned state);
    if (state == 0) state = 32'h9e37_79b9;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned seed_stream(int unsigned seed, int unsigned stream);
    int unsigned state;
    state = seed * 32'h0101_0101 + stream * 32'h7f4a_7c15 + 1;
    void'(next_random(state));
    void'(next_random(state));
    return state;
  endfunction

endpackage
