// Frame checker: idle words inside a frame and nothing else

`timescale 1ns / 1ps

module tb;

  import hsl_tb_pkg::*;

  import "DPI-C" function int fc_frame_length();
  import "DPI-C" function int unsigned fc_frame_word(input int index);

  localparam logic [31:0] IdleWord = 32'hBCBC_BCBC;

  typedef enum int {
    Clean,
    IdleAfterHeader,
    IdleBetweenStubs,
    IdleAfterTrailerHeader,
    IdleInBody,
    IdleBeforeLastWord,
    ControlWordBetweenStubs,
    HeaderInBody,
    IdleWithoutControl,
    StubBetweenFrames
  } variant_e;

  int     failures = 0;
  longint cycle = 0;

  // Queue one expected frame of a small crossing with a few stubs
  function automatic void expect_frame(input int number);
    int handle;
    hm_model_reset(1);
    for (int index = 0; index < hm_gen_table(2); index++) begin
      hm_reg_write('h0400, hm_gen_table_address(index));
      for (int half = 0; half < 4; half++) hm_reg_write('h0401 + half, int'(hm_gen_table_half(index, half)));
    end
    hm_swap_request(0);
    handle = hm_xing_new();
    for (int pair = 0; pair < 5; pair++) begin
      hm_xing_push(handle, pair, 2 * pair, hm_hit_word(64 * pair + 20, 50 + number, 20, 6));
      hm_xing_push(handle, 8 + pair, 2 * pair, hm_hit_word(64 * pair + 20, 50 + number, 20, 6));
    end
    void'(hm_xing_start(handle, cycle, 0, 0));
    hm_xing_close(handle, 640, 0);
  endfunction

  function automatic void send(input logic [31:0] data, input bit ctrl);
    void'(hm_out_word(cycle, data, int'(ctrl)));
    cycle++;
  endfunction

  // Send the expected frame with one change and return the errors it caused
  function automatic int send_frame(input variant_e variant);
    int length;
    int errors_before;
    int stubs;
    errors_before = hm_errors();
    length = fc_frame_length();
    stubs = length - 18;
    if (variant == StubBetweenFrames) send(fc_frame_word(1), 1'b0);
    send(IdleWord, 1'b1);
    for (int index = 0; index < length; index++) begin
      bit ctrl;
      ctrl = index == 0 || index == stubs + 1;
      if (index == 1 && variant == IdleAfterHeader) send(IdleWord, 1'b1);
      if (index == 3 && variant == IdleBetweenStubs) send(IdleWord, 1'b1);
      if (index == 3 && variant == ControlWordBetweenStubs) send(32'h3000_0000, 1'b1);
      if (index == stubs + 2 && variant == IdleAfterTrailerHeader) send(IdleWord, 1'b1);
      if (index == stubs + 9 && variant == IdleInBody) send(IdleWord, 1'b1);
      if (index == stubs + 9 && variant == HeaderInBody) send(fc_frame_word(0), 1'b1);
      if (index == stubs + 9 && variant == IdleWithoutControl) send(IdleWord, 1'b0);
      if (index == length - 1 && variant == IdleBeforeLastWord) send(IdleWord, 1'b1);
      send(fc_frame_word(index), ctrl);
    end
    send(IdleWord, 1'b1);
    return hm_errors() - errors_before;
  endfunction

  initial begin
    variant_e variant;
    $display("tb: frame checker with idle words inside frames and misplaced words");
    variant = variant.first();
    forever begin
      int found;
      bit accepted;
      expect_frame(int'(variant));
      if (fc_frame_length() < 21) begin
        $error("tb: the expected frame of %s holds too few stubs", variant.name());
        failures++;
      end
      found = send_frame(variant);
      accepted = variant <= IdleBeforeLastWord;
      if (accepted && found != 0) begin
        $error("tb: %s: the checker found %0d errors in a frame the specification allows", variant.name(), found);
        failures++;
      end else if (!accepted && found == 0) begin
        $error("tb: %s: the checker accepted a frame the specification does not allow", variant.name());
        failures++;
      end else begin
        $display("tb: %s: %0d errors, as expected", variant.name(), found);
      end
      if (variant == variant.last()) break;
      variant = variant.next();
    end
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
