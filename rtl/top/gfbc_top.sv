module gfbc_top
  import gfbc_pkg::*;
#(
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault,
    parameter type mem_req_t = gfbc_mem_req_t,
    parameter type mem_rsp_t = gfbc_mem_rsp_t,
    parameter type apb_req_t = gfbc_apb_req_t,
    parameter type apb_rsp_t = gfbc_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // video in
    input logic                            vid_de_i,
    input logic                            vid_hsync_i,
    input logic                            vid_vsync_i,
    input pixel_t [Cfg.pixels_per_clk-1:0] vid_pixel_i,

    // scan timing in
    input logic scan_de_i,
    input logic scan_hsync_i,
    input logic scan_vsync_i,

    // scan out
    output logic                            out_de_o,
    output logic                            out_hsync_o,
    output logic                            out_vsync_o,
    output pixel_t [Cfg.pixels_per_clk-1:0] out_pixel_o,

    // frame memory
    output mem_req_t mem_req_o,
    input  mem_rsp_t mem_rsp_i,

    // registers
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o
);

  input_settings_t input_settings;
  scan_settings_t scan_settings;

  logic block_valid;
  block_t block;
  logic geometry_error;

  logic tap_valid;
  block_t tap;
  logic palette_valid;
  palette_result_t palette_result;
  logic predict_valid;
  predict_result_t predict_result;

  logic write_valid;
  write_t write;
  logic overrun;

  logic fetch_valid;
  logic fetch_ready;
  fetch_cmd_t fetch;
  logic [RowBanks-1:0] cancel;
  logic fetch_data_valid;
  fetch_data_t fetch_data;
  logic underrun;

  // configuration checks
  localparam int unsigned MaxWidthLow = 720;
  localparam int unsigned MaxWidthHigh = 2560;
  localparam int unsigned MaxHeightLow = 2;
  localparam int unsigned MaxHeightHigh = 1600;
  localparam int unsigned FifoDepthLow = 4;
  localparam int unsigned FifoDepthHigh = 16;

  if (!(Cfg.pixels_per_clk inside {2, 4})) begin : gen_bad_ppc
    $error("gfbc_top: pixels_per_clk must be 2 or 4");
  end
  if (Cfg.lloyd_iters < 1 || Cfg.lloyd_iters > 4) begin : gen_bad_iters
    $error("gfbc_top: lloyd_iters must be 1 to 4");
  end
  if (Cfg.max_width < MaxWidthLow || Cfg.max_width > MaxWidthHigh) begin : gen_bad_width
    $error("gfbc_top: max_width must be %0d to %0d", MaxWidthLow, MaxWidthHigh);
  end
  if (Cfg.max_height < MaxHeightLow || Cfg.max_height > MaxHeightHigh) begin : gen_bad_height
    $error("gfbc_top: max_height must be %0d to %0d", MaxHeightLow, MaxHeightHigh);
  end
  if (Cfg.write_fifo_depth < FifoDepthLow || Cfg.write_fifo_depth > FifoDepthHigh ||
      (Cfg.write_fifo_depth & (Cfg.write_fifo_depth - 1)) != 0) begin : gen_bad_depth
    $error(
        "gfbc_top: write_fifo_depth must be a power of two from %0d to %0d",
        FifoDepthLow,
        FifoDepthHigh
    );
  end
  if (row_pitch(Cfg) * block_rows(Cfg) > (1 << MemAddrWidth)) begin : gen_bad_size
    $error("gfbc_top: frame store exceeds the memory address range");
  end

  // encoder
  gfbc_assembler #(
      .Cfg(Cfg)
  ) u_assembler (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .settings_i      (input_settings),
      .vid_de_i        (vid_de_i),
      .vid_hsync_i     (vid_hsync_i),
      .vid_vsync_i     (vid_vsync_i),
      .vid_pixel_i     (vid_pixel_i),
      .block_valid_o   (block_valid),
      .block_o         (block),
      .geometry_error_o(geometry_error)
  );

  gfbc_palette #(
      .Cfg(Cfg)
  ) u_palette (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .block_valid_i (block_valid),
      .block_i       (block),
      .tap_valid_o   (tap_valid),
      .tap_o         (tap),
      .result_valid_o(palette_valid),
      .result_o      (palette_result)
  );

  gfbc_predict #(
      .Cfg(Cfg)
  ) u_predict (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .block_valid_i (tap_valid),
      .block_i       (tap),
      .result_valid_o(predict_valid),
      .result_o      (predict_result)
  );

  gfbc_packer #(
      .Cfg(Cfg)
  ) u_packer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .palette_valid_i(palette_valid),
      .palette_i      (palette_result),
      .predict_valid_i(predict_valid),
      .predict_i      (predict_result),
      .write_valid_o  (write_valid),
      .write_o        (write)
  );

  // frame memory
  gfbc_arbiter #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_valid_i(write_valid),
      .write_i      (write),
      .overrun_o    (overrun),
      .fetch_valid_i(fetch_valid),
      .fetch_ready_o(fetch_ready),
      .fetch_i      (fetch),
      .cancel_i     (cancel),
      .data_valid_o (fetch_data_valid),
      .data_o       (fetch_data),
      .mem_req_o    (mem_req_o),
      .mem_rsp_i    (mem_rsp_i)
  );

  // decoder
  gfbc_decoder #(
      .Cfg(Cfg)
  ) u_decoder (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .settings_i   (scan_settings),
      .scan_de_i    (scan_de_i),
      .scan_hsync_i (scan_hsync_i),
      .scan_vsync_i (scan_vsync_i),
      .fetch_valid_o(fetch_valid),
      .fetch_ready_i(fetch_ready),
      .fetch_o      (fetch),
      .cancel_o     (cancel),
      .data_valid_i (fetch_data_valid),
      .data_i       (fetch_data),
      .out_de_o     (out_de_o),
      .out_hsync_o  (out_hsync_o),
      .out_vsync_o  (out_vsync_o),
      .out_pixel_o  (out_pixel_o),
      .underrun_o   (underrun)
  );

  // registers
  gfbc_control #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_control (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .vid_vsync_i     (vid_vsync_i),
      .scan_vsync_i    (scan_vsync_i),
      .input_settings_o(input_settings),
      .scan_settings_o (scan_settings),
      .geometry_error_i(geometry_error),
      .overrun_i       (overrun),
      .underrun_i      (underrun),
      .irq_o           (irq_o)
  );

  // assertions
`ifndef SYNTHESIS
  // disable iff reads rst_ni only to mute checks in reset, it builds no flop
  /* verilator lint_off SYNCASYNCNET */
  property fetch_held_p;
    @(posedge clk_i) disable iff (!rst_ni) fetch_valid && !fetch_ready |=> fetch_valid && $stable(
        fetch
    );
  endproperty

  property encoder_aligned_p;
    @(posedge clk_i) disable iff (!rst_ni) palette_valid == predict_valid;
  endproperty

  FetchHeld :
  assert property (fetch_held_p);
  EncoderAligned :
  assert property (encoder_aligned_p);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
