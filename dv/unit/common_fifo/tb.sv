// FIFO test

module tb;

  localparam int unsigned NumDepths = 4;
  localparam int unsigned Depths[NumDepths] = '{1, 2, 4, 5};

  logic                 clk = 1'b0;
  logic [NumDepths-1:0] done;
  int                   errors[NumDepths];

  always #5 clk = ~clk;

  for (genvar index = 0; index < NumDepths; index++) begin : g_depth
    fifo_bench #(
      .Depth(Depths[index])
    ) u_bench (
      .clk_i   (clk),
      .done_o  (done[index]),
      .errors_o(errors[index])
    );
  end

  initial begin
    int total;
    $display("tb: FIFO at depths 1, 2, 4 and 5");
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule
