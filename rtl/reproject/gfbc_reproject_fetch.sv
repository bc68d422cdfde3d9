module gfbc_reproject_fetch
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // coordinate group
    input coord_group_t                                        group_i,
    input coord_lane_t  [Channels-1:0][Cfg.pixels_per_clk-1:0] lanes_i,

    // ring
    output ring_read_t [Channels-1:0][RowBanks-1:0] read_o,
    input  ring_data_t [Channels-1:0][RowBanks-1:0] data_i,
    input  logic       [Channels-1:0][RowBanks-1:0] forced_i,

    // filter
    output logic                                             taps_valid_o,
    output window_t   [Channels-1:0]                         windows_o,
    output tap_lane_t [Channels-1:0][Cfg.pixels_per_clk-1:0] taps_o,
    output logic                                             window_error_o,
    output logic                                             late_o
);

  // reset stage
  logic rst_n;

  gfbc_reset_stage u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  logic [Channels-1:0] window_error;
  logic [Channels-1:0] late;

  for (genvar channel = 0; channel < Channels; channel++) begin : gen_channel
    gfbc_reproject_fetch_channel #(
        .Cfg(Cfg)
    ) u_channel (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .group_i       (group_i),
        .lanes_i       (lanes_i[channel]),
        .read_o        (read_o[channel]),
        .data_i        (data_i[channel]),
        .forced_i      (forced_i[channel]),
        .window_o      (windows_o[channel]),
        .taps_o        (taps_o[channel]),
        .window_error_o(window_error[channel]),
        .late_o        (late[channel])
    );
  end

  gfbc_reproject_fetch_merge u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .group_valid_i (group_i.valid),
      .window_error_i(window_error),
      .late_i        (late),
      .taps_valid_o  (taps_valid_o),
      .window_error_o(window_error_o),
      .late_o        (late_o)
  );

  // assertions
`ifndef SYNTHESIS
  // disable iff samples rst_n, which verilator takes for a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  EventsOnlyWithTaps :
  assert property (@(posedge clk_i) disable iff (!rst_n) window_error_o || late_o |-> taps_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
