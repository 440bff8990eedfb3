// CRC-16 functions against the C reference

module tb;

  `include "hsl_unit_tb.svh"

  import hsl_pkg::*;
  import hsl_tb_random_pkg::*;

  import "DPI-C" function int crc16_ref_word(input int crc, input int word);
  import "DPI-C" function int crc16_ref_half(input int crc, input int half);
  import "DPI-C" function int crc16_ref_check();

  localparam int unsigned Words = 20000;

  logic [15:0] crc;
  logic [15:0] expected;
  logic [31:0] word;
  logic [15:0] half;
  int          frames;

  initial begin
    errors = 0;
    frames = 0;

    if (crc16_ref_check() != 1) begin
      errors++;
      $error("C reference misses the check value of 123456789");
    end

    // Check the published value through the word and half-word steps
    crc = crc16_word(CrcInit, "1234");
    crc = crc16_word(crc, "5678");
    crc = crc16_half(crc, {8'h39, 8'h00});
    expected = 16'(crc16_ref_half(int'(crc16_ref_word(int'(crc16_ref_word(16'hFFFF, "1234")), "5678")),
                                  int'({8'h39, 8'h00})));
    if (crc != expected) begin
      errors++;
      $error("fixed text: crc %h, reference %h", crc, expected);
    end

    // Run frames of random words, each closed by a half word
    $display("tb: %0d random words in frames of up to 64 words", Words);
    crc = CrcInit;
    expected = 16'hFFFF;
    for (int index = 0; index < Words; index++) begin
      @(negedge clk);
      word = random_word(StreamMain);
      crc = crc16_word(crc, word);
      expected = 16'(crc16_ref_word(int'(expected), int'(word)));
      if (random_range(StreamMain, 63) == 0) begin
        half = 16'(random_word(StreamMain));
        crc = crc16_half(crc, half);
        expected = 16'(crc16_ref_half(int'(expected), int'(half)));
        frames++;
      end
      if (crc != expected) begin
        errors++;
        $error("word %0d: crc %h, reference %h", index, crc, expected);
        break;
      end
      if (frames > 0 && random_range(StreamMain, 63) == 0) begin
        crc = CrcInit;
        expected = 16'hFFFF;
      end
    end

    $display("tb: %0d words and %0d closing half words checked", Words, frames);
    finish_test(errors);
  end

endmodule
