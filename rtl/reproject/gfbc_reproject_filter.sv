module gfbc_reproject_filter
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // only the fill colour of the output frame is read
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_settings_t settings_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // window words and tap records
    input logic                                             taps_valid_i,
    input window_t   [Channels-1:0]                         windows_i,
    input tap_lane_t [Channels-1:0][Cfg.pixels_per_clk-1:0] taps_i,

    output pixel_t [Cfg.pixels_per_clk-1:0] pixel_o
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;
  localparam int unsigned ShareBits = $bits(window_t) / Ppc;

  typedef logic [ShareBits-1:0] share_t;
  typedef share_t [Ppc-1:0] window_shares_t;
  typedef channel_t [Channels-1:0] channels_t;

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // window words in lane shares, before and after their registers
  window_shares_t [Channels-1:0] shares_in;
  window_shares_t [Channels-1:0] shares;
  window_t        [Channels-1:0] windows;

  assign shares_in = windows_i;
  assign windows   = shares;

  // fill colour and blended values, red first
  channels_t fill;
  channels_t [Ppc-1:0] values;

  assign fill = {settings_i.fill.red, settings_i.fill.green, settings_i.fill.blue};
  assign pixel_o = values;

  // lanes
  for (genvar channel = 0; channel < Channels; channel++) begin : gen_channel
    for (genvar lane = 0; lane < Ppc; lane++) begin : gen_lane
      gfbc_reproject_filter_lane #(
          .Cfg(Cfg)
      ) u_lane (
          .clk_i         (clk_i),
          .rst_ni        (rst_n),
          .taps_valid_i  (taps_valid_i),
          .tap_i         (taps_i[channel][lane]),
          .window_share_i(shares_in[channel][lane]),
          .window_share_o(shares[channel][lane]),
          .window_i      (windows[channel]),
          .fill_i        (fill[Channels-1-channel]),
          .value_o       (values[lane][Channels-1-channel])
      );
    end
  end

endmodule
