// SECDED correction and detection harness

module secded_formal
  import hsl_pkg::*;
#(
  parameter int unsigned DataWidth = 16
) (
  input logic [DataWidth-1:0] data,
  // Bit positions of up to two flips in the codeword
  input logic [6:0]           first,
  input logic [6:0]           second,
  input logic [1:0]           flips
);

  localparam int unsigned CheckWidth = secded_check_width(DataWidth);
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;

  logic [CheckWidth-1:0] check;
  logic [CodeWidth-1:0]  flip;
  logic [CodeWidth-1:0]  received;
  logic [DataWidth-1:0]  corrected;
  logic                  single;
  logic                  double;

  hsl_secded_enc #(
    .DataWidth(DataWidth)
  ) u_enc (
    .data_i (data),
    .check_o(check)
  );

  // Build the flip pattern from distinct positions inside the codeword
  always_comb begin
    flip = '0;
    if (flips >= 2'd1) begin
      flip[first] = 1'b1;
    end
    if (flips == 2'd2) begin
      flip[second] = 1'b1;
    end
  end

  assign received = {check, data} ^ flip;

  hsl_secded_dec #(
    .DataWidth(DataWidth)
  ) u_dec (
    .data_i  (received[DataWidth-1:0]),
    .check_i (received[CodeWidth-1:DataWidth]),
    .data_o  (corrected),
    .single_o(single),
    .double_o(double)
  );

  always_comb begin
    assume (first < 7'(CodeWidth));
    assume (second < 7'(CodeWidth));
    assume (first != second);
    assume (flips <= 2'd2);

    // A clean word passes unchanged and unflagged
    if (flips == 2'd0) begin
      CleanWord : assert (!single && !double && corrected == data);
    end
    // Every single flip is corrected and flagged single
    if (flips == 2'd1) begin
      SingleCorrected : assert (single && !double && corrected == data);
    end
    // Every double flip is flagged double and never single
    if (flips == 2'd2) begin
      DoubleDetected : assert (double && !single);
    end
  end

endmodule
