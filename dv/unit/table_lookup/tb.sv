// Acceptance table test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned Crossings = 24;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned HotWords = 6;
  localparam int unsigned ScrubBound = 4200;

  typedef struct packed {
    logic [1:0]  valid;
    stub_t [1:0] stub;
  } pair_t;

  `include "hsl_table_dut.svh"

  // Reference state: word contents per bank and double-error marks per copy
  logic [TableWordBits-1:0] image[NumBanks][TableWordsPerBank];
  bit double_mark[NumTableCopies][NumBanks][TableWordsPerBank];
  int unsigned hot_word[NumRegions][HotWords];

  pair_t expected_pairs[NumRegions][$];
  back_stats_t expected_ends[$];
  int stubs_seen;
  int ends_seen;
  int lookups_done;
  int double_events;
  int single_events;
  int scrub_single_events;
  int scrub_double_events;
  int refusals;
  int model_doubles;
  bit random_ready;

  // Memory access from the testbench
  logic inject_valid;
  int unsigned inject_region;
  int unsigned inject_copy;
  int unsigned inject_bank;
  int unsigned inject_word;
  logic [TableRamWidth-1:0] inject_mask;
  logic [TableRamWidth-1:0] peek_value[NumRegions][NumTableCopies][NumBanks];
  int unsigned peek_word;

  // Per-lane drivers, so that no two processes write one vector
  logic [1:0] cand_valid_lane[NumRegions];
  candidate_t [1:0] cand_lane[NumRegions];

  for (genvar region = 0; region < NumRegions; region++) begin : g_drive
    assign cand_valid[region] = cand_valid_lane[region];
    assign cand[region] = cand_lane[region];
  end

  for (genvar region = 0; region < NumRegions; region++) begin : g_mem
    for (genvar copy = 0; copy < NumTableCopies; copy++) begin : g_copy
      for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
        always @(negedge clk) begin
          if (inject_valid && inject_region == region && inject_copy == copy && inject_bank == bank) begin
            u_dut.g_lane[region].u_lane.g_copy[copy].g_bank[bank].u_ram.mem[inject_word] ^= inject_mask;
          end
          peek_value[region][copy][bank] = u_dut.g_lane[region].u_lane.g_copy[copy].g_bank[bank].u_ram.mem[peek_word];
        end
      end
    end
  end

  `include "hsl_unit_crc16.svh"

  function automatic logic [TableRamWidth-1:0] random_word72();
    return TableRamWidth'(random_bits(StreamMain, TableRamWidth));
  endfunction

  // Flip bits of one stored word
  task automatic inject(input int unsigned region, input int unsigned copy, input int unsigned bank,
                        input int unsigned word, input logic [TableRamWidth-1:0] mask);
    @(posedge clk);
    inject_region = region;
    inject_copy   = copy;
    inject_bank   = bank;
    inject_word   = word;
    inject_mask   = mask;
    inject_valid  = 1'b1;
    @(negedge clk);
    #1 inject_valid = 1'b0;
  endtask

  function automatic logic [TableRamWidth-1:0] one_bit(input int unsigned position);
    logic [TableRamWidth-1:0] mask;
    mask = '0;
    mask[position] = 1'b1;
    return mask;
  endfunction

  function automatic logic [TableRamWidth-1:0] two_bits();
    int unsigned first;
    int unsigned second;
    first = random_range(StreamMain, TableRamWidth - 1);
    do second = random_range(StreamMain, TableRamWidth - 1); while (second == first);
    return one_bit(first) | one_bit(second);
  endfunction

  // Shadow write through the access port, with the outcome expected
  task automatic shadow_write(input int unsigned addr, input logic [63:0] data,
                              input bit expect_refused);
    int unsigned shadow;
    shadow = !u_dut.u_ctrl.bank_q.active_bank;
    @(posedge clk);
    access.write <= 1'b1;
    access.addr  <= TableWordAddrWidth'(addr);
    access.wdata <= data;
    @(posedge clk);
    access.write <= 1'b0;
    @(negedge clk);
    if (refused !== expect_refused) begin
      errors++;
      $error("shadow write to %0d: refused %0b, expected %0b", addr, refused, expect_refused);
    end
    if (!refused) begin
      image[shadow][addr] = data;
      for (int copy = 0; copy < NumTableCopies; copy++) double_mark[copy][shadow][addr] = 0;
    end
  endtask

  // Expected stub of one candidate
  function automatic bit lookup(input candidate_t candidate, input int unsigned copy,
                                input int unsigned bank, input int unsigned slot,
                                output stub_t result, output bit was_double);
    logic [TableAddrWidth-1:0] addr;
    logic [3:0] entry;
    addr = candidate.addr;
    entry = image[bank][addr[14:4]][4*addr[3:0]+:4];
    was_double = double_mark[copy][bank][addr[14:4]];
    if (was_double) entry = cfg_back[slot].default_decision;
    result.col_half = candidate.col_half;
    result.row_half = candidate.row_half;
    result.bend = candidate.addr.bend;
    result.dt_bin = candidate.addr.dt_bin;
    result.rt_bin = candidate.addr.rt_bin;
    result.quality = entry[2:0];
    return entry[3];
  endfunction

  function automatic candidate_t random_candidate(input int unsigned region);
    candidate_t candidate;
    logic [TableAddrWidth-1:0] addr;
    int unsigned word;
    word = (random_range(StreamLane + region, 1) == 0) ? hot_word[region][random_range(StreamLane + region, HotWords-1)] :
        (region * TableWordsPerMacro + random_range(StreamLane + region, TableWordsPerMacro - 1));
    addr = {TableWordAddrWidth'(word), 4'(random_word(StreamLane + region))};
    candidate.addr = addr;
    candidate.col_half = ColHalfWidth'(random_word(StreamLane + region));
    candidate.row_half = RowHalfWidth'(random_word(StreamLane + region));
    return candidate;
  endfunction

  // Drive one lane of one crossing and record what it must give
  task automatic drive_lane(input int unsigned region, input int unsigned pairs,
                            input int unsigned slot);
    int unsigned bank;
    int gap;
    bank = tags[slot].bank_select;
    for (int index = 0; index < pairs; index++) begin
      logic [1:0] valid;
      candidate_t [1:0] pair;
      pair_t expected;
      gap = (random_range(StreamLane + region, 3) == 0) ? random_range(StreamLane + region, 3, 1) : 0;
      if (gap != 0) begin
        cand_valid_lane[region] <= '0;
        repeat (gap) @(posedge clk);
      end
      valid   = 2'(random_range(StreamLane + region, 3, 1));
      pair[0] = random_candidate(region);
      pair[1] = random_candidate(region);
      cand_valid_lane[region] <= valid;
      cand_lane[region] <= pair;
      @(negedge clk);
      while (!cand_ready[region]) @(negedge clk);
      @(posedge clk);
      expected = '0;
      for (int which = 0; which < 2; which++) begin
        int unsigned copy;
        bit was_double;
        stub_t result;
        copy = which ^ (region >= NumRegions / 2 ? 1 : 0);
        if (valid[which]) begin
          expected.valid[which] = lookup(pair[which], copy, bank, slot, result, was_double);
          if (expected.valid[which]) expected.stub[which] = result;
          if (was_double) model_doubles++;
          lookups_done++;
        end
      end
      if (expected.valid != '0) expected_pairs[region].push_back(expected);
    end
    cand_valid_lane[region] <= '0;
  endtask

  // One crossing through every lane, then its end record
  task automatic run_crossing(input int unsigned number, input int unsigned pairs);
    int unsigned slot;
    back_stats_t record;
    slot = number % NumSlots;
    cand_slot <= SlotWidth'(slot);
    model_doubles = 0;
    @(posedge clk);
    for (int region = 0; region < NumRegions; region++) begin
      automatic int unsigned lane = region;
      automatic int unsigned count = random_range(StreamMain, pairs);
      fork
        drive_lane(lane, count, slot);
      join_none
    end
    wait fork;
    record = '0;
    record.slot = SlotWidth'(slot);
    record.store_double = 16'(random_word(StreamMain));
    record.window_dropped = 16'(random_word(StreamMain));
    record.table_double = 16'(random_range(StreamMain, 3));
    expected_ends.push_back(record);
    expected_ends[$].table_double = record.table_double + 16'(model_doubles);
    end_in <= record;
    end_in_valid <= 1'b1;
    @(negedge clk);
    while (!end_in_ready) @(negedge clk);
    @(posedge clk);
    end_in_valid <= 1'b0;
  endtask

  // Check stubs as they leave
  always @(posedge clk) begin
    if (rst_n) begin
      for (int region = 0; region < NumRegions; region++) begin
        if (stub_ready[region] && stub_valid[region] != '0) begin
          if (expected_pairs[region].size() == 0) begin
            errors++;
            $error("lane %0d: unexpected stubs %b", region, stub_valid[region]);
          end else begin
            pair_t expected;
            expected = expected_pairs[region].pop_front();
            if (stub_valid[region] != expected.valid
                || (expected.valid[0] && stub[region][0] != expected.stub[0])
                || (expected.valid[1] && stub[region][1] != expected.stub[1])) begin
              errors++;
              $error("lane %0d: stubs %b %h %h, expected %b %h %h", region, stub_valid[region],
                     stub[region][1], stub[region][0], expected.valid, expected.stub[1],
                     expected.stub[0]);
            end
            stubs_seen++;
          end
        end
      end
      if (end_out_valid && end_out_ready) begin
        for (int region = 0; region < NumRegions; region++) begin
          if (expected_pairs[region].size() != 0) begin
            errors++;
            $error("end record of slot %0d before %0d stubs of lane %0d", end_out.slot,
                   expected_pairs[region].size(), region);
          end
        end
        if (expected_ends.size() == 0) begin
          errors++;
          $error("unexpected end record");
        end else begin
          back_stats_t expected;
          expected = expected_ends.pop_front();
          if (end_out !== expected) begin
            errors++;
            $error("end record %h, expected %h", end_out, expected);
          end
        end
        ends_seen++;
      end
      single_events += table_single;
      double_events += table_double;
      scrub_single_events += scrub_single;
      scrub_double_events += scrub_double;
      if (refused) refusals++;
    end
  end

  // Backpressure from the packer side
  always @(posedge clk) begin
    for (int region = 0; region < NumRegions; region++) begin
      stub_ready[region] <= random_ready ? (random_range(StreamReady, 3) != 0) : 1'b1;
    end
    end_out_ready <= random_ready ? (random_range(StreamReady, 1) == 0) : 1'b1;
  end

  task automatic readback_check(input string label);
    logic [15:0] crc;
    int unsigned shadow;
    shadow = !u_dut.u_ctrl.bank_q.active_bank;
    crc = 16'hFFFF;
    for (int word = 0; word < TableWordsPerBank; word++) crc = crc_bits(crc, image[shadow][word]);
    @(posedge clk);
    access.readback_start <= 1'b1;
    @(posedge clk);
    access.readback_start <= 1'b0;
    @(posedge clk);
    if (!status.readback_busy) begin
      errors++;
      $error("%s: readback did not start", label);
    end
    while (status.readback_busy) @(posedge clk);
    for (int copy = 0; copy < NumTableCopies; copy++) begin
      bit marked;
      marked = 0;
      for (int word = 0; word < TableWordsPerBank; word++)
      marked |= double_mark[copy][shadow][word];
      if (marked) begin
        if (!status.readback_double) begin
          errors++;
          $error("%s: readback of copy %0d with a double error not flagged", label, copy);
        end
      end else if (status.readback_crc[copy] != crc) begin
        errors++;
        $error("%s: readback CRC of copy %0d is %h, expected %h", label, copy,
               status.readback_crc[copy], crc);
      end
    end
    $display("tb: %s readback CRC %h, single %0b, double %0b", label, crc, status.readback_single,
             status.readback_double);
  endtask

  initial begin
    int unsigned repair_region[4];
    int unsigned repair_word[4];
    int unsigned repair_copy[4];
    logic [TableRamWidth-1:0] repair_value[4];
    int unsigned active;

    // Drop reset after time zero so that the asynchronous reset sees an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    run = 1'b0;
    for (int region = 0; region < NumRegions; region++) begin
      cand_valid_lane[region] = '0;
      cand_lane[region] = '0;
    end
    cand_slot = '0;
    end_in_valid = 1'b0;
    end_in = '0;
    tags = '0;
    bank_select = 1'b0;
    swap_pending = 1'b0;
    access = '0;
    inject_valid = 1'b0;
    peek_word = 0;
    random_ready = 1'b0;
    errors = 0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      cfg_back[slot] = '0;
      cfg_back[slot].default_decision = 4'(random_word(StreamMain));
    end
    for (int region = 0; region < NumRegions; region++) begin
      for (int index = 0; index < HotWords; index++) begin
        hot_word[region][index] = region * TableWordsPerMacro +
            random_range(StreamMain, TableWordsPerMacro - 1, 128);
      end
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int word = 0; word < TableWordsPerBank; word++) image[bank][word] = '0;
    end

    $display("tb: reset and start-up writes");
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    shadow_write(5, 64'h1234, 1);

    // A readback start during the start-up writes is ignored
    @(posedge clk);
    access.readback_start <= 1'b1;
    @(posedge clk);
    access.readback_start <= 1'b0;
    repeat (2) @(posedge clk);
    if (status.init_done || status.readback_busy) begin
      errors++;
      $error("readback start during start-up: init_done %0b, readback_busy %0b", status.init_done,
             status.readback_busy);
    end
    while (!status.init_done) @(posedge clk);
    $display("tb: start-up done");

    // Load bank 1, check its readback, then swap it in while stopped
    $display("tb: loading the shadow bank");
    for (int word = 0; word < TableWordsPerBank; word++)
    shadow_write(word, 64'(random_bits(StreamMain, 64)), 0);
    readback_check("loaded");
    inject(3, 1, 1, hot_word[3][0] % TableWordsPerMacro, one_bit(17));
    readback_check("single error");
    if (!status.readback_single || status.readback_double) begin
      errors++;
      $error("readback flags single %0b double %0b after one flip", status.readback_single,
             status.readback_double);
    end
    bank_select = 1'b1;
    repeat (2) @(posedge clk);
    if (u_dut.u_ctrl.bank_q.active_bank != 1'b1) begin
      errors++;
      $error("swap while stopped did not take effect");
    end
    for (int slot = 0; slot < NumSlots; slot++) tags[slot].bank_select = 1'b1;
    run = 1'b1;

    // Double errors on hot words, some in each copy
    for (int region = 0; region < NumRegions; region++) begin
      int unsigned copy;
      copy = random_range(StreamMain, 1);
      inject(region, copy, 1, hot_word[region][1] % TableWordsPerMacro, two_bits());
      double_mark[copy][1][hot_word[region][1]] = 1;
    end

    $display("tb: crossings at full rate");
    for (int number = 0; number < Crossings / 3; number++) run_crossing(number, 40);

    // Single errors in the active bank must be repaired within one sweep
    $display("tb: scrub repair under lookup load");
    active = u_dut.u_ctrl.bank_q.active_bank;
    for (int index = 0; index < 4; index++) begin
      repair_region[index] = random_range(StreamMain, NumRegions - 1);
      repair_copy[index] = index % 2;
      repair_word[index] = 100 + index;
      peek_word = repair_word[index];
      @(negedge clk);
      @(negedge clk);
      repair_value[index] = peek_value[repair_region[index]][repair_copy[index]][active];
      inject(repair_region[index], repair_copy[index], active, repair_word[index], one_bit(
             random_range(StreamMain, 71)));
    end
    fork
      begin
        for (int number = Crossings / 3; number < Crossings / 3 + 4; number++)
        run_crossing(number, 120);
      end
      begin
        repeat (ScrubBound) @(posedge clk);
        for (int index = 0; index < 4; index++) begin
          peek_word = repair_word[index];
          @(negedge clk);
          @(negedge clk);
          if (peek_value[repair_region[index]][repair_copy[index]][active] !== repair_value[index]) begin
            errors++;
            $error("word %0d of region %0d copy %0d not repaired within %0d cycles",
                   repair_word[index], repair_region[index], repair_copy[index], ScrubBound);
          end
        end
      end
    join

    // Random backpressure and a swap in mid-crossing
    $display("tb: swap during traffic");
    random_ready = 1'b1;
    begin
      int unsigned number;
      int unsigned new_bank;
      number   = Crossings / 3 + 4;
      new_bank = !u_dut.u_ctrl.bank_q.active_bank;
      fork
        run_crossing(number, 30);
        begin
          repeat (20) @(posedge clk);
          swap_pending = 1'b1;
          shadow_write(7, 64'hDEAD, 1);
          repeat (5) @(posedge clk);
          bank_select = 1'(new_bank);
          tags[(number+1)%NumSlots].bank_select = 1'(new_bank);
          tags[(number+2)%NumSlots].bank_select = 1'(new_bank);
          tags[(number+3)%NumSlots].bank_select = 1'(new_bank);
          swap_pending = 1'b0;
          shadow_write(8, 64'hBEEF, 1);
        end
      join
      tags[number%NumSlots].bank_select = 1'(new_bank);
      shadow_write(9, 64'hF00D, 1);
      fork
        run_crossing(number + 1, 30);
        begin
          while (u_dut.u_ctrl.bank_q.active_bank != 1'(new_bank)) @(posedge clk);
          repeat (2) @(posedge clk);
          for (int word = 0; word < 64; word++)
          shadow_write(word * 32, 64'(random_bits(StreamExtra, 64)), 0);
        end
      join
      number += 2;
      while (number < Crossings) begin
        run_crossing(number, 30);
        number++;
      end
    end

    // Readback of the old bank, now shadow, with its double errors
    readback_check("after swap");

    repeat (50) @(posedge clk);
    if (expected_ends.size() != 0) begin
      errors++;
      $error("%0d end records missing", expected_ends.size());
    end
    if (double_events != 0 && ends_seen == 0) errors++;
    $display("tb: %0d lookups, %0d stub pairs, %0d end records", lookups_done, stubs_seen,
             ends_seen);
    $display("tb: lookup single %0d, double %0d, scrub single %0d, double %0d, refused writes %0d",
             single_events, double_events, scrub_single_events, scrub_double_events, refusals);
    if (scrub_single_events < 4) begin
      errors++;
      $error("scrubber counted %0d single errors, expected at least 4", scrub_single_events);
    end
    if (scrub_double_events == 0) begin
      errors++;
      $error("scrubber counted no double error");
    end
    if (seu) begin
      errors++;
      $error("voter mismatch without upsets");
    end
    finish_test(errors);
  end

  initial begin
    repeat (2000000) @(posedge clk);
    time_out();
  end

endmodule
