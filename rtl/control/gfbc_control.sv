module gfbc_control
  import gfbc_pkg::*;
#(
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault,
    parameter type apb_req_t = gfbc_apb_req_t,
    parameter type apb_rsp_t = gfbc_apb_rsp_t
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  apb_req_t        apb_req_i,
    output apb_rsp_t        apb_rsp_o,
    input  logic            vid_vsync_i,
    input  logic            scan_vsync_i,
    output input_settings_t input_settings_o,
    output scan_settings_t  scan_settings_o,
    input  logic            geometry_error_i,
    input  logic            overrun_i,
    input  logic            underrun_i,
    output logic            irq_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned FrameCountWidth = 32;
  localparam int unsigned EventCountWidth = 16;
  localparam int unsigned ByteLaneWidth = 2;
  localparam int unsigned WordAddrWidth = ApbAddrWidth - ByteLaneWidth;
  localparam logic [ByteLaneWidth-1:0] AlignedLane = '0;

  // register fields
  localparam int unsigned LowField = 0;
  localparam int unsigned HighField = 16;
  localparam int unsigned ConfigFieldWidth = 4;
  localparam int unsigned ConfigPpcField = 0;
  localparam int unsigned ConfigItersField = 4;
  localparam int unsigned ConfigDepthField = 8;
  localparam int unsigned ConfigDepthWidth = 8;
  localparam int unsigned CtrlInputEnable = 0;
  localparam int unsigned CtrlScanEnable = 1;
  localparam int unsigned CommitLinked = 0;
  localparam int unsigned CommitNow = 1;

  // copies of the load enables of the wide settings copies
  localparam int unsigned LoadCopies = 2;

  localparam logic [SizeWidth-1:0] MaxWidth = SizeWidth'(Cfg.max_width);
  localparam logic [SizeWidth-1:0] MaxHeight = SizeWidth'(Cfg.max_height);
  localparam logic [SizeWidth-1:0] MinSize = SizeWidth'(1);
  localparam logic [BlockCoordWidth-1:0] WindowLowReset = '0;
  localparam logic [BlockCoordWidth-1:0] WindowHighReset = '1;

  typedef logic [FrameCountWidth-1:0] frame_count_t;
  typedef logic [EventCountWidth-1:0] event_count_t;
  typedef logic [StatusEvents-1:0] status_events_t;

  typedef struct packed {
    logic input_enable;
    logic scan_enable;
    logic [SizeWidth-1:0] width;
    logic [SizeWidth-1:0] height;
    logic [BlockCoordWidth-1:0] window_x0;
    logic [BlockCoordWidth-1:0] window_x1;
    logic [BlockCoordWidth-1:0] window_y0;
    logic [BlockCoordWidth-1:0] window_y1;
    pixel_t fill;
  } settings_t;

  localparam settings_t SettingsReset = '{
      input_enable: 1'b0,
      scan_enable: 1'b0,
      width: MaxWidth,
      height: MaxHeight,
      window_x0: WindowLowReset,
      window_x1: WindowHighReset,
      window_y0: WindowLowReset,
      window_y1: WindowHighReset,
      fill: '0
  };

  localparam int unsigned SettingsWidth = $bits(settings_t);
  localparam int unsigned InputSettingsWidth = $bits(input_settings_t);
  localparam int unsigned CommitSlice = ceil_div(SettingsWidth, LoadCopies);
  localparam int unsigned InputSlice = ceil_div(InputSettingsWidth, LoadCopies);

  // each view reads only the fields of its own side
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic input_settings_t input_view(settings_t settings);
    input_settings_t view;
    view.enable = settings.input_enable;
    view.width = settings.width;
    view.height = settings.height;
    view.window_x0 = settings.window_x0;
    view.window_x1 = settings.window_x1;
    view.window_y0 = settings.window_y0;
    view.window_y1 = settings.window_y1;
    return view;
  endfunction

  function automatic scan_settings_t scan_view(settings_t settings);
    scan_settings_t view;
    view.enable = settings.scan_enable;
    view.width  = settings.width;
    view.height = settings.height;
    view.fill   = settings.fill;
    return view;
  endfunction

  function automatic logic [SizeWidth-1:0] clamp_size(logic [SizeWidth-1:0] value,
                                                      logic [SizeWidth-1:0] limit);
    if (value < MinSize) begin
      return MinSize;
    end
    if (value > limit) begin
      return limit;
    end
    return value;
  endfunction

  logic ready_q;

  logic vid_vsync_q;
  logic scan_vsync_q;
  logic input_vsync_edge;
  logic scan_vsync_edge;

  settings_t pending_q;
  settings_t committed_q;
  scan_settings_t staging_q;
  input_settings_t input_active_q;
  scan_settings_t scan_active_q;
  logic input_armed_q;
  logic scan_armed_q;
  logic linked_q;

  status_events_t status_q;
  status_events_t status_set;
  status_events_t status_d;
  status_events_t irq_enable_d;
  logic irq_q;
  status_events_t status_clear;
  status_events_t irq_enable_q;

  frame_count_t input_frames_q;
  frame_count_t scan_frames_q;
  event_count_t underruns_q;
  event_count_t overruns_q;

  logic access;
  logic write_access;
  logic [WordAddrWidth-1:0] word_addr;
  logic mapped;
  logic writable;
  logic access_error;
  logic response_load;
  logic read_q;
  logic error_q;
  logic [WordAddrWidth-1:0] read_word_q;
  logic [ApbDataWidth-1:0] read_value;
  // reserved bits ignore writes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ApbDataWidth-1:0] wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  logic ctrl_write;
  logic frame_size_write;
  logic window_x_write;
  logic window_y_write;
  logic fill_write;
  logic commit_write;
  logic status_write;
  logic irq_enable_write;

  logic commit_linked;
  logic commit_now;
  logic commit_setup;
  logic [LoadCopies-1:0] commit_load_q;
  logic input_load;
  logic [LoadCopies-1:0] input_waiting_q;
  input_settings_t input_committed;
  logic link_load;
  logic scan_load;

  // apb access decode
  assign access = apb_req_i.psel && apb_req_i.penable && ready_q;
  assign write_access = access && apb_req_i.pwrite;
  assign response_load = apb_req_i.psel && !(apb_req_i.penable && ready_q);
  assign word_addr = apb_req_i.paddr[ApbAddrWidth-1:ByteLaneWidth];
  assign wdata = apb_req_i.pwdata;

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b0;
    case ({
      word_addr, AlignedLane
    })
      RegId, RegConfig, RegMaxSize: ;
      RegInputFrames, RegScanFrames, RegUnderruns, RegOverruns: ;
      RegCtrl, RegFrameSize, RegWindowX, RegWindowY, RegFill: begin
        writable = 1'b1;
      end
      RegCommit, RegStatus, RegIrqEnable: begin
        writable = 1'b1;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
  end

  assign access_error = !mapped || (apb_req_i.pwrite && !writable);

  // response registers
  // the address and outcome are registered in the setup phase to keep apb_req_i off apb_rsp_o,
  // and an access phase held by pready after reset loads them as well
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      error_q <= 1'b0;
      read_word_q <= '0;
    end else begin
      read_q  <= response_load && !apb_req_i.pwrite && !access_error;
      error_q <= response_load && access_error;
      if (response_load) begin
        read_word_q <= word_addr;
      end
    end
  end

  // read data
  always_comb begin
    read_value = '0;
    case ({
      read_word_q, AlignedLane
    })
      RegId: begin
        read_value = BlockId;
      end
      RegConfig: begin
        read_value[ConfigPpcField+:ConfigFieldWidth]   = ConfigFieldWidth'(Cfg.pixels_per_clk);
        read_value[ConfigItersField+:ConfigFieldWidth] = ConfigFieldWidth'(Cfg.lloyd_iters);
        read_value[ConfigDepthField+:ConfigDepthWidth] = ConfigDepthWidth'(Cfg.write_fifo_depth);
      end
      RegMaxSize: begin
        read_value[LowField+:SizeWidth]  = MaxWidth;
        read_value[HighField+:SizeWidth] = MaxHeight;
      end
      RegCtrl: begin
        read_value[CtrlInputEnable] = pending_q.input_enable;
        read_value[CtrlScanEnable]  = pending_q.scan_enable;
      end
      RegFrameSize: begin
        read_value[LowField+:SizeWidth]  = pending_q.width;
        read_value[HighField+:SizeWidth] = pending_q.height;
      end
      RegWindowX: begin
        read_value[LowField+:BlockCoordWidth]  = pending_q.window_x0;
        read_value[HighField+:BlockCoordWidth] = pending_q.window_x1;
      end
      RegWindowY: begin
        read_value[LowField+:BlockCoordWidth]  = pending_q.window_y0;
        read_value[HighField+:BlockCoordWidth] = pending_q.window_y1;
      end
      RegFill: begin
        read_value[LowField+:PixelWidth] = pending_q.fill;
      end
      RegStatus: begin
        read_value[StatusEvents-1:0] = status_q;
        read_value[StatusInputArmed] = input_armed_q;
        read_value[StatusScanArmed] = scan_armed_q;
        read_value[StatusLinked] = linked_q;
      end
      RegIrqEnable: begin
        read_value[StatusEvents-1:0] = irq_enable_q;
      end
      RegInputFrames: begin
        read_value = input_frames_q;
      end
      RegScanFrames: begin
        read_value = scan_frames_q;
      end
      RegUnderruns: begin
        read_value[EventCountWidth-1:0] = underruns_q;
      end
      RegOverruns: begin
        read_value[EventCountWidth-1:0] = overruns_q;
      end
      default: ;
    endcase
  end

  // apb response
  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = ready_q;
    apb_rsp_o.pslverr = error_q;
    apb_rsp_o.prdata = read_q ? read_value : '0;
  end

  // register write strobes
  always_comb begin
    ctrl_write = 1'b0;
    frame_size_write = 1'b0;
    window_x_write = 1'b0;
    window_y_write = 1'b0;
    fill_write = 1'b0;
    commit_write = 1'b0;
    status_write = 1'b0;
    irq_enable_write = 1'b0;
    if (write_access && !access_error) begin
      case ({
        word_addr, AlignedLane
      })
        RegCtrl: ctrl_write = 1'b1;
        RegFrameSize: frame_size_write = 1'b1;
        RegWindowX: window_x_write = 1'b1;
        RegWindowY: window_y_write = 1'b1;
        RegFill: fill_write = 1'b1;
        RegCommit: commit_write = 1'b1;
        RegStatus: status_write = 1'b1;
        RegIrqEnable: irq_enable_write = 1'b1;
        default: ;
      endcase
    end
  end

  // pready
  // cleared by rst_ni directly to drop pready in the clock it falls, and loaded from the reset
  // stage to spare a setup phase in the first clock after reset a wait state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= rst_n;
    end
  end

  // vsync edge detectors
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      vid_vsync_q  <= 1'b0;
      scan_vsync_q <= 1'b0;
    end else begin
      vid_vsync_q  <= vid_vsync_i;
      scan_vsync_q <= scan_vsync_i;
    end
  end

  assign input_vsync_edge = vid_vsync_i && !vid_vsync_q;
  assign scan_vsync_edge  = scan_vsync_i && !scan_vsync_q;

  // pending copy
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= SettingsReset;
    end else begin
      if (ctrl_write) begin
        pending_q.input_enable <= wdata[CtrlInputEnable];
        pending_q.scan_enable  <= wdata[CtrlScanEnable];
      end
      if (frame_size_write) begin
        pending_q.width  <= clamp_size(wdata[LowField+:SizeWidth], MaxWidth);
        pending_q.height <= clamp_size(wdata[HighField+:SizeWidth], MaxHeight);
      end
      if (window_x_write) begin
        pending_q.window_x0 <= wdata[LowField+:BlockCoordWidth];
        pending_q.window_x1 <= wdata[HighField+:BlockCoordWidth];
      end
      if (window_y_write) begin
        pending_q.window_y0 <= wdata[LowField+:BlockCoordWidth];
        pending_q.window_y1 <= wdata[HighField+:BlockCoordWidth];
      end
      if (fill_write) begin
        pending_q.fill <= wdata[LowField+:PixelWidth];
      end
    end
  end

  // commit and vsync loads
  // a commit in the clock of a vsync leaves that vsync with the older committed set
  assign commit_now = commit_write && wdata[CommitNow];
  assign commit_linked = commit_write && wdata[CommitLinked] && !wdata[CommitNow];
  assign input_load = input_vsync_edge && input_armed_q;
  assign link_load = input_load && linked_q;
  assign scan_load = scan_vsync_edge && scan_armed_q;

  // committed copy
  // decoded in the setup phase to keep the apb inputs off the load enables, which relies on
  // paddr, pwrite and pwdata holding into the access phase
  assign commit_setup = response_load && apb_req_i.pwrite &&
      {word_addr, AlignedLane} == RegCommit &&
      (wdata[CommitLinked] || wdata[CommitNow]);

  for (genvar copy = 0; copy < LoadCopies; copy++) begin : gen_commit
    localparam int unsigned Low = copy * CommitSlice;
    localparam int unsigned Width = copy == LoadCopies - 1 ? SettingsWidth - Low : CommitSlice;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        commit_load_q[copy] <= 1'b0;
      end else begin
        commit_load_q[copy] <= commit_setup;
      end
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        committed_q[Low+:Width] <= SettingsReset[Low+:Width];
      end else if (commit_load_q[copy]) begin
        committed_q[Low+:Width] <= pending_q[Low+:Width];
      end
    end
  end

  // scan staging copy, where commit_now wins over a link load as the newer set
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= scan_view(SettingsReset);
    end else if (commit_now) begin
      staging_q <= scan_view(pending_q);
    end else if (link_load) begin
      staging_q <= scan_view(committed_q);
    end
  end

  // input active copy
  // armed and vsync low are registered a clock ahead in each slice to leave one gate between
  // vid_vsync_i and the enables
  localparam input_settings_t InputReset = input_view(SettingsReset);

  assign input_committed = input_view(committed_q);

  for (genvar copy = 0; copy < LoadCopies; copy++) begin : gen_input
    localparam int unsigned Low = copy * InputSlice;
    localparam int unsigned Width = copy == LoadCopies - 1 ? InputSettingsWidth - Low : InputSlice;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        input_waiting_q[copy] <= 1'b0;
      end else begin
        input_waiting_q[copy] <= !vid_vsync_i && (commit_linked || commit_now || input_armed_q);
      end
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        input_active_q[Low+:Width] <= InputReset[Low+:Width];
      end else if (vid_vsync_i && input_waiting_q[copy]) begin
        input_active_q[Low+:Width] <= input_committed[Low+:Width];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= scan_view(SettingsReset);
    end else if (scan_load) begin
      scan_active_q <= staging_q;
    end
  end

  // armed flags and link
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      input_armed_q <= 1'b0;
      scan_armed_q  <= 1'b0;
      linked_q      <= 1'b0;
    end else begin
      if (commit_linked || commit_now) begin
        input_armed_q <= 1'b1;
      end else if (input_vsync_edge) begin
        input_armed_q <= 1'b0;
      end

      if (commit_now || link_load) begin
        scan_armed_q <= 1'b1;
      end else if (scan_vsync_edge) begin
        scan_armed_q <= 1'b0;
      end

      if (commit_linked) begin
        linked_q <= 1'b1;
      end else if (commit_now || link_load) begin
        linked_q <= 1'b0;
      end
    end
  end

  assign input_settings_o = input_active_q;
  assign scan_settings_o = scan_active_q;

  // sticky status
  assign status_set[StatusUnderrun] = underrun_i;
  assign status_set[StatusOverrun] = overrun_i;
  assign status_set[StatusGeometry] = geometry_error_i;
  assign status_set[StatusInputFrame] = input_vsync_edge;
  assign status_set[StatusScanFrame] = scan_vsync_edge;
  assign status_clear = status_write ? wdata[StatusEvents-1:0] : '0;

  assign status_d = (status_q & ~status_clear) | status_set;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  // interrupt
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write) begin
      irq_enable_q <= wdata[StatusEvents-1:0];
    end
  end

  // irq flop, cleared by rst_ni directly and loaded from the next status and enable to add no lag
  assign irq_enable_d = irq_enable_write ? wdata[StatusEvents-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= rst_n && |(status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // counters
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      input_frames_q <= '0;
      scan_frames_q  <= '0;
    end else begin
      if (input_vsync_edge) begin
        input_frames_q <= input_frames_q + frame_count_t'(1);
      end
      if (scan_vsync_edge) begin
        scan_frames_q <= scan_frames_q + frame_count_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      underruns_q <= '0;
      overruns_q  <= '0;
    end else begin
      if (underrun_i && (underruns_q != '1)) begin
        underruns_q <= underruns_q + event_count_t'(1);
      end
      if (overrun_i && (overruns_q != '1)) begin
        overruns_q <= overruns_q + event_count_t'(1);
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  logic apb_setup;
  assign apb_setup = apb_req_i.psel && !apb_req_i.penable;

  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  ApbEnableWithSelect :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    apb_req_i.penable |-> apb_req_i.psel);

  ApbSetupThenAccess :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    apb_setup |=> apb_req_i.psel && apb_req_i.penable);

  ApbAccessStable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    apb_setup |=> $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite)
      && $stable(apb_req_i.pwdata));

  ReadyKnown :
  assert property (@(posedge clk_i)
    !$isunknown(apb_rsp_o.pready));

  ReadyLowInReset :
  assert property (@(posedge clk_i)
    !rst_ni || !rst_n |-> !apb_rsp_o.pready);

  IrqFollowsStatus :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    irq_o == |(status_q & irq_enable_q));

  IrqLowInReset :
  assert property (@(posedge clk_i)
    !rst_ni || !rst_n |-> !irq_o);

  InputArmedFallsAtVsync :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    $fell(input_armed_q) |-> $past(input_vsync_edge));

  ScanArmedFallsAtVsync :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    $fell(scan_armed_q) |-> $past(scan_vsync_edge));

  LinkedOnlyWhileArmed :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    linked_q |-> input_armed_q);

  InputSettingsOnlyAtVsync :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !$stable(input_active_q) |-> $past(input_load));

  ScanSettingsOnlyAtVsync :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !$stable(scan_active_q) |-> $past(scan_load));

  StatusSetWins :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    status_set != '0 |=> (status_q & $past(status_set)) == $past(status_set));

  UnderrunsSaturate :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    underruns_q == '1 |=> underruns_q == '1);

  OverrunsSaturate :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    overruns_q == '1 |=> overruns_q == '1);

  SettingsKnown :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !$isunknown(input_settings_o) && !$isunknown(scan_settings_o));

  ApbAccessAfterSetup :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    access |-> $past(response_load));

  ResponseOnlyInAccess :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (read_q || error_q) |-> access);

  CommitCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    commit_load_q == {LoadCopies{commit_linked || commit_now}});

  CommittedOnlyAtCommit :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !$stable(committed_q) |-> $past(commit_linked || commit_now));

  StagingOnlyAtCommitOrLink :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !$stable(staging_q) |-> $past(commit_now || link_load));

  InputCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (input_waiting_q & {LoadCopies{vid_vsync_i}}) == {LoadCopies{input_load}});

  ResponseMatchesDecode :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    access |-> (error_q == access_error) && (read_q == (!apb_req_i.pwrite && !access_error))
      && (read_word_q == word_addr));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
