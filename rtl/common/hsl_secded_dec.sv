// SECDED decoder

module hsl_secded_dec
  import hsl_pkg::*;
#(
  parameter int unsigned DataWidth = 64,
  localparam int unsigned CheckWidth = secded_check_width(DataWidth)
) (
  input  logic [DataWidth-1:0]  data_i,
  input  logic [CheckWidth-1:0] check_i,
  output logic [DataWidth-1:0]  data_o,
  output logic                  single_o,
  output logic                  double_o
);

  `include "hsl_assert.svh"

  localparam int unsigned HammingBits = CheckWidth - 1;
  localparam int unsigned CodeLength = DataWidth + HammingBits;

  function automatic int unsigned data_position(input int unsigned data_index);
    int unsigned position;
    int unsigned seen;
    position = 0;
    seen = 0;
    for (int unsigned pos = 1; pos <= CodeLength; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        if (seen == data_index) begin
          position = pos;
        end
        seen++;
      end
    end
    return position;
  endfunction

  logic [HammingBits-1:0] syndrome;
  logic                   parity_error;

  // Recompute the Hamming bits and compare
  always_comb begin
    syndrome = check_i[HammingBits-1:0];
    for (int unsigned data_index = 0; data_index < DataWidth; data_index++) begin
      for (int unsigned check_index = 0; check_index < HammingBits; check_index++) begin
        if (((data_position(data_index) >> check_index) & 1) != 0) begin
          syndrome[check_index] ^= data_i[data_index];
        end
      end
    end
  end

  assign parity_error = (^data_i) ^ (^check_i);

  // Correct the data bit the syndrome points at
  always_comb begin
    data_o = data_i;
    for (int unsigned data_index = 0; data_index < DataWidth; data_index++) begin
      if (parity_error && (syndrome == HammingBits'(data_position(data_index)))) begin
        data_o[data_index] = ~data_i[data_index];
      end
    end
  end

  // Classify: odd parity is one flip, even parity with a syndrome is two
  assign single_o = parity_error;
  assign double_o = !parity_error && (syndrome != '0);

endmodule
