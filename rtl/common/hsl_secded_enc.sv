// SECDED encoder

module hsl_secded_enc
  import hsl_pkg::*;
#(
  parameter int unsigned DataWidth = 64,
  localparam int unsigned CheckWidth = secded_check_width(DataWidth)
) (
  input  logic [DataWidth-1:0]  data_i,
  output logic [CheckWidth-1:0] check_o
);

  `include "hsl_assert.svh"

  localparam int unsigned HammingBits = CheckWidth - 1;
  localparam int unsigned CodeLength = DataWidth + HammingBits;

  // Place data bits at the non-power-of-two positions of the Hamming code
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

  logic [HammingBits-1:0] hamming;

  // Form each Hamming bit over the positions that carry its bit
  always_comb begin
    hamming = '0;
    for (int unsigned data_index = 0; data_index < DataWidth; data_index++) begin
      for (int unsigned check_index = 0; check_index < HammingBits; check_index++) begin
        if (((data_position(data_index) >> check_index) & 1) != 0) begin
          hamming[check_index] ^= data_i[data_index];
        end
      end
    end
  end

  // Append overall parity over data and Hamming bits
  assign check_o = {(^data_i) ^ (^hamming), hamming};

endmodule
