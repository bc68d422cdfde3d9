package formal_rp_pkg;

  import gfbc_reproject_pkg::*;

  // smallest build the units accept: one 64-pixel line is four ring words and three vertex
  // columns, and one band is two vertex rows
  localparam gfbc_reproject_cfg_t FormalRpCfg = '{
      pixels_per_clk: 2,
      max_width: 64,
      max_height: 32,
      ring_lines: 16
  };

  // the control unit checks its frame size against the legal widths, so it takes the narrowest
  // legal build
  localparam gfbc_reproject_cfg_t FormalRpControlCfg = '{
      pixels_per_clk: 2,
      max_width: 720,
      max_height: 32,
      ring_lines: 16
  };

endpackage
