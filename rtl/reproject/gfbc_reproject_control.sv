module gfbc_reproject_control
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault,
    parameter type apb_req_t = gfbc_reproject_apb_req_t,
    parameter type apb_rsp_t = gfbc_reproject_apb_rsp_t
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  apb_req_t                               apb_req_i,
    output apb_rsp_t                               apb_rsp_o,
    input  logic                                   in_frame_i,
    input  logic                                   frame_start_i,
    input  logic                                   line_start_i,
    output frame_settings_t                        settings_o,
    output frame_size_t                            frame_size_o,
    output pose_t                                  pose_o,
    output mesh_access_t                           mesh_o,
    input  mesh_entry_t                            mesh_entry_i,
    input  logic            [RangePixelsWidth-1:0] range_pixels_i,
    input  logic                                   window_error_i,
    input  logic                                   late_i,
    input  logic                                   geometry_error_i,
    input  logic                                   pose_error_i,
    output logic                                   irq_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned ByteLaneWidth = 2;
  localparam int unsigned WordAddrWidth = ApbAddrWidth - ByteLaneWidth;
  localparam int unsigned PoseIndexWidth = $clog2(PoseRegisters);
  localparam int unsigned CoefSignWidth = ApbDataWidth - CoefWidth;
  localparam logic [ByteLaneWidth-1:0] AlignedLane = '0;

  localparam size_t MaxWidth = size_t'(Cfg.max_width);
  localparam size_t MaxHeight = size_t'(Cfg.max_height);
  localparam size_t WidthLow = size_t'(MinWidth);
  localparam size_t HeightLow = size_t'(MinHeight);
  localparam mesh_addr_t MeshEntries = mesh_addr_t'(mesh_entries(Cfg));
  localparam logic [WordAddrWidth-1:0] PoseFirstWord = RegPose0[ApbAddrWidth-1:ByteLaneWidth];
  localparam logic [WordAddrWidth-1:0] PoseLastWord = RegPose8[ApbAddrWidth-1:ByteLaneWidth];
  localparam logic [OutLineWidth-1:0] OutLineLast = '1;
  localparam counter_t CounterLast = '1;

  // pose slices, each with its own commit load and frame select
  localparam int unsigned PoseBits = $bits(pose_t);
  localparam int unsigned PoseSlices = 4;
  localparam int unsigned PoseSliceBits = (PoseBits + PoseSlices - 1) / PoseSlices;
  localparam int unsigned PoseTopSlice = PoseSlices - 1;
  localparam int unsigned PoseTopLow = PoseTopSlice * PoseSliceBits;

  typedef logic [CoefWidth-1:0] coef_t;
  typedef coef_t [PoseRegisters-1:0] coefs_t;
  typedef logic [PoseIndexWidth-1:0] pose_index_t;

  typedef struct packed {
    logic enable;
    logic band;
  } ctrl_t;

  localparam frame_size_t SizeReset = '{width: MaxWidth, height: MaxHeight};
  localparam frame_settings_t SettingsReset = '{enable: 1'b0, band: 1'b0, fill: '0};

  // pose register k is coefficient k in the order of pose_t, h00 first
  function automatic pose_t pose_of(coefs_t coefs);
    pose_t pose;
    for (int k = 0; k < PoseRegisters; k++) begin
      pose[(PoseRegisters-1-k)*CoefWidth+:CoefWidth] = coefs[k];
    end
    return pose;
  endfunction

  function automatic coefs_t coefs_of(pose_t pose);
    coefs_t coefs;
    for (int k = 0; k < PoseRegisters; k++) begin
      coefs[k] = pose[(PoseRegisters-1-k)*CoefWidth+:CoefWidth];
    end
    return coefs;
  endfunction

  function automatic size_t clamp_size(size_t value, size_t low, size_t high);
    if (value < low) begin
      return low;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  localparam coefs_t PoseReset = coefs_of(PoseIdentity);

  logic ready_q;
  logic wait_q;

  // apb decode
  logic access;
  logic write_access;
  logic response_load;
  logic mesh_wait;
  logic [WordAddrWidth-1:0] word_addr;
  logic [ApbAddrWidth-1:0] byte_addr;
  logic pose_word;
  pose_index_t pose_index;
  logic mapped;
  logic writable;
  logic mesh_word;
  logic mesh_ok;
  logic access_error;
  logic read_q;
  logic error_q;
  logic mesh_read_q;
  logic mesh_accept_q;
  logic mesh_read;
  logic mesh_write_setup;
  logic mesh_write_q;
  logic mesh_write;
  mesh_entry_t mesh_data_q;
  logic commit_load_q;
  logic [PoseTopSlice-1:0] commit_copy_q;
  logic commit_setup;
  logic [PoseBits-1:0] pending_pose;
  logic [WordAddrWidth-1:0] read_word_q;
  logic [ApbDataWidth-1:0] read_value;
  // reserved bits ignore writes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ApbDataWidth-1:0] wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // register writes
  logic ctrl_write;
  logic frame_size_write;
  logic fill_write;
  logic mesh_addr_write;
  logic status_write;
  logic irq_enable_write;
  logic range_count_write;
  logic [PoseRegisters-1:0] pose_write;

  // registers
  ctrl_t ctrl_q;
  frame_size_t size_q;
  pixel_t fill_q;
  coefs_t pending_q;
  pose_t committed_q;
  pose_t frame_pose_q;
  frame_settings_t settings_q;
  mesh_addr_t mesh_addr_q;
  status_events_t status_q;
  status_events_t status_set;
  status_events_t status_clear;
  status_events_t irq_enable_q;
  counter_t out_frames_q;
  logic [OutLineWidth-1:0] out_line_q;
  counter_t range_count_q;
  counter_t range_sum;

  // apb access decode
  assign access = apb_req_i.psel && apb_req_i.penable && ready_q;
  assign write_access = access && apb_req_i.pwrite;
  assign response_load = apb_req_i.psel && !(apb_req_i.penable && ready_q) && !wait_q;
  assign word_addr = apb_req_i.paddr[ApbAddrWidth-1:ByteLaneWidth];
  assign byte_addr = {word_addr, AlignedLane};
  assign wdata = apb_req_i.pwdata;

  assign pose_word = word_addr >= PoseFirstWord && word_addr <= PoseLastWord;
  assign pose_index = pose_index_t'(word_addr - PoseFirstWord);

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b1;
    case (byte_addr)
      RegId, RegConfig, RegMaxSize, RegMeshSize, RegOutFrames, RegOutLine: begin
        writable = 1'b0;
      end
      RegCtrl, RegFrameSize, RegFill, RegCommit, RegMeshAddr, RegMeshData: ;
      RegStatus, RegIrqEnable, RegRangeCount: ;
      default: begin
        mapped = pose_word;
      end
    endcase
  end

  // the table is open only while the engine is disabled in CTRL and in the output frame
  assign mesh_word = byte_addr == RegMeshData;
  assign mesh_ok = !ctrl_q.enable && !settings_q.enable && mesh_addr_q < MeshEntries;
  assign access_error = !mapped || (apb_req_i.pwrite && !writable) || (mesh_word && !mesh_ok);

  // a MESH_DATA read waits one clock for the registered table data
  assign mesh_wait = response_load && !apb_req_i.pwrite && mesh_word;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= mesh_wait;
    end
  end

  // response registers
  // the outcome is decided in the setup phase with the enables of that clock, and an access phase
  // held by pready after reset is decided in the same way
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      error_q <= 1'b0;
      mesh_read_q <= 1'b0;
      mesh_accept_q <= 1'b0;
      read_word_q <= '0;
    end else if (!wait_q) begin
      read_q <= response_load && !apb_req_i.pwrite && !access_error;
      error_q <= response_load && access_error;
      mesh_read_q <= response_load && !apb_req_i.pwrite && mesh_word && mesh_ok;
      mesh_accept_q <= response_load && mesh_word && mesh_ok;
      if (response_load) begin
        read_word_q <= word_addr;
      end
    end
  end

  // read data
  always_comb begin
    read_value = '0;
    if (read_word_q >= PoseFirstWord && read_word_q <= PoseLastWord) begin
      read_value = {
        {CoefSignWidth{pending_q[pose_index_t'(read_word_q-PoseFirstWord)][CoefWidth-1]}},
        pending_q[pose_index_t'(read_word_q-PoseFirstWord)]
      };
    end
    case ({
      read_word_q, AlignedLane
    })
      RegId: begin
        read_value = ReprojectId;
      end
      RegConfig: begin
        read_value[ConfigPpcField+:ConfigPpcWidth] = ConfigPpcWidth'(Cfg.pixels_per_clk);
        read_value[ConfigRingField+:ConfigByteWidth] = ConfigByteWidth'(Cfg.ring_lines);
        read_value[ConfigReachField+:ConfigByteWidth] = ConfigByteWidth'(reach(Cfg));
        read_value[ConfigDelayField+:ConfigByteWidth] = ConfigByteWidth'(line_delay(Cfg));
      end
      RegMaxSize: begin
        read_value[LowField+:SizeWidth]  = MaxWidth;
        read_value[HighField+:SizeWidth] = MaxHeight;
      end
      RegMeshSize: begin
        read_value[MeshColumnsField+:MeshCountWidth] = MeshCountWidth'(vertex_columns(Cfg));
        read_value[MeshRowsField+:MeshCountWidth] = MeshCountWidth'(vertex_rows(Cfg));
      end
      RegCtrl: begin
        read_value[CtrlEnableBit] = ctrl_q.enable;
        read_value[CtrlBandBit]   = ctrl_q.band;
      end
      RegFrameSize: begin
        read_value[LowField+:SizeWidth]  = size_q.width;
        read_value[HighField+:SizeWidth] = size_q.height;
      end
      RegFill: begin
        read_value[LowField+:PixelWidth] = fill_q;
      end
      RegMeshAddr: begin
        read_value[LowField+:MeshAddrWidth] = mesh_addr_q;
      end
      RegMeshData: begin
        read_value = mesh_read_q ? mesh_entry_i : '0;
      end
      RegStatus: begin
        read_value[StatusEvents-1:0]   = status_q;
        read_value[StatusActiveEnable] = settings_q.enable;
        read_value[StatusActiveBand]   = settings_q.band;
      end
      RegIrqEnable: begin
        read_value[StatusEvents-1:0] = irq_enable_q;
      end
      RegOutFrames: begin
        read_value = out_frames_q;
      end
      RegOutLine: begin
        read_value[LowField+:OutLineWidth] = out_line_q;
      end
      RegRangeCount: begin
        read_value = range_count_q;
      end
      default: ;
    endcase
  end

  // apb response
  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = ready_q;
    apb_rsp_o.pslverr = error_q && !wait_q;
    apb_rsp_o.prdata = read_q && !wait_q ? read_value : '0;
  end

  // pready
  // cleared by rst_ni directly to drop pready in the clock it falls, and loaded from the reset
  // stage to spare a setup phase in the first clock after reset a wait state. The stage output is
  // data to this flop, not a reset, so the lint waiver below is safe.
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= rst_n && !mesh_wait;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // register write strobes
  always_comb begin
    ctrl_write = 1'b0;
    frame_size_write = 1'b0;
    fill_write = 1'b0;
    mesh_addr_write = 1'b0;
    status_write = 1'b0;
    irq_enable_write = 1'b0;
    range_count_write = 1'b0;
    pose_write = '0;
    if (write_access && !error_q) begin
      case (byte_addr)
        RegCtrl: ctrl_write = 1'b1;
        RegFrameSize: frame_size_write = 1'b1;
        RegFill: fill_write = 1'b1;
        RegMeshAddr: mesh_addr_write = 1'b1;
        RegStatus: status_write = 1'b1;
        RegIrqEnable: irq_enable_write = 1'b1;
        RegRangeCount: range_count_write = 1'b1;
        default: begin
          if (pose_word) begin
            pose_write[pose_index] = 1'b1;
          end
        end
      endcase
    end
  end

  // pending registers
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
      size_q <= SizeReset;
      fill_q <= '0;
    end else begin
      if (ctrl_write) begin
        ctrl_q.enable <= wdata[CtrlEnableBit];
        ctrl_q.band   <= wdata[CtrlBandBit];
      end
      if (frame_size_write) begin
        size_q.width  <= clamp_size(wdata[LowField+:SizeWidth], WidthLow, MaxWidth);
        size_q.height <= clamp_size(wdata[HighField+:SizeWidth], HeightLow, MaxHeight);
      end
      if (fill_write) begin
        fill_q <= wdata[LowField+:PixelWidth];
      end
    end
  end

  for (genvar k = 0; k < PoseRegisters; k++) begin : gen_pending
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[k] <= PoseReset[k];
      end else if (pose_write[k]) begin
        pending_q[k] <= wdata[CoefWidth-1:0];
      end
    end
  end

  // commit
  // decoded in the setup phase to keep the apb inputs off the load enable of the committed set,
  // which relies on paddr, pwrite and pwdata holding into the access phase
  assign commit_setup = response_load && apb_req_i.pwrite && byte_addr == RegCommit &&
      wdata[CommitBit];

  // kept, or synthesis merges the commit flop into one of its copies
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      commit_load_q <= 1'b0;
    end else begin
      commit_load_q <= commit_setup;
    end
  end

  // The commit flop loads the top slice of the committed pose and a copy of it loads each
  // slice below, because one flop cannot drive all 180 enables.
  assign pending_pose = pose_of(pending_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      committed_q[PoseBits-1:PoseTopLow] <= PoseIdentity[PoseBits-1:PoseTopLow];
    end else if (commit_load_q) begin
      committed_q[PoseBits-1:PoseTopLow] <= pending_pose[PoseBits-1:PoseTopLow];
    end
  end

  for (genvar slice = 0; slice < PoseTopSlice; slice++) begin : gen_commit_slice
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        commit_copy_q[slice] <= 1'b0;
      end else begin
        commit_copy_q[slice] <= commit_setup;
      end
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        committed_q[slice*PoseSliceBits+:PoseSliceBits] <=
            PoseIdentity[slice*PoseSliceBits+:PoseSliceBits];
      end else if (commit_copy_q[slice]) begin
        committed_q[slice*PoseSliceBits+:PoseSliceBits] <=
            pending_pose[slice*PoseSliceBits+:PoseSliceBits];
      end
    end
  end

  // output frame settings and the frame pose, taken at the output vsync
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      settings_q   <= SettingsReset;
      frame_pose_q <= PoseIdentity;
    end else if (frame_start_i) begin
      settings_q.enable <= ctrl_q.enable;
      settings_q.band <= ctrl_q.band;
      settings_q.fill <= fill_q;
      frame_pose_q <= committed_q;
    end
  end

  assign settings_o   = settings_q;
  assign frame_size_o = size_q;
  // The pose select drives every coefficient bit, so it comes from copies of the band flop, one
  // for each slice. Each copy has an always_ff of its own with the keep attribute, because
  // synthesis merges replicated bits of one register.
  logic [PoseSlices-1:0] pose_band_q;
  logic [  PoseBits-1:0] committed_bits;
  logic [  PoseBits-1:0] frame_bits;
  logic [  PoseBits-1:0] pose_bits;

  for (genvar slice = 0; slice < PoseSlices; slice++) begin : gen_pose_select
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        pose_band_q[slice] <= 1'b0;
      end else if (frame_start_i) begin
        pose_band_q[slice] <= ctrl_q.band;
      end
    end
  end

  assign committed_bits = committed_q;
  assign frame_bits = frame_pose_q;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < PoseBits; bit_index++) begin
      pose_bits[bit_index] = pose_band_q[bit_index/PoseSliceBits] ? committed_bits[bit_index] :
          frame_bits[bit_index];
    end
  end

  assign pose_o = pose_t'(pose_bits);

  // vertex table access
  // a read goes to the table in the setup phase so that its registered data is there after the
  // wait state, and a write in the access phase
  assign mesh_read = rst_n && response_load && !apb_req_i.pwrite && mesh_word && mesh_ok;
  assign mesh_write_setup = rst_ni && rst_n && response_load && apb_req_i.pwrite && mesh_word &&
      mesh_ok;

  // The write is gated by rst_ni as data and never by a flop cleared by reset, because the table
  // keeps its contents through reset and a clear arc is not timed.
  always_ff @(posedge clk_i) begin
    mesh_write_q <= mesh_write_setup;
  end

  assign mesh_write = mesh_write_q && rst_ni;

  always_ff @(posedge clk_i) begin
    if (response_load && apb_req_i.pwrite && mesh_word) begin
      mesh_data_q <= mesh_entry_t'(wdata);
    end
  end

  always_comb begin
    mesh_o.valid = mesh_read || mesh_write;
    mesh_o.write = mesh_write;
    mesh_o.addr  = mesh_addr_q;
    mesh_o.data  = mesh_data_q;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mesh_addr_q <= '0;
    end else if (mesh_addr_write) begin
      mesh_addr_q <= wdata[LowField+:MeshAddrWidth];
    end else if (access && mesh_accept_q) begin
      mesh_addr_q <= mesh_addr_q + mesh_addr_t'(1);
    end
  end

  // sticky status, where an event wins over a clear in the same clock
  always_comb begin
    status_set = '0;
    status_set[StatusRange] = range_pixels_i != '0;
    status_set[StatusWindow] = window_error_i;
    status_set[StatusLate] = late_i;
    status_set[StatusGeometry] = geometry_error_i;
    status_set[StatusPose] = pose_error_i;
    status_set[StatusOutFrame] = frame_start_i;
    status_set[StatusInFrame] = in_frame_i;
  end

  assign status_clear = status_write ? wdata[StatusEvents-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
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

  assign irq_o = |(status_q & irq_enable_q);

  // counters
  assign range_sum = range_count_q + counter_t'(range_pixels_i);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_frames_q <= '0;
      out_line_q <= '0;
      range_count_q <= '0;
    end else begin
      if (frame_start_i) begin
        out_frames_q <= out_frames_q + counter_t'(1);
      end

      if (frame_start_i) begin
        out_line_q <= OutLineWidth'(line_start_i);
      end else if (line_start_i && out_line_q != OutLineLast) begin
        out_line_q <= out_line_q + OutLineWidth'(1);
      end

      if (range_count_write) begin
        range_count_q <= counter_t'(range_pixels_i);
      end else if (range_sum < range_count_q) begin
        range_count_q <= CounterLast;
      end else begin
        range_count_q <= range_sum;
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

  ReadyLowInReset :
  assert property (@(posedge clk_i)
    !rst_ni || !rst_n |-> !apb_rsp_o.pready);

  ResponseOnlyInAccess :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (read_q || error_q || mesh_accept_q || commit_load_q) |-> access || wait_q);

  ResponseZeroOutsideAccess :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !access |-> apb_rsp_o.prdata == '0 && !apb_rsp_o.pslverr);

  MeshIdleInReset :
  assert property (@(posedge clk_i)
    !rst_n |-> !mesh_o.valid);

  MeshOnlyWhileDisabled :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    mesh_o.valid && !mesh_o.write |-> !ctrl_q.enable && !settings_q.enable &&
      mesh_addr_q < MeshEntries);

  MeshWriteAccepted :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    mesh_o.valid && mesh_o.write |-> access && apb_req_i.pwrite && mesh_accept_q &&
      $past(mesh_ok));

  MeshWriteFlopIsAccess :
  assert property (@(posedge clk_i)
    rst_ni |-> mesh_write_q == (apb_req_i.psel && apb_req_i.penable && ready_q &&
      apb_req_i.pwrite && mesh_accept_q));

  MeshWriteInAccess :
  assert property (@(posedge clk_i)
    mesh_o.write |-> mesh_o.valid && apb_req_i.psel && apb_req_i.penable);

  MeshWriteData :
  assert property (@(posedge clk_i)
    mesh_o.write |-> mesh_o.data == mesh_entry_t'(apb_req_i.pwdata));

  MeshReadWriteExclusive :
  assert property (@(posedge clk_i)
    !(mesh_read && mesh_write));

  MeshReadBeforeAccess :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    mesh_o.valid && !mesh_o.write |=> wait_q && mesh_read_q);

  MeshDataReadWaitsOnce :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    wait_q |-> !apb_rsp_o.pready && apb_req_i.psel && apb_req_i.penable &&
      $past(!apb_req_i.pwrite && apb_req_i.paddr[ApbAddrWidth-1:ByteLaneWidth] ==
      RegMeshData[ApbAddrWidth-1:ByteLaneWidth]));

  WaitThenComplete :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    wait_q |=> access && !wait_q);

  MeshAddrMovesByAccess :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !$stable(mesh_addr_q) |-> $past(mesh_addr_write || (access && mesh_accept_q)));

  CommittedOnlyAtCommit :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !$stable(committed_q) |-> $past(commit_load_q));

  CommitInAccess :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    commit_load_q |-> write_access && byte_addr == RegCommit);

  SettingsOnlyAtFrameStart :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !$stable(settings_q) || !$stable(frame_pose_q) |-> $past(frame_start_i));

  StatusSetWins :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    status_set != '0 |=> (status_q & $past(status_set)) == $past(status_set));

  IrqFollowsStatus :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    irq_o == |(status_q & irq_enable_q));

  RangeCountSaturates :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    range_count_q == CounterLast && !range_count_write |=> range_count_q == CounterLast);

  SizeInLimits :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    size_q.width >= WidthLow && size_q.width <= MaxWidth && size_q.height >= HeightLow &&
      size_q.height <= MaxHeight);

  ControlKnown :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !$isunknown(apb_rsp_o.pready) && !$isunknown(apb_rsp_o.pslverr) &&
      !$isunknown(mesh_o.valid) && !$isunknown(irq_o) && !$isunknown(settings_o));
  // verilog_format: on
  PoseSelectCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    pose_band_q == {PoseSlices{settings_q.band}});

  CommitCopiesAgree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    commit_copy_q == {PoseTopSlice{commit_load_q}});

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
