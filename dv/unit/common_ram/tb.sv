// Single-port RAM wrapper test

module tb;

  `include "hsl_unit_tb.svh"

  localparam int unsigned NumShapes = 5;
  localparam int unsigned Depths[NumShapes] = '{1024, 256, 256, 256, 1024};
  localparam int unsigned Widths[NumShapes] = '{22, 48, 72, 156, 39};

  logic [NumShapes-1:0] done;
  int                   bench_errors[NumShapes];

  for (genvar index = 0; index < NumShapes; index++) begin : g_shape
    ram_bench #(
      .Depth(Depths[index]),
      .Width (Widths[index]),
      .Stream(hsl_tb_random_pkg::StreamLane + index)
    ) u_bench (
      .clk_i   (clk),
      .done_o  (done[index]),
      .errors_o(bench_errors[index])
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
    foreach (bench_errors[index]) total += bench_errors[index];
    finish_test(total);
  end

endmodule
