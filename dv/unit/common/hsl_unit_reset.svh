// Reset pulse of a unit testbench, included in module tb after rst_n and rst_tmr_n

  // Give the reset a falling edge whatever the start state, then release it just after the third
  // clock edge
  task automatic reset();
    rst_n = 1'b0;
    rst_tmr_n = '0;
    #1;
    rst_n = 1'b1;
    rst_tmr_n = '1;
    #1;
    rst_n = 1'b0;
    rst_tmr_n = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    rst_tmr_n = '1;
  endtask
