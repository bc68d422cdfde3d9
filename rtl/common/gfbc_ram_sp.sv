module gfbc_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     write_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic [        Width-1:0] wmask_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseFlops = Depth * Width <= FlopBitsMax;

  // macro sizes
  localparam int unsigned MacroDepthMin = 64;
  localparam int unsigned MacroDepthSmall = 256;
  localparam int unsigned MacroDepthMedium = 512;
  localparam int unsigned MacroDepthLarge = 1024;
  localparam int unsigned MacroDepthHuge = 2048;
  localparam int unsigned MacroDepthMax = 4096;
  localparam int unsigned MacroWidthEighth = 8;
  localparam int unsigned MacroWidthQuarter = 16;
  localparam int unsigned MacroWidthHalf = 32;
  localparam int unsigned MacroWidthThreeQuarters = 48;
  localparam int unsigned MacroWidthFull = 64;

  // macro shape
  localparam int unsigned MacroDepth = Depth <= MacroDepthMin ? MacroDepthMin :
                                       Depth <= MacroDepthSmall ? MacroDepthSmall :
                                       Depth <= MacroDepthMedium ? MacroDepthMedium :
                                       Depth <= MacroDepthLarge ? MacroDepthLarge :
                                       Depth <= MacroDepthHuge ? MacroDepthHuge : MacroDepthMax;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned FullWidth =
      MacroDepth == MacroDepthMax ? MacroWidthQuarter : MacroWidthFull;
  localparam int unsigned FullTiles = Width / FullWidth;
  localparam int unsigned RestWidth = Width % FullWidth;

  // the 64-word and 2048-word macros come only at full width
  function automatic int unsigned rest_macro_width(int unsigned depth, int unsigned bits);
    if (depth == MacroDepthMin || depth == MacroDepthHuge) begin
      return MacroWidthFull;
    end
    if (bits <= MacroWidthEighth) begin
      return MacroWidthEighth;
    end
    if (bits <= MacroWidthQuarter) begin
      return MacroWidthQuarter;
    end
    if (bits <= MacroWidthHalf) begin
      return MacroWidthHalf;
    end
    if (bits <= MacroWidthThreeQuarters && depth == MacroDepthSmall) begin
      return MacroWidthThreeQuarters;
    end
    return MacroWidthFull;
  endfunction

  localparam int unsigned RestMacroWidth = RestWidth == 0 ? 0 : rest_macro_width(
      MacroDepth, RestWidth
  );
  localparam int unsigned Tiles = FullTiles + (RestWidth == 0 ? 0 : 1);
  localparam int unsigned PaddedWidth = FullTiles * FullWidth + RestMacroWidth;

  if (UseFlops) begin : gen_flops

    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && write_i) begin
        memory_q[addr_i] <= (memory_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !write_i) begin
        rdata_q <= memory_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    logic                      macro_enable;
    logic                      macro_write;
    logic                      macro_read;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [   PaddedWidth-1:0] macro_wdata;
    logic [   PaddedWidth-1:0] macro_mask;
    // padding bits of the last macro are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PaddedWidth-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_enable = req_i;
    assign macro_write = req_i && write_i;
    assign macro_read = req_i && !write_i;
    assign macro_addr = MacroAddrWidth'(addr_i);
    assign macro_wdata = PaddedWidth'(wdata_i);
    assign macro_mask = PaddedWidth'(wmask_i);
    assign rdata_o = macro_rdata[Width-1:0];

    for (genvar tile = 0; tile < Tiles; tile++) begin : gen_tile
      localparam int unsigned Offset = tile * FullWidth;
      localparam int unsigned Bits = tile < FullTiles ? FullWidth : RestMacroWidth;

      logic [Bits-1:0] tile_wdata;
      logic [Bits-1:0] tile_mask;
      logic [Bits-1:0] tile_rdata;

      assign tile_wdata = macro_wdata[Offset+:Bits];
      assign tile_mask = macro_mask[Offset+:Bits];
      assign macro_rdata[Offset+:Bits] = tile_rdata;

      // A_DLY is tied high as the macro datasheets recommend
      `define GFBC_RAM_MACRO(macro_name) \
      macro_name u_macro ( \
          .A_CLK      (clk_i), \
          .A_MEN      (macro_enable), \
          .A_WEN      (macro_write), \
          .A_REN      (macro_read), \
          .A_ADDR     (macro_addr), \
          .A_DIN      (tile_wdata), \
          .A_DLY      (1'b1), \
          .A_DOUT     (tile_rdata), \
          .A_BM       (tile_mask), \
          .A_BIST_CLK (1'b0), \
          .A_BIST_EN  (1'b0), \
          .A_BIST_MEN (1'b0), \
          .A_BIST_WEN (1'b0), \
          .A_BIST_REN (1'b0), \
          .A_BIST_ADDR('0), \
          .A_BIST_DIN ('0), \
          .A_BIST_BM  ('0) \
      );

      if (MacroDepth == 64 && Bits == 64) begin : gen_64x64
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
      end else if (MacroDepth == 256 && Bits == 8) begin : gen_256x8
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist)
      end else if (MacroDepth == 256 && Bits == 16) begin : gen_256x16
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
      end else if (MacroDepth == 256 && Bits == 32) begin : gen_256x32
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
      end else if (MacroDepth == 256 && Bits == 48) begin : gen_256x48
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
      end else if (MacroDepth == 256 && Bits == 64) begin : gen_256x64
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
      end else if (MacroDepth == 512 && Bits == 8) begin : gen_512x8
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist)
      end else if (MacroDepth == 512 && Bits == 16) begin : gen_512x16
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
      end else if (MacroDepth == 512 && Bits == 32) begin : gen_512x32
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
      end else if (MacroDepth == 512 && Bits == 64) begin : gen_512x64
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
      end else if (MacroDepth == 1024 && Bits == 8) begin : gen_1024x8
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
      end else if (MacroDepth == 1024 && Bits == 16) begin : gen_1024x16
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
      end else if (MacroDepth == 1024 && Bits == 32) begin : gen_1024x32
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
      end else if (MacroDepth == 1024 && Bits == 64) begin : gen_1024x64
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
      end else if (MacroDepth == 2048 && Bits == 64) begin : gen_2048x64
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
      end else if (MacroDepth == 4096 && Bits == 8) begin : gen_4096x8
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
      end else if (MacroDepth == 4096 && Bits == 16) begin : gen_4096x16
        `GFBC_RAM_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
      end else begin : gen_no_macro
        $error("gfbc_ram_sp: no SRAM macro of %0d x %0d", MacroDepth, Bits);
      end
      `undef GFBC_RAM_MACRO
    end

  end

  // configuration checks
  if (Depth < 2) begin : gen_bad_depth
    $error("gfbc_ram_sp: Depth must be at least 2");
  end
  if (!UseFlops && Depth > MacroDepthMax) begin : gen_too_deep
    $error("gfbc_ram_sp: Depth %0d exceeds the deepest SRAM macro", Depth);
  end

  // assertions
`ifndef SYNTHESIS
  AddressInRange :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth);
`endif

endmodule
