// SECDED encoder and decoder bench for one data width

module secded_bench
  import hsl_pkg::*;
#(
  parameter int unsigned DataWidth = 16,
  parameter int unsigned AllPairWords = 4,
  parameter int unsigned RandomPairs = 4000,
  parameter int unsigned Words = 32,
  parameter int          Stream = 0
) (
  input  logic clk_i,
  output logic done_o,
  output int   errors_o
);

  import hsl_tb_random_pkg::*;

  localparam int unsigned CheckWidth = secded_check_width(DataWidth);
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;

  logic [DataWidth-1:0]  data;
  logic [CheckWidth-1:0] check;
  logic [CodeWidth-1:0]  flip;
  logic [CodeWidth-1:0]  received;
  logic [DataWidth-1:0]  corrected;
  logic                  single;
  logic                  double;
  int                    flips;
  int                    errors;
  int                    clean_checks;
  int                    single_checks;
  int                    double_checks;

  hsl_secded_enc #(
    .DataWidth(DataWidth)
  ) u_enc (
    .data_i (data),
    .check_o(check)
  );

  assign received = {check, data} ^ flip;
  assign flips = $countones(flip);

  hsl_secded_dec #(
    .DataWidth(DataWidth)
  ) u_dec (
    .data_i  (received[DataWidth-1:0]),
    .check_i (received[CodeWidth-1:DataWidth]),
    .data_o  (corrected),
    .single_o(single),
    .double_o(double)
  );

  // Check every pattern once a cycle
  CleanWord: assert property (@(posedge clk_i) disable iff (done_o)
    flips == 0 |-> !single && !double && corrected == data)
  else begin
    errors++;
    $error("width %0d: clean word %h flagged or changed", DataWidth, data);
  end

  SingleCorrected: assert property (@(posedge clk_i) disable iff (done_o)
    flips == 1 |-> single && !double && corrected == data)
  else begin
    errors++;
    $error("width %0d: single flip %h of %h not corrected", DataWidth, flip, data);
  end

  DoubleDetected: assert property (@(posedge clk_i) disable iff (done_o)
    flips == 2 |-> double && !single)
  else begin
    errors++;
    $error("width %0d: double flip %h of %h not detected", DataWidth, flip, data);
  end

  always @(posedge clk_i) begin
    if (!done_o) begin
      case (flips)
        0: clean_checks++;
        1: single_checks++;
        2: double_checks++;
        default: ;
      endcase
    end
  end

  // Draw a word with random bits
  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] word;
    for (int index = 0; index < DataWidth; index += 32) begin
      word = (word << 32) | DataWidth'(random_word(Stream));
    end
    return word;
  endfunction

  // Apply one pattern on the falling edge, checked on the next rising edge
  task automatic apply(input logic [DataWidth-1:0] word, input logic [CodeWidth-1:0] pattern);
    @(negedge clk_i);
    data = word;
    flip = pattern;
  endtask

  initial begin
    logic [DataWidth-1:0] word;
    done_o = 1'b0;
    errors = 0;
    clean_checks = 0;
    single_checks = 0;
    double_checks = 0;
    data = '0;
    flip = '0;

    for (int word_index = 0; word_index < Words; word_index++) begin
      // Corner words first, then random ones
      case (word_index)
        0: word = '0;
        1: word = '1;
        default: word = random_data();
      endcase

      apply(word, '0);
      for (int first = 0; first < CodeWidth; first++) begin
        apply(word, CodeWidth'(1) << first);
      end

      if (word_index < AllPairWords) begin
        for (int first = 0; first < CodeWidth; first++) begin
          for (int second = first + 1; second < CodeWidth; second++) begin
            apply(word, (CodeWidth'(1) << first) | (CodeWidth'(1) << second));
          end
        end
      end
    end

    // Random double flips on random words
    for (int pair = 0; pair < RandomPairs; pair++) begin
      int first;
      int second;
      first = random_range(Stream, CodeWidth - 1);
      second = (first + 1 + random_range(Stream, CodeWidth - 2)) % CodeWidth;
      apply(random_data(), (CodeWidth'(1) << first) | (CodeWidth'(1) << second));
    end

    @(negedge clk_i);
    done_o = 1'b1;
    $display("secded width %0d: %0d clean, %0d single, %0d double patterns checked", DataWidth,
             clean_checks, single_checks, double_checks);
  end

  assign errors_o = errors;

endmodule
