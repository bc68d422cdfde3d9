package formal_decoder_pkg;

  import gfbc_pkg::*;

  // a row cache bank of 2 words, the smallest that gfbc_ram_sp accepts
  localparam gfbc_cfg_t FormalDecoderCfg = '{
      pixels_per_clk: 2,
      lloyd_iters: 1,
      max_width: 16,
      max_height: 6,
      write_fifo_depth: 4
  };

  localparam int unsigned WidthBits = $clog2(FormalDecoderCfg.max_width + 1);
  localparam int unsigned HeightBits = $clog2(FormalDecoderCfg.max_height + 1);

  // narrow fields, widened by the harness
  typedef struct packed {
    logic                  scan_de;
    logic                  scan_hsync;
    logic                  scan_vsync;
    logic                  enable;
    logic [WidthBits-1:0]  width;
    logic [HeightBits-1:0] height;
    logic                  fetch_ready;
    logic                  deliver;
    logic                  deliver_bank;
    logic [1:0]            data;
  } decoder_stimulus_t;

endpackage
