// CRC-16 of the unit testbenches, polynomial 0x1021, most significant bit first

  // Shift the leading bits of a word into the CRC
  function automatic logic [15:0] crc_step(input logic [15:0] crc, input logic [31:0] data,
                                           input int bits);
    logic feedback;
    for (int index = 31; index > 31 - bits; index--) begin
      feedback = crc[15] ^ data[index];
      crc = crc << 1;
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  // Shift a 64-bit table word into the CRC
  function automatic logic [15:0] crc_bits(input logic [15:0] crc, input logic [63:0] data);
    return crc_step(crc_step(crc, data[63:32], 32), data[31:0], 32);
  endfunction
