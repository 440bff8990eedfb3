// Clock, error count and verdict of a unit testbench, included in module tb

  localparam int unsigned MaxPrintedErrors = 20;

  logic clk = 1'b0;
  int   errors = 0;

  always #5 clk = ~clk;

  // Count one failed check and print the first few
  function automatic void fail(input string message);
    errors++;
    if (errors <= MaxPrintedErrors) $error("tb: %s", message);
  endfunction

  // Print the verdict and end the simulation
  task automatic finish_test(input int failures);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", failures);
    end
    $finish;
  endtask

  task automatic time_out();
    $display("TEST FAILED: time-out");
    $finish;
  endtask
