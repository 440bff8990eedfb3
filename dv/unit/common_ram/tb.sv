// Single-port RAM wrapper test

module tb;

  localparam int unsigned NumShapes = 5;
  localparam int unsigned Depths[NumShapes] = '{1024, 256, 256, 256, 1024};
  localparam int unsigned Widths[NumShapes] = '{22, 48, 72, 156, 39};

  logic                 clk = 1'b0;
  logic [NumShapes-1:0] done;
  int                   errors[NumShapes];

  always #5 clk = ~clk;

  for (genvar index = 0; index < NumShapes; index++) begin : g_shape
    ram_bench #(
      .Depth(Depths[index]),
      .Width(Widths[index])
    ) u_bench (
      .clk_i   (clk),
      .done_o  (done[index]),
      .errors_o(errors[index])
    );
  end

  initial begin
    int total;
`ifdef HSL_RAM_MACROS
    $display("tb: RAM wrapper on SRAM macro models");
`else
    $display("tb: RAM wrapper on its behavioural model");
`endif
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
