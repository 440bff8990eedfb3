// FIFO test

module tb;

  `include "hsl_unit_tb.svh"

  localparam int unsigned NumDepths = 4;
  localparam int unsigned Depths[NumDepths] = '{1, 2, 4, 5};

  logic [NumDepths-1:0] done;
  int                   bench_errors[NumDepths];

  for (genvar index = 0; index < NumDepths; index++) begin : g_depth
    fifo_bench #(
      .Depth (Depths[index]),
      .Stream(hsl_tb_random_pkg::StreamLane + index)
    ) u_bench (
      .clk_i   (clk),
      .done_o  (done[index]),
      .errors_o(bench_errors[index])
    );
  end

  initial begin
    int total;
    $display("tb: FIFO at depths 1, 2, 4 and 5");
    wait (&done);
    total = 0;
    foreach (bench_errors[index]) total += bench_errors[index];
    finish_test(total);
  end

endmodule
