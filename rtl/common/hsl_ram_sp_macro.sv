// Single-port RAM on SRAM macros

module hsl_ram_sp_macro #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 48,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  `include "hsl_assert.svh"

  localparam int unsigned MinMacroBits = 4097;
  localparam int unsigned MaxMacroDepth = 4096;

  // Pick the shallowest macro depth that holds the array
  function automatic int unsigned macro_depth(input int unsigned depth);
    if (depth <= 256) begin
      return 256;
    end else if (depth <= 512) begin
      return 512;
    end else if (depth <= 1024) begin
      return 1024;
    end else if (depth <= 2048) begin
      return 2048;
    end
    return 4096;
  endfunction

  // Widest macro at a depth
  function automatic int unsigned widest(input int unsigned depth);
    if (depth == 4096) begin
      return 16;
    end
    return 64;
  endfunction

  // Narrowest macro at a depth that holds the given bits
  function automatic int unsigned narrowest(input int unsigned depth, input int unsigned bits);
    if (depth == 2048) begin
      return 64;
    end else if (bits <= 8) begin
      return 8;
    end else if (bits <= 16) begin
      return 16;
    end else if (depth == 256 && bits > 32 && bits <= 48) begin
      return 48;
    end else if (bits <= 32) begin
      return 32;
    end
    return 64;
  endfunction

  localparam int unsigned MacroDepth = macro_depth(Depth);
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned FullWidth = widest(MacroDepth);
  localparam int unsigned NumMacros = (Width + FullWidth - 1) / FullWidth;
  localparam int unsigned LastWidth = narrowest(MacroDepth, Width - (NumMacros - 1) * FullWidth);
  localparam int unsigned PaddedWidth = (NumMacros - 1) * FullWidth + LastWidth;

  logic [MacroAddrWidth-1:0] macro_addr;
  logic [PaddedWidth-1:0]    macro_wdata;
  logic [PaddedWidth-1:0]    macro_rdata;
  logic                      write;
  logic                      read;

  assign macro_addr = MacroAddrWidth'(addr_i);
  assign macro_wdata = PaddedWidth'(wdata_i);
  assign write = req_i && we_i;
  assign read = req_i && !we_i;

  // Tile the width: full-width macros, then one narrow macro for the rest
  for (genvar index = 0; index < NumMacros; index++) begin : g_macro
    localparam int unsigned TileWidth = (index == NumMacros - 1) ? LastWidth : FullWidth;
    localparam int unsigned TileLsb = index * FullWidth;

    hsl_ram_sp_tile #(
      .Depth(MacroDepth),
      .Width(TileWidth)
    ) u_tile (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .write_i(write),
      .read_i (read),
      .addr_i (macro_addr),
      .wdata_i(macro_wdata[TileLsb+:TileWidth]),
      .rdata_o(macro_rdata[TileLsb+:TileWidth])
    );
  end

  assign rdata_o = macro_rdata[Width-1:0];

  // Padding bits of the last macro are written as zero and never read
  if (PaddedWidth > Width) begin : g_padding
    logic [PaddedWidth-Width-1:0] unused_rdata;
    assign unused_rdata = macro_rdata[PaddedWidth-1:Width];
  end

  // Refuse at elaboration what must stay in flops or needs a depth split
  if (Depth * Width < MinMacroBits) begin : g_too_small
    $error("%m: %0d x %0d bits stay in flops, not in a macro", Depth, Width);
  end
  if (Depth > MaxMacroDepth) begin : g_too_deep
    $error("%m: depth %0d exceeds the deepest macro", Depth);
  end

endmodule
