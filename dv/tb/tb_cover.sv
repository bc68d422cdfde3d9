// the covers read only some fields of the records they observe
/* verilator lint_off UNUSEDSIGNAL */
module tb_cover
  import gfbc_pkg::*;
  import tb_pkg::ResetLag;
#(
    parameter gfbc_cfg_t Cfg = GfbcCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                            vid_de_i,
    input logic                            vid_hsync_i,
    input logic                            vid_vsync_i,
    input logic                            scan_de_i,
    input logic                            scan_hsync_i,
    input logic                            scan_vsync_i,
    input gfbc_mem_req_t                   mem_req_i,
    input gfbc_mem_rsp_t                   mem_rsp_i,
    input gfbc_apb_req_t                   apb_req_i,
    input gfbc_apb_rsp_t                   apb_rsp_i,
    input logic                            irq_i,

    input input_settings_t input_settings,
    input scan_settings_t  scan_settings,
    input logic            block_valid,
    input block_t          block,
    input logic            geometry_error,
    input logic            palette_valid,
    input palette_result_t palette_result,
    input logic            predict_valid,
    input predict_result_t predict_result,
    input logic            write_valid,
    input logic            overrun,
    input logic [1:0]      cancel,
    input logic            underrun
);

  localparam int unsigned Pitch = row_pitch(Cfg);
  localparam int unsigned Depth = Cfg.write_fifo_depth;
  localparam int unsigned Ppc = Cfg.pixels_per_clk;

  // memory port events
  logic write_taken;
  logic read_taken;
  logic write_withheld;
  logic read_withheld;
  int unsigned write_row;
  int unsigned write_column;

  assign write_taken = mem_req_i.valid && mem_req_i.write && mem_rsp_i.ready;
  assign read_taken = mem_req_i.valid && !mem_req_i.write && mem_rsp_i.ready;
  assign write_withheld = mem_req_i.valid && mem_req_i.write && !mem_rsp_i.ready;
  assign read_withheld = mem_req_i.valid && !mem_req_i.write && !mem_rsp_i.ready;
  assign write_row = int'(mem_req_i.addr) / Pitch;
  assign write_column = int'(mem_req_i.addr) % Pitch;

  // input frame in blocks
  int unsigned input_bpr;
  int unsigned input_br;
  logic window_empty;

  assign input_bpr = (int'(input_settings.width) + BlockCols - 1) / BlockCols;
  assign input_br = (int'(input_settings.height) + 1) / 2;
  assign window_empty = int'(input_settings.window_x0) >= input_bpr ||
      input_settings.window_x0 > input_settings.window_x1 ||
      int'(input_settings.window_y0) >= input_br ||
      input_settings.window_y0 > input_settings.window_y1;

  // predictive word fields
  predict_word_t written_word;
  logic predict_written;

  assign written_word = mem_req_i.wdata;
  assign predict_written = write_taken && written_word.mode == ModePredict;

  function automatic logic step_used(logic [2:0] code);
    return written_word.step.red == code || written_word.step.green == code ||
        written_word.step.blue == code;
  endfunction

  // reconstruction sums outside 0 to 255, bit 0 below and bit 1 above
  function automatic logic [1:0] chain_clamps(predict_word_t word);
    logic [1:0] clamps;
    logic [2:0] step;
    logic [1:0] code;
    int         base;
    int         level;
    int         value;
    clamps = '0;
    for (int channel = 0; channel < 3; channel++) begin
      step  = word.step[3*(2-channel)+:3];
      base  = int'(word.base[8*(2-channel)+:8]);
      value = base;
      for (int i = 1; i < BlockPixels; i++) begin
        code  = word.residual[i][2*(2-channel)+:2];
        level = code[0] ? 3 * int'(StepSize[step]) : int'(StepSize[step]);
        if (i == BlockCols) value = base;
        value = code[1] ? value - level : value + level;
        if (value < 0) begin
          clamps[0] = 1'b1;
          value = 0;
        end
        if (value > 255) begin
          clamps[1] = 1'b1;
          value = 255;
        end
      end
    end
    return clamps;
  endfunction

  logic [1:0] written_clamps;

  assign written_clamps = predict_written ? chain_clamps(written_word) : 2'b00;

  // one color block
  logic one_color;

  always_comb begin
    one_color = 1'b1;
    for (int i = 1; i < BlockPixels; i++) begin
      if (block.pixel[i] != block.pixel[0]) one_color = 1'b0;
    end
  end

  // write fifo occupancy from the port rule
  int unsigned fifo_count;
  logic        word_accepted;

  assign word_accepted = write_valid && fifo_count < Depth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fifo_count <= 0;
    else fifo_count <= fifo_count + int'(word_accepted) - int'(write_taken);
  end

  // reads in flight
  logic [1:0] read_history;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_history <= '0;
    else read_history <= {read_history[0], read_taken};
  end

  // timing edges
  logic vid_vsync_q;
  logic scan_vsync_q;
  logic scan_hsync_q;
  logic vid_rise;
  logic scan_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vid_vsync_q  <= 1'b0;
      scan_vsync_q <= 1'b0;
      scan_hsync_q <= 1'b0;
    end else begin
      vid_vsync_q  <= vid_vsync_i;
      scan_vsync_q <= scan_vsync_i;
      scan_hsync_q <= scan_hsync_i;
    end
  end

  assign vid_rise  = vid_vsync_i && !vid_vsync_q;
  assign scan_rise = scan_vsync_i && !scan_vsync_q;

  // scan position
  int unsigned scan_line;
  int unsigned scan_beat;
  logic        scan_line_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_line <= 0;
      scan_beat <= 0;
      scan_line_open <= 1'b0;
    end else if (scan_rise) begin
      scan_line <= 0;
      scan_beat <= 0;
      scan_line_open <= 1'b0;
    end else if (scan_hsync_i && !scan_hsync_q) begin
      scan_line <= scan_line + int'(scan_line_open);
      scan_beat <= 0;
      scan_line_open <= 1'b0;
    end else if (scan_de_i) begin
      scan_beat <= scan_beat + 1;
      scan_line_open <= 1'b1;
    end
  end

  // input position
  int unsigned vid_line;
  int unsigned vid_beat;
  logic        vid_line_open;
  logic        vid_hsync_q;
  logic        vid_de_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vid_line <= 0;
      vid_beat <= 0;
      vid_line_open <= 1'b0;
      vid_hsync_q <= 1'b0;
      vid_de_q <= 1'b0;
    end else begin
      vid_hsync_q <= vid_hsync_i;
      vid_de_q <= vid_de_i;
      if (vid_rise) begin
        vid_line <= 0;
        vid_beat <= 0;
        vid_line_open <= 1'b0;
      end else if (vid_hsync_i && !vid_hsync_q) begin
        vid_line <= vid_line + int'(vid_line_open);
        vid_beat <= 0;
        vid_line_open <= 1'b0;
      end else if (vid_de_i) begin
        vid_beat <= vid_beat + 1;
        vid_line_open <= 1'b1;
      end
    end
  end

  // a block completed in the clock after the block before it
  logic pair_line;
  logic short_block_beat;

  assign pair_line = vid_line[0] || vid_line == int'(input_settings.height) - 1;
  assign short_block_beat = vid_de_i && vid_de_q && vid_beat != 0 &&
      (vid_beat * Ppc) % BlockCols == 0 && (vid_beat + 1) * Ppc >= int'(input_settings.width);

  // apb access phases
  logic apb_access;
  logic apb_write;
  logic apb_read;
  logic [ApbAddrWidth-1:0] apb_offset;
  logic commit_write;
  logic settings_write;
  logic status_write;

  assign apb_access = apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready;
  assign apb_write = apb_access && apb_req_i.pwrite;
  assign apb_read = apb_access && !apb_req_i.pwrite;
  assign apb_offset = {apb_req_i.paddr[ApbAddrWidth-1:2], 2'b00};
  assign commit_write = apb_write && apb_offset == RegCommit;
  assign settings_write = apb_write && apb_offset inside {RegCtrl, RegFrameSize, RegWindowX,
      RegWindowY, RegFill};
  assign status_write = apb_write && apb_offset == RegStatus;

  // clocks in reset after rst_ni rises, and the first clock after reset
  logic [ResetLag:0] release_history;
  logic reset_lag;
  logic reset_ended;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) release_history <= '0;
    else release_history <= {release_history[ResetLag-1:0], 1'b1};
  end

  assign reset_lag   = rst_ni && !release_history[ResetLag-1];
  assign reset_ended = release_history[ResetLag-1] && !release_history[ResetLag];

  // the covers only observe, so reset only mutes them
  /* verilator lint_off SYNCASYNCNET */

  // compressed words
  palette_word_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_taken && mem_req_i.wdata[127:126] == ModePalette);
  predict_word_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) predict_written);

  // one statement per code, because covers in a generate loop share one count
  step_code_0_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) predict_written && step_used(0));
  step_code_1_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) predict_written && step_used(1));
  step_code_2_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) predict_written && step_used(2));
  step_code_3_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) predict_written && step_used(3));
  step_code_4_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) predict_written && step_used(4));
  step_code_5_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) predict_written && step_used(5));
  step_code_6_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) predict_written && step_used(6));
  step_code_7_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) predict_written && step_used(7));

  clamp_low_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) written_clamps[0]);
  clamp_high_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) written_clamps[1]);

  one_color_block_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) block_valid && one_color);
  mode_tie_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      palette_valid && predict_valid && palette_result.error == predict_result.error);

  // block assembly
  held_block_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      input_settings.enable && pair_line && short_block_beat);
  peak_rate_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      block_valid ##2 block_valid ##2 block_valid ##2 block_valid);
  odd_height_last_row_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_taken && input_settings.height[0] && write_row == input_br - 1);
  short_width_last_block_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_taken && input_settings.width[2:0] != 0 && write_column == input_bpr - 1);
  window_clipped_x_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_taken && int'(input_settings.window_x1) >= input_bpr &&
      write_column == input_bpr - 1);
  window_clipped_y_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_taken && int'(input_settings.window_y1) >= input_br && write_row == input_br - 1);
  window_offset_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_taken && input_settings.window_x0 != 0 && input_settings.window_y0 != 0 &&
      write_column == int'(input_settings.window_x0) &&
      write_row == int'(input_settings.window_y0));
  window_empty_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      vid_rise ##1 input_settings.enable && window_empty);
  input_disabled_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vid_de_i && !input_settings.enable);
  de_gap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      vid_de_i ##1 !vid_de_i && !vid_hsync_i && !vid_vsync_i ##1 vid_de_i);
  geometry_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) geometry_error);

  // frame memory
  write_withheld_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_withheld);
  read_withheld_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_withheld);
  fifo_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_count == Depth);
  overrun_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) overrun);
  read_dropped_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cancel != '0 && (mem_req_i.valid && !mem_req_i.write || read_history != '0));
  return_at_cancel_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cancel != '0 && mem_rsp_i.rvalid);
  reads_at_scan_vsync_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scan_rise && read_history != '0);
  reserved_word_read_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rsp_i.rvalid && read_history[1] && mem_rsp_i.rdata[127]);
  stale_read_data_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rsp_i.rvalid && !read_history[1]);

  // the reset is the event here, so these two are not disabled by it
  reset_write_pending_c :
  cover property (@(posedge clk_i) rst_ni && write_withheld ##1 !rst_ni);
  reset_read_pending_c :
  cover property (@(posedge clk_i) rst_ni && mem_req_i.valid && !mem_req_i.write ##1 !rst_ni);

  // scan side
  underrun_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) underrun);
  scan_past_width_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      scan_de_i && scan_settings.enable && scan_line < int'(scan_settings.height) &&
      scan_beat * Ppc >= int'(scan_settings.width));
  scan_past_height_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      scan_de_i && scan_settings.enable && scan_line >= int'(scan_settings.height));
  scan_odd_last_line_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      scan_de_i && scan_settings.enable && scan_settings.height[0] &&
      scan_line == int'(scan_settings.height) - 1);
  scan_disabled_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scan_de_i && !scan_settings.enable);

  // registers
  commit_linked_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      commit_write && apb_req_i.pwdata[1:0] == 2'b01);
  commit_now_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      commit_write && apb_req_i.pwdata[1:0] == 2'b10);
  commit_both_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      commit_write && apb_req_i.pwdata[1:0] == 2'b11);
  commit_neither_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      commit_write && apb_req_i.pwdata[1:0] == 2'b00);
  commit_at_input_vsync_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_write && vid_rise);
  commit_at_scan_vsync_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_write && scan_rise);
  settings_at_vsync_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      settings_write && (vid_rise || scan_rise));
  status_clear_at_underrun_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_write && apb_req_i.pwdata[StatusUnderrun] && underrun);
  status_clear_at_overrun_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_write && apb_req_i.pwdata[StatusOverrun] && overrun);
  status_clear_at_geometry_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_write && apb_req_i.pwdata[StatusGeometry] && geometry_error);
  status_clear_at_input_frame_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_write && apb_req_i.pwdata[StatusInputFrame] && vid_rise);
  status_clear_at_scan_frame_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_write && apb_req_i.pwdata[StatusScanFrame] && scan_rise);
  counter_read_at_increment_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && (apb_offset == RegInputFrames && vid_rise ||
      apb_offset == RegScanFrames && scan_rise));
  size_clamped_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_offset == RegFrameSize && (apb_req_i.pwdata[11:0] == 0 ||
      int'(apb_req_i.pwdata[11:0]) > Cfg.max_width || apb_req_i.pwdata[27:16] == 0 ||
      int'(apb_req_i.pwdata[27:16]) > Cfg.max_height));
  slverr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_access && apb_rsp_i.pslverr);
  irq_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !irq_i ##1 irq_i);

  // first clock after reset
  apb_after_reset_c :
  cover property (@(posedge clk_i) reset_ended && apb_req_i.psel && !apb_req_i.penable);
  apb_write_after_reset_c :
  cover property (@(posedge clk_i)
      reset_ended && apb_req_i.psel && !apb_req_i.penable && apb_req_i.pwrite);
  vid_vsync_after_reset_c :
  cover property (@(posedge clk_i) reset_ended && vid_vsync_i);
  scan_vsync_after_reset_c :
  cover property (@(posedge clk_i) reset_ended && scan_vsync_i);

  // last clock of reset, after rst_ni has risen
  apb_setup_in_reset_c :
  cover property (@(posedge clk_i) reset_lag && apb_req_i.psel && !apb_req_i.penable);
  vid_vsync_in_reset_c :
  cover property (@(posedge clk_i) reset_lag && vid_vsync_i && !vid_vsync_q);
  scan_vsync_in_reset_c :
  cover property (@(posedge clk_i) reset_lag && scan_vsync_i && !scan_vsync_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind gfbc_top tb_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .vid_de_i      (vid_de_i),
    .vid_hsync_i   (vid_hsync_i),
    .vid_vsync_i   (vid_vsync_i),
    .scan_de_i     (scan_de_i),
    .scan_hsync_i  (scan_hsync_i),
    .scan_vsync_i  (scan_vsync_i),
    .mem_req_i     (mem_req_o),
    .mem_rsp_i     (mem_rsp_i),
    .apb_req_i     (apb_req_i),
    .apb_rsp_i     (apb_rsp_o),
    .irq_i         (irq_o),
    .input_settings(input_settings),
    .scan_settings (scan_settings),
    .block_valid   (block_valid),
    .block         (block),
    .geometry_error(geometry_error),
    .palette_valid (palette_valid),
    .palette_result(palette_result),
    .predict_valid (predict_valid),
    .predict_result(predict_result),
    .write_valid   (write_valid),
    .overrun       (overrun),
    .cancel        (cancel),
    .underrun      (underrun)
);
