// CRC-16 accumulator test against the C reference

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import "DPI-C" function int crc16_ref_word(input int crc, input int word);
  import "DPI-C" function int crc16_ref_check();

  localparam int unsigned Cycles = 20000;

  logic        rst_n;
  logic        clear;
  logic        en;
  logic [31:0] data;
  logic [15:0] crc;

  logic [15:0] expected;
  int          words;

  hsl_crc16 u_dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .clear_i(clear),
    .en_i   (en),
    .data_i (data),
    .crc_o  (crc)
  );

  // Step the reference on each edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= 16'hFFFF;
    end else if (clear) begin
      expected <= 16'hFFFF;
    end else if (en) begin
      expected <= 16'(crc16_ref_word(int'(expected), int'(data)));
      words++;
    end
  end

  CrcMatches: assert property (@(posedge clk) crc == expected)
  else begin
    errors++;
    $error("crc %h, reference %h", crc, expected);
  end

  initial begin
    errors = 0;
    words = 0;
    clear = 1'b0;
    en = 1'b0;
    data = '0;

    if (crc16_ref_check() != 1) begin
      errors++;
      $error("C reference misses the check value of 123456789");
    end

    // Make a falling edge even when the simulator starts the reset low
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    $display("tb: %0d cycles of random words, clears and resets", Cycles);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      clear = (random_range(StreamMain, 63) == 0);
      en = !clear && (random_range(StreamMain, 3) != 0);
      data = random_word(StreamMain);
      if (random_range(StreamMain, 4999) == 0) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    @(negedge clk);
    en = 1'b0;
    @(negedge clk);
    $display("tb: %0d words checked", words);
    finish_test(errors);
  end

endmodule
