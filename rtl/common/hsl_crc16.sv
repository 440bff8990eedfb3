// CRC-16 accumulator

module hsl_crc16
  import hsl_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        clear_i,
  input  logic        en_i,
  input  logic [31:0] data_i,
  output logic [15:0] crc_o
);

  `include "hsl_assert.svh"

  logic [15:0] crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
    end else if (clear_i) begin
      crc_q <= CrcInit;
    end else if (en_i) begin
      crc_q <= crc16_word(crc_q, data_i);
    end
  end

  assign crc_o = crc_q;

  `HSL_ASSERT_NEVER(ClearWithData, clear_i && en_i, clk_i, rst_ni)

endmodule
