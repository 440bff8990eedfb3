// Frame scoreboard against the reference model

`timescale 1ns / 1ps

interface hsl_tb_scoreboard (
  input logic     clk_i,
  hsl_tb_hit_bfm  hits,
  hsl_tb_fcmd_bfm fcmd,
  hsl_tb_i2c_bfm  i2c
);

  import hsl_tb_pkg::*;

  // Hand one output word to the model's frame checker
  function automatic void check_word(input longint at, input logic [31:0] data, input logic ctrl);
    if (hm_out_word(at, data, int'(ctrl)) != 0) begin
      errors++;
      $error("tb: frame check failed at cycle %0d", at);
    end
  endfunction

  // Wait until every expected frame has been seen
  task automatic drain(input int max_cycles = 20000);
    int waited;
    @(posedge clk_i);
    hits.idle();
    fcmd.idle();
    next_start_cycle = -1;
    waited = 0;
    while (hm_frames_pending() > 0 && waited < max_cycles) begin
      @(posedge clk_i);
      waited++;
    end
    if (hm_frames_pending() > 0) begin
      fail($sformatf("%0d frames missing after %0d cycles", hm_frames_pending(), max_cycles));
    end
    repeat (20) @(posedge clk_i);
    kick();
  endtask

  // Intake reject counters of both layers against the model
  task automatic check_reject_counters();
    string causes[6] = '{"window", "parity", "range", "duplicate", "order", "cap"};
    for (int layer = 0; layer < 2; layer++) begin
      for (int cause = 0; cause < 6; cause++) begin
        i2c.reg_check((layer ? RegCntRej1 : RegCntRej0) + cause, hm_expected_rej_total(layer, cause),
                      $sformatf("CNT_REJ_%s layer %0d", causes[cause], layer));
      end
    end
  endtask

  // Drain, print the summary and the verdict, and end the simulation
  task automatic finish(input string test_name);
    int total;
    int waited;
    drain();

    // Let every held crossing go out, then check that nothing is left
    waited = 0;
    while (hm_trig_outstanding() > 0 && waited < 100000) begin
      @(posedge clk_i);
      waited++;
      if (waited % 1000 == 0) kick();
    end
    void'(hm_trig_finish());
    total = errors + hm_errors();
    $display("tb: %0d cycles simulated", cycle);
    $display("tb: %s: %0d frames checked, latency max %0d cycles, most stubs passed %0d, %0d idle words inside frames",
             test_name, hm_frames_checked(), hm_latency_max(), hm_passed_max(), hm_idle_fill());
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors (%0d testbench, %0d model)", total, errors, hm_errors());
    end
    $finish;
  endtask

endinterface
