// Table readback and swap timing test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned NumBanks = 2;

  `include "hsl_table_dut.svh"

  logic [TableWordBits-1:0] image[NumBanks][TableWordsPerBank];

  assign end_out_ready = 1'b1;

  `include "hsl_unit_crc16.svh"

  function automatic logic [15:0] bank_crc(input int unsigned bank);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int word = 0; word < TableWordsPerBank; word++) crc = crc_bits(crc, image[bank][word]);
    return crc;
  endfunction

  // Step to just after the next rising edge, where registers show the current cycle
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // Start a readback and toggle the bank select, while stopped, in busy cycle swap_at (0 for none).
  // Return the number of busy cycles up to the first clear.
  task automatic readback_pass(input int swap_at, output int busy_cycles,
                               output bit busy_after_swap);
    busy_cycles = 0;
    busy_after_swap = 1'b0;
    access.readback_start = 1'b1;
    next_cycle();
    access.readback_start = 1'b0;
    while (status.readback_busy) begin
      busy_cycles++;
      if (busy_cycles == swap_at) begin
        bank_select = !bank_select;
        next_cycle();
        busy_after_swap = status.readback_busy;
        if (status.readback_busy) busy_cycles++;
        while (status.readback_busy) next_cycle();
        break;
      end
      next_cycle();
    end
  endtask

  task automatic check_crc(input string label, input int unsigned bank);
    logic [15:0] crc;
    crc = bank_crc(bank);
    for (int copy = 0; copy < NumTableCopies; copy++) begin
      if (status.readback_crc[copy] != crc) begin
        errors++;
        $error("%s: readback CRC of copy %0d is %h, expected %h for bank %0d", label, copy,
               status.readback_crc[copy], crc, bank);
      end
    end
    $display("tb: %s readback CRC %h, bank %0d expected %h", label, status.readback_crc[0], bank,
             crc);
  endtask

  initial begin
    int length;
    int busy_cycles;
    bit busy_after;

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    run = 1'b0;
    cand_valid = '0;
    cand = '0;
    cand_slot = '0;
    end_in_valid = 1'b0;
    end_in = '0;
    tags = '0;
    bank_select = 1'b0;
    swap_pending = 1'b0;
    cfg_back = '0;
    access = '0;
    stub_ready = '1;
    errors = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int word = 0; word < TableWordsPerBank; word++) image[bank][word] = '0;
    end

    $display("tb: reset and start-up writes");
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    next_cycle();
    while (!status.init_done) next_cycle();

    // Load the shadow bank
    $display("tb: loading bank 1 while stopped");
    for (int word = 0; word < TableWordsPerBank; word++) begin
      image[1][word] = 64'(random_bits(StreamMain, 64));
      access.write = 1'b1;
      access.addr = TableWordAddrWidth'(word);
      access.wdata = image[1][word];
      next_cycle();
      access.write = 1'b0;
      next_cycle();
      if (refused) begin
        errors++;
        $error("shadow write to %0d refused", word);
      end
    end
    repeat (4) next_cycle();

    $display("tb: one readback pass without a swap");
    readback_pass(0, length, busy_after);
    $display("tb: readback busy for %0d cycles", length);
    check_crc("no swap", 1);

    $display("tb: swap in the second last busy cycle, bank 0 becomes the shadow bank");
    readback_pass(length - 1, busy_cycles, busy_after);
    if (!busy_after) begin
      errors++;
      $error("swap in busy cycle %0d of %0d did not restart the readback", length - 1, length);
    end
    check_crc("swap in the second last busy cycle", 0);

    // The swap request meets a readback that still reads as busy, so the readback must restart
    // on the new shadow bank
    $display("tb: swap in the last busy cycle, bank 1 becomes the shadow bank");
    readback_pass(length, busy_cycles, busy_after);
    if (!busy_after) begin
      errors++;
      $error("swap in the last busy cycle (%0d) did not restart the readback", length);
    end
    check_crc("swap in the last busy cycle", 1);

    finish_test(errors);
  end

  initial begin
    repeat (200000) @(posedge clk);
    time_out();
  end

endmodule
