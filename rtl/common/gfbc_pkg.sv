package gfbc_pkg;

  // build configuration
  typedef struct packed {
    int unsigned pixels_per_clk;
    int unsigned lloyd_iters;
    int unsigned max_width;
    int unsigned max_height;
    int unsigned write_fifo_depth;
  } gfbc_cfg_t;

  localparam gfbc_cfg_t GfbcCfgDefault = '{
      pixels_per_clk: 4,
      lloyd_iters: 3,
      max_width: 1920,
      max_height: 1200,
      write_fifo_depth: 16
  };

  // fixed widths
  localparam int unsigned ChannelWidth = 8;
  localparam int unsigned PixelWidth = 3 * ChannelWidth;
  localparam int unsigned WordWidth = 128;
  localparam int unsigned MemAddrWidth = 18;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned SizeWidth = 12;
  localparam int unsigned BlockCoordWidth = 10;
  localparam int unsigned ErrorWidth = 22;
  localparam int unsigned CentroidWidth = 12;
  localparam int unsigned BlockCols = 8;
  localparam int unsigned BlockPixels = 16;
  localparam int unsigned PaletteSize = 4;
  localparam int unsigned PaletteIndexWidth = $clog2(PaletteSize);
  localparam int unsigned StepCodes = 8;
  localparam int unsigned StepCodeWidth = $clog2(StepCodes);
  localparam int unsigned StepSizeWidth = 5;
  localparam int unsigned StepLevelWidth = 7;
  localparam int unsigned ResidualCodeWidth = 2;
  localparam int unsigned ModeWidth = 2;
  localparam int unsigned PredictReservedWidth = 3;
  localparam int unsigned RowBanks = 2;

  // fixed latencies
  localparam int unsigned ScanLatency = 8;
  localparam int unsigned PredictLatency = 14;

  // derived sizes
  // each function reads only some fields of the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned ceil_div(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic int unsigned row_pitch(gfbc_cfg_t cfg);
    return ceil_div(cfg.max_width, BlockCols);
  endfunction

  function automatic int unsigned block_rows(gfbc_cfg_t cfg);
    return ceil_div(cfg.max_height, 2);
  endfunction

  function automatic int unsigned line_beats(gfbc_cfg_t cfg);
    return ceil_div(cfg.max_width, cfg.pixels_per_clk);
  endfunction

  function automatic int unsigned write_latency_bound(gfbc_cfg_t cfg);
    return (cfg.lloyd_iters > 3) ? 64 + 16 * (cfg.lloyd_iters - 3) : 64;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // pixels and words
  typedef logic [ChannelWidth-1:0] channel_t;

  typedef struct packed {
    channel_t red;
    channel_t green;
    channel_t blue;
  } pixel_t;

  typedef logic [MemAddrWidth-1:0] mem_addr_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [ErrorWidth-1:0] error_t;
  typedef logic [CentroidWidth-1:0] centroid_channel_t;

  typedef struct packed {
    centroid_channel_t red;
    centroid_channel_t green;
    centroid_channel_t blue;
  } centroid_t;

  typedef enum logic [ModeWidth-1:0] {
    ModePalette = 2'b00,
    ModePredict = 2'b01
  } mode_e;

  typedef logic [PaletteIndexWidth-1:0] palette_index_t;

  typedef struct packed {
    logic [StepCodeWidth-1:0] red;
    logic [StepCodeWidth-1:0] green;
    logic [StepCodeWidth-1:0] blue;
  } step_codes_t;

  typedef struct packed {
    logic [ResidualCodeWidth-1:0] red;
    logic [ResidualCodeWidth-1:0] green;
    logic [ResidualCodeWidth-1:0] blue;
  } residual_codes_t;

  typedef struct packed {
    logic [ModeWidth-1:0] mode;
    palette_index_t [BlockPixels-1:1] index;
    pixel_t [PaletteSize-1:0] entry;
  } palette_word_t;

  typedef struct packed {
    logic [ModeWidth-1:0] mode;
    logic [PredictReservedWidth-1:0] reserved;
    residual_codes_t [BlockPixels-1:1] residual;
    step_codes_t step;
    pixel_t base;
  } predict_word_t;

  // step sizes of the predictive mode
  localparam logic [StepSizeWidth-1:0] StepSize[StepCodes] = '{
      StepSizeWidth'(0),
      StepSizeWidth'(1),
      StepSizeWidth'(2),
      StepSizeWidth'(4),
      StepSizeWidth'(6),
      StepSizeWidth'(10),
      StepSizeWidth'(16),
      StepSizeWidth'(26)
  };

  // outer residual level, also the step code threshold
  localparam logic [StepLevelWidth-1:0] OuterLevel[StepCodes] = '{
      StepLevelWidth'(3 * StepSize[0]),
      StepLevelWidth'(3 * StepSize[1]),
      StepLevelWidth'(3 * StepSize[2]),
      StepLevelWidth'(3 * StepSize[3]),
      StepLevelWidth'(3 * StepSize[4]),
      StepLevelWidth'(3 * StepSize[5]),
      StepLevelWidth'(3 * StepSize[6]),
      StepLevelWidth'(3 * StepSize[7])
  };

  // frame memory port
  typedef struct packed {
    logic valid;
    logic write;
    mem_addr_t addr;
    word_t wdata;
  } gfbc_mem_req_t;

  typedef struct packed {
    logic  ready;
    logic  rvalid;
    word_t rdata;
  } gfbc_mem_rsp_t;

  // apb port
  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbAddrWidth-1:0] paddr;
    logic [ApbDataWidth-1:0] pwdata;
  } gfbc_apb_req_t;

  typedef struct packed {
    logic pready;
    logic [ApbDataWidth-1:0] prdata;
    logic pslverr;
  } gfbc_apb_rsp_t;

  // active settings of each side
  typedef struct packed {
    logic enable;
    logic [SizeWidth-1:0] width;
    logic [SizeWidth-1:0] height;
    logic [BlockCoordWidth-1:0] window_x0;
    logic [BlockCoordWidth-1:0] window_x1;
    logic [BlockCoordWidth-1:0] window_y0;
    logic [BlockCoordWidth-1:0] window_y1;
  } input_settings_t;

  typedef struct packed {
    logic enable;
    logic [SizeWidth-1:0] width;
    logic [SizeWidth-1:0] height;
    pixel_t fill;
  } scan_settings_t;

  // encoder records
  typedef struct packed {
    pixel_t [BlockPixels-1:0] pixel;
    mem_addr_t addr;
  } block_t;

  typedef struct packed {
    pixel_t [PaletteSize-1:0] entry;
    palette_index_t [BlockPixels-1:1] index;
    error_t error;
    mem_addr_t addr;
  } palette_result_t;

  typedef struct packed {
    pixel_t base;
    step_codes_t step;
    residual_codes_t [BlockPixels-1:1] residual;
    error_t error;
  } predict_result_t;

  typedef struct packed {
    mem_addr_t addr;
    word_t data;
  } write_t;

  // row fetch between decoder and arbiter
  typedef struct packed {
    logic bank;
    mem_addr_t base;
    logic [BlockCoordWidth-1:0] count;
  } fetch_cmd_t;

  typedef struct packed {
    logic bank;
    logic [BlockCoordWidth-1:0] word;
    word_t data;
  } fetch_data_t;

  // register map
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegConfig = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegMaxSize = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegFrameSize = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegWindowX = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegWindowY = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegFill = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegCommit = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegInputFrames = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegScanFrames = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegUnderruns = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegOverruns = 12'h038;

  localparam logic [ApbDataWidth-1:0] BlockId = 32'h4746_4243;

  typedef enum int unsigned {
    StatusUnderrun = 0,
    StatusOverrun = 1,
    StatusGeometry = 2,
    StatusInputFrame = 3,
    StatusScanFrame = 4
  } status_bit_e;

  localparam int unsigned StatusEvents = 5;
  localparam int unsigned StatusInputArmed = 8;
  localparam int unsigned StatusScanArmed = 9;
  localparam int unsigned StatusLinked = 10;

endpackage
