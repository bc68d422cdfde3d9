package gfbc_reproject_pkg;

  // build configuration
  typedef struct packed {
    int unsigned pixels_per_clk;
    int unsigned max_width;
    int unsigned max_height;
    int unsigned ring_lines;
  } gfbc_reproject_cfg_t;

  localparam gfbc_reproject_cfg_t GfbcReprojectCfgDefault = '{
      pixels_per_clk: 4,
      max_width: 1920,
      max_height: 1200,
      ring_lines: 32
  };

  // legal builds
  localparam int unsigned MaxWidthLow = 720;
  localparam int unsigned MaxWidthHigh = 2560;
  localparam int unsigned MaxHeightLow = 32;
  localparam int unsigned MaxHeightHigh = 1600;
  localparam int unsigned RingLinesLow = 16;
  localparam int unsigned RingLinesHigh = 64;

  // pixels and bus
  localparam int unsigned Channels = 3;
  localparam int unsigned ChannelWidth = 8;
  localparam int unsigned PixelWidth = Channels * ChannelWidth;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // geometry
  localparam int unsigned SizeWidth = 12;
  localparam int unsigned MinWidth = 320;
  localparam int unsigned MinHeight = 1;
  localparam int unsigned CellSize = 32;
  localparam int unsigned CellShift = $clog2(CellSize);
  localparam int unsigned ColumnWidth = 12;
  localparam int unsigned RowWidth = 11;
  localparam int unsigned BeatWidth = 11;
  localparam int unsigned BandWidth = 6;
  localparam int unsigned BandSlots = 3;
  localparam int unsigned BandSlotWidth = 2;
  localparam int unsigned RowInBandWidth = CellShift;
  localparam int unsigned VertexColWidth = 7;
  localparam int unsigned VertexRowWidth = 6;

  // line ring
  localparam int unsigned RowBanks = 4;
  localparam int unsigned BankSelWidth = $clog2(RowBanks);
  localparam int unsigned WordPixels = 16;
  localparam int unsigned WordShift = $clog2(WordPixels);
  localparam int unsigned WordWidth = WordPixels * ChannelWidth;
  localparam int unsigned RingPosWidth = 6;
  localparam int unsigned BankAddrWidth = 12;
  localparam int unsigned WindowRows = 3;
  localparam int unsigned WindowRowWidth = 2;
  localparam int unsigned WindowWords = 2;
  localparam int unsigned WindowColWidth = $clog2(WindowWords * WordPixels);
  localparam int unsigned WriteBufferDepth = 8;
  localparam int unsigned WriteForcedCount = WriteBufferDepth - 1;
  localparam int unsigned ReadQueueDepth = 4;

  // vertex table
  localparam int unsigned MeshAddrWidth = 14;
  localparam int unsigned MeshBankDepth = 1024;
  localparam int unsigned MeshEntryWidth = 32;

  // line timing
  localparam int unsigned LineClockWidth = 13;
  localparam int unsigned LineClocksMin = 64;
  localparam int unsigned LineClocksMax = (1 << LineClockWidth) - 1;
  localparam int unsigned FrontPorchMin = 2;
  localparam int unsigned HBlankMin = 32;
  localparam int unsigned VBlankBase = 80;
  localparam int unsigned VBlankPerColumn = 2 * Channels;

  // fixed latencies in clocks
  localparam int unsigned InputLatency = 1;
  localparam int unsigned OutputLatency = 1;
  localparam int unsigned OutputDelay = 64;
  localparam int unsigned LookaheadClocks = 16;
  localparam int unsigned CoordLatency = 5;
  localparam int unsigned FilterLatency = 4;
  localparam int unsigned PreludeClocks = 16;
  localparam int unsigned RasterLead = OutputLatency + FilterLatency + LookaheadClocks +
      CoordLatency;
  localparam int unsigned PreludeLead = RasterLead + PreludeClocks;
  localparam int unsigned TransformLatency = 32;
  localparam int unsigned MeshReadLatency = 2;
  localparam int unsigned VertexReadLatency = 2;
  localparam int unsigned FetchApplyLead = 1;
  localparam int unsigned FetchIssueLast = LookaheadClocks - FetchApplyLead - 2;

  // fixed-point formats, given as total width and fraction bits
  // lens offsets in the vertex table
  localparam int unsigned OffsetWidth = 16;
  localparam int unsigned OffsetFrac = 4;
  // vertex position before the pose
  localparam int unsigned VertexPosWidth = 18;
  localparam int unsigned VertexPosFrac = OffsetFrac;
  // pose coefficients
  localparam int unsigned CoefWidth = 20;
  localparam int unsigned LinearFrac = 18;
  localparam int unsigned TranslationFrac = 6;
  localparam int unsigned PerspectiveFrac = 30;
  // homogeneous sums
  localparam int unsigned NumeratorWidth = 39;
  localparam int unsigned NumeratorFrac = LinearFrac + VertexPosFrac;
  localparam int unsigned DenominatorWidth = 39;
  localparam int unsigned DenominatorFrac = PerspectiveFrac + VertexPosFrac;
  localparam int unsigned NumeratorShortWidth = 27;
  localparam int unsigned NumeratorShortFrac = 10;
  // reciprocal
  localparam int unsigned MantissaWidth = 25;
  localparam int unsigned MantissaFrac = 24;
  localparam int unsigned SeedIndexWidth = 6;
  localparam int unsigned SeedEntries = 1 << SeedIndexWidth;
  localparam int unsigned SeedWidth = 16;
  localparam int unsigned SeedFrac = 16;
  localparam int unsigned NewtonOneShift = 16;
  localparam int unsigned NewtonOneWidth = 25;
  localparam int unsigned NewtonOneFrac = 24;
  localparam int unsigned NewtonTwoShift = 20;
  localparam int unsigned RecipWidth = 27;
  localparam int unsigned RecipFrac = 26;
  localparam int unsigned ProductWidth = NumeratorShortWidth + RecipWidth + 1;
  // transformed vertex positions
  localparam int unsigned TransformedWidth = 24;
  localparam int unsigned TransformedFrac = 8;
  // vertical and horizontal interpolation
  localparam int unsigned ColumnValueWidth = 30;
  localparam int unsigned ColumnValueFrac = TransformedFrac + CellShift;
  localparam int unsigned PositionValueWidth = 35;
  localparam int unsigned PositionValueFrac = ColumnValueFrac + CellShift;
  // source positions and bilinear weights
  localparam int unsigned SourceWidth = 22;
  localparam int unsigned SourceFrac = 5;
  localparam int unsigned WeightWidth = SourceFrac + 1;
  localparam int unsigned HorizontalSumWidth = ChannelWidth + SourceFrac;
  localparam int unsigned VerticalSumWidth = HorizontalSumWidth + SourceFrac;
  localparam int unsigned BlendShift = 2 * SourceFrac;

  // counters
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned RangePixelsWidth = 3;
  localparam int unsigned FrameTagWidth = 8;

  // derived sizes
  // each function reads only some fields of the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned ceil_div(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic int unsigned reach(gfbc_reproject_cfg_t cfg);
    return cfg.ring_lines / 2 - 2;
  endfunction

  function automatic int unsigned line_delay(gfbc_reproject_cfg_t cfg);
    return reach(cfg) + 2;
  endfunction

  function automatic int unsigned ring_pos_width(gfbc_reproject_cfg_t cfg);
    return $clog2(cfg.ring_lines);
  endfunction

  function automatic int unsigned words_per_line(gfbc_reproject_cfg_t cfg);
    return ceil_div(cfg.max_width, WordPixels);
  endfunction

  function automatic int unsigned word_index_width(gfbc_reproject_cfg_t cfg);
    return $clog2(words_per_line(cfg));
  endfunction

  function automatic int unsigned bank_slots(gfbc_reproject_cfg_t cfg);
    return cfg.ring_lines / RowBanks;
  endfunction

  function automatic int unsigned bank_depth(gfbc_reproject_cfg_t cfg);
    return bank_slots(cfg) << word_index_width(cfg);
  endfunction

  function automatic int unsigned line_beats(gfbc_reproject_cfg_t cfg);
    return ceil_div(cfg.max_width, cfg.pixels_per_clk);
  endfunction

  function automatic int unsigned vertex_columns(gfbc_reproject_cfg_t cfg);
    return ceil_div(cfg.max_width, CellSize) + 1;
  endfunction

  function automatic int unsigned vertex_rows(gfbc_reproject_cfg_t cfg);
    return ceil_div(cfg.max_height, CellSize) + 1;
  endfunction

  function automatic int unsigned mesh_entries(gfbc_reproject_cfg_t cfg);
    return Channels * vertex_columns(cfg) * vertex_rows(cfg);
  endfunction

  function automatic int unsigned mesh_banks(gfbc_reproject_cfg_t cfg);
    return ceil_div(mesh_entries(cfg), MeshBankDepth);
  endfunction

  // vertex columns and the vertical blanking minimum of a frame of the given width
  function automatic int unsigned frame_columns(int unsigned width);
    return ceil_div(width, CellSize) + 1;
  endfunction

  function automatic int unsigned vblank_min(int unsigned width);
    return VBlankPerColumn * frame_columns(width) + VBlankBase;
  endfunction

  // reciprocal seed, 1 / (1 + (2 index + 1) / 128) rounded to 16 fraction bits
  function automatic logic [SeedWidth-1:0] recip_seed(int unsigned index);
    int unsigned divisor;
    divisor = 2 * SeedEntries + 2 * index + 1;
    return SeedWidth'(((1 << (SeedFrac + 2 * SeedIndexWidth - 4)) + divisor) / (2 * divisor));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // pixels and words
  typedef logic [ChannelWidth-1:0] channel_t;

  typedef struct packed {
    channel_t red;
    channel_t green;
    channel_t blue;
  } pixel_t;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [SizeWidth-1:0] size_t;
  typedef logic [LineClockWidth-1:0] line_clock_t;
  typedef logic [ColumnWidth-1:0] column_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [RingPosWidth-1:0] ring_pos_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;
  typedef logic [MeshAddrWidth-1:0] mesh_addr_t;
  typedef logic [SourceFrac-1:0] frac_t;
  typedef logic [CounterWidth-1:0] counter_t;

  // fixed-point values
  typedef logic signed [OffsetWidth-1:0] offset_t;
  typedef logic signed [VertexPosWidth-1:0] vertex_pos_t;
  typedef logic signed [CoefWidth-1:0] linear_t;
  typedef logic signed [CoefWidth-1:0] translation_t;
  typedef logic signed [CoefWidth-1:0] perspective_t;
  typedef logic signed [NumeratorWidth-1:0] numerator_t;
  typedef logic signed [DenominatorWidth-1:0] denominator_t;
  typedef logic [MantissaWidth-1:0] mantissa_t;
  typedef logic [SeedWidth-1:0] seed_t;
  typedef logic [RecipWidth-1:0] recip_t;
  typedef logic signed [TransformedWidth-1:0] transformed_t;
  typedef logic signed [ColumnValueWidth-1:0] column_value_t;
  typedef logic signed [PositionValueWidth-1:0] position_value_t;
  typedef logic signed [SourceWidth-1:0] source_t;
  typedef logic [WeightWidth-1:0] weight_t;

  // apb port
  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbAddrWidth-1:0] paddr;
    logic [ApbDataWidth-1:0] pwdata;
  } gfbc_reproject_apb_req_t;

  typedef struct packed {
    logic pready;
    logic [ApbDataWidth-1:0] prdata;
    logic pslverr;
  } gfbc_reproject_apb_rsp_t;

  // video beat, without its pixels
  typedef struct packed {
    logic de;
    logic hsync;
    logic vsync;
  } video_sync_t;

  // one input line, recorded for the replay
  typedef struct packed {
    logic replay;
    logic frame_start;
    logic vsync;
    logic active;
    line_clock_t hsync_end;
    line_clock_t de_start;
    line_clock_t de_end;
    size_t width;
    size_t height;
    ring_pos_t ring_base;
    logic [FrameTagWidth-1:0] frame_tag;
  } line_desc_t;

  // input beat for the ring, aligned with the registered input pixels
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    ring_pos_t ring_pos;
    beat_t beat;
  } in_beat_t;

  // settings taken at output vsync
  typedef struct packed {
    logic   enable;
    logic   band;
    pixel_t fill;
  } frame_settings_t;

  typedef struct packed {
    size_t width;
    size_t height;
  } frame_size_t;

  // copies of the line valid that load the line registers of the coordinates
  localparam int unsigned LineValidCopies = 2;

  // line setup for the coordinates, PreludeClocks ahead of the first raster beat
  typedef struct packed {
    logic valid;
    row_t y;
    logic [BandWidth-1:0] band;
    logic [BandSlotWidth-1:0] band_slot;
    logic [RowInBandWidth-1:0] row_in_band;
    size_t width;
    size_t height;
    ring_pos_t ring_base;
    logic rules_kept;
  } line_info_t;

  // lookahead raster beat
  typedef struct packed {
    logic  valid;
    logic  first;
    logic  last;
    beat_t beat;
  } raster_t;

  // pose
  typedef struct packed {
    linear_t h00;
    linear_t h01;
    translation_t h02;
    linear_t h10;
    linear_t h11;
    translation_t h12;
    perspective_t h20;
    perspective_t h21;
    linear_t h22;
  } pose_t;

  localparam linear_t LinearOne = linear_t'(1 << LinearFrac);

  localparam pose_t PoseIdentity = '{
      h00: LinearOne,
      h01: '0,
      h02: '0,
      h10: '0,
      h11: LinearOne,
      h12: '0,
      h20: '0,
      h21: '0,
      h22: LinearOne
  };

  // vertex table
  typedef struct packed {
    offset_t dv;
    offset_t du;
  } mesh_entry_t;

  typedef struct packed {
    logic valid;
    logic write;
    mesh_addr_t addr;
    mesh_entry_t data;
  } mesh_access_t;

  typedef struct packed {
    logic valid;
    mesh_addr_t addr;
  } mesh_read_t;

  // transform request and result
  typedef struct packed {
    logic valid;
    logic [VertexRowWidth-1:0] row;
    logic [VertexColWidth-1:0] columns;
    logic [BandSlotWidth-1:0] slot;
    logic rules_kept;
  } transform_start_t;

  typedef struct packed {
    logic valid;
    transformed_t u;
    transformed_t v;
  } vertex_t;

  typedef vertex_t [Channels-1:0] vertex_channels_t;

  typedef struct packed {
    logic valid;
    logic [BandSlotWidth-1:0] top_slot;
    logic [VertexColWidth-1:0] column;
  } vertex_read_t;

  typedef struct packed {
    vertex_channels_t top;
    vertex_channels_t bottom;
  } vertex_column_t;

  // coordinate group, one lane per pixel and channel
  typedef enum logic [1:0] {
    LaneBlend = 2'd0,
    LaneFill  = 2'd1,
    LaneRange = 2'd2,
    LaneVoid  = 2'd3
  } lane_kind_e;

  typedef struct packed {
    lane_kind_e kind;
    column_t col;
    logic col_edge;
    frac_t frac_x;
    row_t row;
    logic row_edge;
    frac_t frac_y;
  } coord_lane_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    row_t y;
    size_t width;
    ring_pos_t ring_base;
  } coord_group_t;

  // ring ports, one per channel plane and bank
  typedef struct packed {
    logic valid;
    bank_addr_t addr;
  } ring_read_t;

  typedef struct packed {
    logic  valid;
    word_t data;
  } ring_data_t;

  // filter taps, window words per channel and a tap record per lane
  typedef word_t [WindowWords-1:0] window_row_t;
  typedef window_row_t [WindowRows-1:0] window_t;

  typedef struct packed {
    logic blend;
    logic [WindowRowWidth-1:0] row_top;
    logic row_step;
    logic [WindowColWidth-1:0] col_left;
    logic col_step;
    frac_t frac_x;
    frac_t frac_y;
  } tap_lane_t;

  // register map
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegConfig = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegMaxSize = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegMeshSize = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegFrameSize = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegFill = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegCommit = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegPose0 = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegPose8 = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegMeshAddr = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegMeshData = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegOutFrames = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegOutLine = 12'h058;
  localparam logic [ApbAddrWidth-1:0] RegRangeCount = 12'h05C;

  localparam int unsigned PoseRegisters = 9;
  localparam logic [ApbDataWidth-1:0] ReprojectId = 32'h4746_5250;

  // register fields
  localparam int unsigned LowField = 0;
  localparam int unsigned HighField = 16;
  localparam int unsigned ConfigPpcField = 0;
  localparam int unsigned ConfigPpcWidth = 4;
  localparam int unsigned ConfigRingField = 8;
  localparam int unsigned ConfigReachField = 16;
  localparam int unsigned ConfigDelayField = 24;
  localparam int unsigned ConfigByteWidth = 8;
  localparam int unsigned MeshColumnsField = 0;
  localparam int unsigned MeshRowsField = 16;
  localparam int unsigned MeshCountWidth = 8;
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlBandBit = 1;
  localparam int unsigned CommitBit = 0;
  localparam int unsigned OutLineWidth = 12;

  // status, events are write-one-to-clear and the active flags are read-only
  typedef enum int unsigned {
    StatusRange = 0,
    StatusWindow = 1,
    StatusLate = 2,
    StatusGeometry = 3,
    StatusPose = 4,
    StatusOutFrame = 5,
    StatusInFrame = 6
  } status_bit_e;

  localparam int unsigned StatusEvents = 7;
  localparam int unsigned StatusActiveEnable = 8;
  localparam int unsigned StatusActiveBand = 9;

  typedef logic [StatusEvents-1:0] status_events_t;

endpackage
