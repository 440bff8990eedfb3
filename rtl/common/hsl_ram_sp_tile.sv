// One single-port SRAM macro

module hsl_ram_sp_tile #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 48,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 req_i,
  input  logic                 write_i,
  input  logic                 read_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  `include "hsl_assert.svh"

  // Tie off the test port and write every bit. A_DLY is tied high as the
  // macro datasheet recommends.
`define HSL_SRAM_1P(MACRO) \
    MACRO u_sram ( \
      .A_CLK      (clk_i), \
      .A_MEN      (req_i), \
      .A_WEN      (write_i), \
      .A_REN      (read_i), \
      .A_ADDR     (addr_i), \
      .A_DIN      (wdata_i), \
      .A_DLY      (1'b1), \
      .A_DOUT     (rdata_o), \
      .A_BM       ({Width{1'b1}}), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR({AddrWidth{1'b0}}), \
      .A_BIST_DIN ({Width{1'b0}}), \
      .A_BIST_BM  ({Width{1'b0}}) \
    );

  localparam int unsigned Shape = Depth * 1000 + Width;

  // Select the macro by shape
  if (Shape == 256_008) begin : g_256x8
    `HSL_SRAM_1P(RM_IHPSG13_1P_256x8_c3_bm_bist)
  end else if (Shape == 256_016) begin : g_256x16
    `HSL_SRAM_1P(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (Shape == 256_032) begin : g_256x32
    `HSL_SRAM_1P(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (Shape == 256_048) begin : g_256x48
    `HSL_SRAM_1P(RM_IHPSG13_1P_256x48_c2_bm_bist)
  end else if (Shape == 256_064) begin : g_256x64
    `HSL_SRAM_1P(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (Shape == 512_008) begin : g_512x8
    `HSL_SRAM_1P(RM_IHPSG13_1P_512x8_c3_bm_bist)
  end else if (Shape == 512_016) begin : g_512x16
    `HSL_SRAM_1P(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (Shape == 512_032) begin : g_512x32
    `HSL_SRAM_1P(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (Shape == 512_064) begin : g_512x64
    `HSL_SRAM_1P(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (Shape == 1024_008) begin : g_1024x8
    `HSL_SRAM_1P(RM_IHPSG13_1P_1024x8_c2_bm_bist)
  end else if (Shape == 1024_016) begin : g_1024x16
    `HSL_SRAM_1P(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (Shape == 1024_032) begin : g_1024x32
    `HSL_SRAM_1P(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (Shape == 1024_064) begin : g_1024x64
    `HSL_SRAM_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (Shape == 2048_064) begin : g_2048x64
    `HSL_SRAM_1P(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else if (Shape == 4096_008) begin : g_4096x8
    `HSL_SRAM_1P(RM_IHPSG13_1P_4096x8_c3_bm_bist)
  end else if (Shape == 4096_016) begin : g_4096x16
    `HSL_SRAM_1P(RM_IHPSG13_1P_4096x16_c3_bm_bist)
  end else begin : g_no_macro
    $error("%m: no single-port macro of %0d x %0d", Depth, Width);
    assign rdata_o = '0;
  end

`undef HSL_SRAM_1P

  `HSL_ASSERT_NEVER(ReadAndWrite, read_i && write_i, clk_i, 1'b1)

endmodule
