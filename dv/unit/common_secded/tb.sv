// SECDED encoder and decoder test

module tb;

  `include "hsl_unit_tb.svh"

  import hsl_pkg::*;

  // Fragment store words are 70 bits (right) and 71 bits (left)
  localparam int unsigned NumWidths = 7;
  localparam int unsigned Widths[NumWidths] = '{16, 22, 32, StoreDataWidth, TableWordBits, 70, 71};

  logic [NumWidths-1:0] done;
  int                   bench_errors[NumWidths];

  for (genvar index = 0; index < NumWidths; index++) begin : g_width
    secded_bench #(
      .DataWidth(Widths[index]),
      .AllPairWords(8),
      .RandomPairs(20000),
      .Stream     (hsl_tb_random_pkg::StreamLane + index)
    ) u_bench (
      .clk_i   (clk),
      .done_o  (done[index]),
      .errors_o(bench_errors[index])
    );
  end

  initial begin
    int total;
    $display("tb: SECDED at data widths 16, 22, 32, %0d, %0d, 70 and 71", StoreDataWidth, TableWordBits);
    wait (&done);
    total = 0;
    foreach (bench_errors[index]) total += bench_errors[index];
    finish_test(total);
  end

endmodule
