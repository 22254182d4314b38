// ============================================================================
// pag_ram_sp.sv : Single-port synchronous RAM wrapper
// ============================================================================

module pag_ram_sp #(
    parameter int DEPTH = 4096,
    parameter int WIDTH = 88
) (
    input  logic                     clk,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

`ifndef PAG_SRAM_MACROS

  // ==========================================================================
  // Behavioral model
  // ==========================================================================

  logic [WIDTH-1:0] mem     [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // A plain always lets testbenches deposit words into mem by hierarchical
  // path, which always_ff forbids to any second writer.
  always @(posedge clk) begin
    if (en_i && we_i) begin
      mem[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk) begin
    if (en_i && !we_i) begin
      rdata_q <= mem[addr_i];
    end
  end

  assign rdata_o = rdata_q;

`else

  // ==========================================================================
  // IHP SG13G2 1P macros
  // ==========================================================================

  // Kit sizes used: 256, 512, 1024, 2048 and 4096 words. The 8192x32 macro
  // has no Liberty file, so it cannot be timed and is left out.
  function automatic bit macro_exists(input int depth, input int width);
    case (depth)
      256:     return width inside {8, 16, 32, 48, 64};
      512:     return width inside {8, 16, 32, 64};
      1024:    return width inside {8, 16, 32, 64};
      2048:    return width == 64;
      4096:    return width inside {8, 16};
      default: return 1'b0;
    endcase
  endfunction

  // Smallest macro depth that holds DEPTH words
  function automatic int macro_depth(input int depth);
    for (int candidate = 256; candidate <= 4096; candidate *= 2) begin
      if (candidate >= depth) begin
        return candidate;
      end
    end
    return 0;
  endfunction

  // Widest macro that fits the bits left, else the narrowest that covers them
  function automatic int slice_width(input int depth, input int remaining);
    for (int width = 64; width >= 8; width--) begin
      if (macro_exists(depth, width) && width <= remaining) begin
        return width;
      end
    end
    for (int width = 8; width <= 64; width++) begin
      if (macro_exists(depth, width)) begin
        return width;
      end
    end
    return 0;
  endfunction

  function automatic int slice_lsb(input int depth, input int index);
    int lsb;
    lsb = 0;
    for (int slice = 0; slice < index; slice++) begin
      lsb += slice_width(depth, WIDTH - lsb);
    end
    return lsb;
  endfunction

  function automatic int slice_count(input int depth);
    int lsb;
    int count;
    lsb   = 0;
    count = 0;
    while (lsb < WIDTH && slice_width(
        depth, WIDTH - lsb
    ) > 0) begin
      lsb += slice_width(depth, WIDTH - lsb);
      count++;
    end
    return count;
  endfunction

  localparam int MacroDepth = macro_depth(DEPTH);
  localparam int MacroAddrWidth = $clog2(MacroDepth);
  localparam int SliceCount = slice_count(MacroDepth);

  if (MacroDepth == 0) begin : g_depth_check
    $fatal(1, "pag_ram_sp: no single-port macro holds %0d words", DEPTH);
  end

  logic [MacroAddrWidth-1:0] macro_addr;

  assign macro_addr = MacroAddrWidth'(addr_i);

  // One macro instance with its test and bit-mask pins tied off
  `define PAG_RAM_SP_MACRO(NAME) \
    NAME u_macro ( \
        .A_CLK      (clk), \
        .A_MEN      (en_i), \
        .A_WEN      (we_i), \
        .A_REN      (!we_i), \
        .A_ADDR     (macro_addr), \
        .A_DIN      (slice_wdata), \
        .A_DLY      (1'b1), \
        .A_DOUT     (slice_rdata), \
        .A_BM       ({SliceWidth{1'b1}}), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR({MacroAddrWidth{1'b0}}), \
        .A_BIST_DIN ({SliceWidth{1'b0}}), \
        .A_BIST_BM  ({SliceWidth{1'b0}}) \
    );

  for (genvar slice = 0; slice < SliceCount; slice++) begin : g_slice
    localparam int Lsb = slice_lsb(MacroDepth, slice);
    localparam int SliceWidth = slice_width(MacroDepth, WIDTH - Lsb);
    localparam int UsedWidth = (SliceWidth < WIDTH - Lsb) ? SliceWidth : WIDTH - Lsb;

    logic [SliceWidth-1:0] slice_wdata;
    logic [SliceWidth-1:0] slice_rdata;

    assign slice_wdata = SliceWidth'(wdata_i[Lsb+:UsedWidth]);
    assign rdata_o[Lsb+:UsedWidth] = slice_rdata[UsedWidth-1:0];

    if (MacroDepth == 256 && SliceWidth == 8) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist)
    end else if (MacroDepth == 256 && SliceWidth == 16) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
    end else if (MacroDepth == 256 && SliceWidth == 32) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
    end else if (MacroDepth == 256 && SliceWidth == 48) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
    end else if (MacroDepth == 256 && SliceWidth == 64) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
    end else if (MacroDepth == 512 && SliceWidth == 8) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist)
    end else if (MacroDepth == 512 && SliceWidth == 16) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
    end else if (MacroDepth == 512 && SliceWidth == 32) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
    end else if (MacroDepth == 512 && SliceWidth == 64) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
    end else if (MacroDepth == 1024 && SliceWidth == 8) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
    end else if (MacroDepth == 1024 && SliceWidth == 16) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
    end else if (MacroDepth == 1024 && SliceWidth == 32) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
    end else if (MacroDepth == 1024 && SliceWidth == 64) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
    end else if (MacroDepth == 2048 && SliceWidth == 64) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
    end else if (MacroDepth == 4096 && SliceWidth == 8) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
    end else if (MacroDepth == 4096 && SliceWidth == 16) begin : g_macro
      `PAG_RAM_SP_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
    end

    // Pad bits of the last slice
    if (UsedWidth < SliceWidth) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^slice_rdata[SliceWidth-1:UsedWidth];
    end
  end

  `undef PAG_RAM_SP_MACRO

`endif

endmodule
