// One-port RAM wrapper, flops or fakeram macros by size
//
// Arrays of up to 4,096 bits are built from flops. Larger ones are tiled onto
// the fakeram macros: the upper address bits pick a depth tile, width tiles
// sit side by side, and the read data mux is steered by the tile of the last
// read. Read data appears the cycle after the read and holds until the next one.

module gmb_ram_sp #(
    parameter  int unsigned DEPTH     = 1024,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 ram_en,
    input  logic                 ram_we,
    input  logic [AddrWidth-1:0] ram_addr,
    input  logic [    WIDTH-1:0] ram_wdata,
    output logic [    WIDTH-1:0] ram_rdata
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned TotalBits = DEPTH * WIDTH;

  // Macro shapes
  localparam int unsigned LargeDepth = 2048;
  localparam int unsigned LargeWidth = 39;
  localparam int unsigned SmallDepth = 256;
  localparam int unsigned NarrowWidth = 32;
  localparam int unsigned WideWidth = 34;

  typedef enum logic [1:0] {
    MACRO_2048X39,
    MACRO_256X32,
    MACRO_256X34
  } macro_kind_e;

  function automatic int unsigned ceil_ratio(input int unsigned value, input int unsigned unit);
    return (value + unit - 1) / unit;
  endfunction

  function automatic int unsigned padding_bits(input int unsigned width, input int unsigned unit);
    return ceil_ratio(width, unit) * unit - width;
  endfunction

  function automatic macro_kind_e pick_macro(input int unsigned depth, input int unsigned width);
    if (depth > SmallDepth) begin
      return MACRO_2048X39;
    end
    if (padding_bits(width, WideWidth) < padding_bits(width, NarrowWidth)) begin
      return MACRO_256X34;
    end
    return MACRO_256X32;
  endfunction

  if (TotalBits <= FlopBitsMax) begin : g_flops

    logic [WIDTH-1:0] ram_array_q [DEPTH];
    logic [WIDTH-1:0] ram_rdata_q;

    always_ff @(posedge clk) begin
      if (ram_en && ram_we) begin
        ram_array_q[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) begin
        ram_rdata_q <= ram_array_q[ram_addr];
      end
    end

    assign ram_rdata = ram_rdata_q;

  end else begin : g_macros

    localparam macro_kind_e MacroKind = pick_macro(DEPTH, WIDTH);
    localparam int unsigned MacroDepth = (MacroKind == MACRO_2048X39) ? LargeDepth : SmallDepth;
    localparam int unsigned MacroWidth =
        (MacroKind == MACRO_2048X39) ? LargeWidth :
        (MacroKind == MACRO_256X34) ? WideWidth : NarrowWidth;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned DepthTiles = ceil_ratio(DEPTH, MacroDepth);
    localparam int unsigned WidthTiles = ceil_ratio(WIDTH, MacroWidth);
    localparam int unsigned PaddedWidth = WidthTiles * MacroWidth;
    localparam int unsigned SelectWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

    logic [   PaddedWidth-1:0] padded_wdata;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [   SelectWidth-1:0] tile_select;
    logic [    DepthTiles-1:0] tile_enable;
    logic [   PaddedWidth-1:0] tile_rdata   [DepthTiles];

    // Write data and address split
    assign padded_wdata = PaddedWidth'(ram_wdata);

    if (AddrWidth >= MacroAddrWidth) begin : g_addr_cut
      assign macro_addr = ram_addr[MacroAddrWidth-1:0];
    end else begin : g_addr_extend
      assign macro_addr = MacroAddrWidth'(ram_addr);
    end

    if (DepthTiles > 1) begin : g_tile_select
      assign tile_select = ram_addr[AddrWidth-1:MacroAddrWidth];
    end else begin : g_single_tile
      assign tile_select = '0;
    end

    // Macro array
    for (genvar depth_tile = 0; depth_tile < DepthTiles; depth_tile++) begin : g_depth
      assign tile_enable[depth_tile] = ram_en && (tile_select == SelectWidth'(depth_tile));

      for (genvar width_tile = 0; width_tile < WidthTiles; width_tile++) begin : g_width
        localparam int unsigned Low = width_tile * MacroWidth;

        if (MacroKind == MACRO_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable[depth_tile]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[Low+:MacroWidth]),
              .rd_out (tile_rdata[depth_tile][Low+:MacroWidth])
          );
        end else if (MacroKind == MACRO_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable[depth_tile]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[Low+:MacroWidth]),
              .rd_out (tile_rdata[depth_tile][Low+:MacroWidth])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable[depth_tile]),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[Low+:MacroWidth]),
              .rd_out (tile_rdata[depth_tile][Low+:MacroWidth])
          );
        end
      end
    end

    // Read data mux
    if (DepthTiles > 1) begin : g_read_mux
      logic [SelectWidth-1:0] tile_select_q;

      // No reset, because the flop only steers read data, which is undefined
      // until the first read, and that read loads it.
      always_ff @(posedge clk) begin
        if (ram_en && !ram_we) begin
          tile_select_q <= tile_select;
        end
      end

      assign ram_rdata = tile_rdata[tile_select_q][WIDTH-1:0];
    end else begin : g_read_direct
      assign ram_rdata = tile_rdata[0][WIDTH-1:0];
    end

  end

endmodule
