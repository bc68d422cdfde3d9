module gfbc_reproject_ports
  import gfbc_reproject_pkg::*;
#(
    parameter gfbc_reproject_cfg_t Cfg = GfbcReprojectCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic released_i,

    // video in
    input  logic                                 vid_de_i,
    input  logic                                 vid_hsync_i,
    input  logic                                 vid_vsync_i,
    input  pixel_t      [Cfg.pixels_per_clk-1:0] vid_pixel_i,
    output video_sync_t                          in_sync_o,
    output pixel_t      [Cfg.pixels_per_clk-1:0] in_pixel_o,

    // video out
    input  video_sync_t                          out_sync_i,
    input  pixel_t      [Cfg.pixels_per_clk-1:0] out_pixel_i,
    output logic                                 out_de_o,
    output logic                                 out_hsync_o,
    output logic                                 out_vsync_o,
    output pixel_t      [Cfg.pixels_per_clk-1:0] out_pixel_o,

    // interrupt
    input  logic irq_i,
    output logic irq_o
);

  localparam int unsigned Ppc = Cfg.pixels_per_clk;

  video_sync_t           in_sync_q;
  pixel_t      [Ppc-1:0] in_pixel_q;
  video_sync_t           out_sync_q;
  pixel_t      [Ppc-1:0] out_pixel_q;
  logic                  irq_q;

  // input port flops
  // syncs are cleared by rst_ni itself and held idle by the stage in the clock after release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sync_q <= '0;
    end else begin
      in_sync_q.de    <= released_i && vid_de_i;
      in_sync_q.hsync <= released_i && vid_hsync_i;
      in_sync_q.vsync <= released_i && vid_vsync_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_pixel_q <= vid_pixel_i;
  end

  assign in_sync_o  = in_sync_q;
  assign in_pixel_o = in_pixel_q;

  // output port flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_sync_q  <= '0;
      out_pixel_q <= '0;
      irq_q       <= 1'b0;
    end else begin
      out_sync_q  <= released_i ? out_sync_i : '0;
      out_pixel_q <= released_i && out_sync_i.de ? out_pixel_i : '0;
      irq_q       <= released_i && irq_i;
    end
  end

  assign out_de_o    = out_sync_q.de;
  assign out_hsync_o = out_sync_q.hsync;
  assign out_vsync_o = out_sync_q.vsync;
  assign out_pixel_o = out_pixel_q;
  assign irq_o       = irq_q;

  // assertions
`ifndef SYNTHESIS
  PixelsZeroWithoutDe :
  assert property (@(posedge clk_i) !out_de_o |-> out_pixel_o == '0);
`endif

endmodule
