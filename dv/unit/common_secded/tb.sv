// SECDED encoder and decoder test

module tb;

  import hsl_pkg::*;

  localparam int unsigned NumWidths = 5;
  localparam int unsigned Widths[NumWidths] = '{16, 22, 32, StoreDataWidth, TableWordBits};

  logic clk = 1'b0;
  logic [NumWidths-1:0] done;
  int errors[NumWidths];

  always #5 clk = ~clk;

  for (genvar index = 0; index < NumWidths; index++) begin : g_width
    secded_bench #(
      .DataWidth(Widths[index]),
      .AllPairWords(8),
      .RandomPairs(20000)
    ) u_bench (
      .clk_i   (clk),
      .done_o  (done[index]),
      .errors_o(errors[index])
    );
  end

  initial begin
    int total;
    $display("tb: SECDED at data widths 16, 22, 32, %0d and %0d", StoreDataWidth, TableWordBits);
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
