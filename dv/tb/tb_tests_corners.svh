// Readback, scrub repair, correlation abort, overload and single flip cases, included in module tb

  localparam int AbortStubLimit = 64;

  // Trailer fields of every stub frame on the output, as the testbench sees them
  typedef struct {
    int number;
    int stubs;
    int field[32];
  } seen_trailer_t;

  seen_trailer_t seen_trailers[$];
  bit            trailer_capture = 1'b0;

  // Parse the output into stub frames and keep their trailers; spy segments and idle words are skipped
  task automatic capture_trailers();
    seen_trailer_t trailer;
    int state;
    int body;
    state = 0;
    body = 0;
    while (trailer_capture) begin
      @(negedge clk);
      if (rst_n !== 1'b1) begin
        state = 0;
        continue;
      end
      if (out_ctrl === 1'b1 && out_data === IdleWord) continue;
      case (state)
        0: begin
          if (out_ctrl === 1'b1 && out_data[31:28] == 4'h1) begin
            trailer.number = int'(out_data[15:0]);
            trailer.stubs = 0;
            state = out_data[27:24] == 4'h0 ? 1 : 3;
          end
        end
        1: begin
          if (out_ctrl === 1'b0) begin
            trailer.stubs++;
          end else if (out_data[31:28] == 4'h2) begin
            state = 2;
            body = 0;
          end
        end
        2: begin
          trailer.field[2*body] = int'(out_data[31:16]);
          trailer.field[2*body+1] = int'(out_data[15:0]);
          body++;
          if (body == 16) begin
            seen_trailers.push_back(trailer);
            state = 0;
          end
        end
        3: begin
          if (out_ctrl === 1'b1 && out_data[31:28] == 4'h2) begin
            state = 4;
            body = 0;
          end
        end
        default: begin
          body++;
          if (body == 2) state = 0;
        end
      endcase
    end
  endtask

  // Start or stop keeping the trailers of every stub frame
  task automatic trailers_keep(input bit on);
    trailer_capture = on;
    if (on) begin
      seen_trailers.delete();
      fork
        capture_trailers();
      join_none
    end
  endtask

  // Trailer fields of one stub frame against values worked out from the hit words
  task automatic trailer_expect(input int number, input int fields[$], input int values[$],
                                input string label);
    int found;
    found = 0;
    foreach (seen_trailers[index]) begin
      if (seen_trailers[index].number != number) continue;
      found++;
      foreach (fields[entry]) begin
        if (seen_trailers[index].field[fields[entry]] != values[entry]) begin
          fail($sformatf("%s: frame %0d trailer field %0d is %0d, expected %0d", label, number,
                         fields[entry] + 1, seen_trailers[index].field[fields[entry]], values[entry]));
        end
      end
    end
    if (found != 1) fail($sformatf("%s: %0d frames numbered %0d, expected 1", label, found, number));
  endtask

  // Trailer fields of one stub frame against the model, once the model has been seen to give the values
  // that the case is built for
  task automatic trailer_expect_model(input int number, input int fields[$], input int built[$],
                                      input string label);
    int values[$];
    foreach (fields[entry]) begin
      int expected;
      expected = hm_expected_field(number, fields[entry]);
      $display("tb: %s: frame %0d trailer field %0d, model %0d, case built for %0d", label, number,
               fields[entry] + 1, expected, built[entry]);
      if (expected != built[entry]) begin
        fail($sformatf("%s: the model gives %0d in trailer field %0d of frame %0d, the case is built for %0d",
                       label, expected, fields[entry] + 1, number, built[entry]));
      end
      values.push_back(expected);
    end
    trailer_expect(number, fields, values, label);
  endtask

  // Readback restart

  // Cycles from the call of a register read to the cycle in which its value is sampled
  int read_lead = 0;

  task automatic measure_read_lead();
    int value;
    longint called;
    called = cycle;
    i2c.reg_read(RegStatus, value);
    read_lead = int'(i2c.data_cycle - called);
    $display("tb: a register read samples its value %0d cycles after the call", read_lead);
  endtask

  // Read STATUS so that it is sampled no earlier than the given cycle, and compare the whole value
  task automatic status_at(input longint sample_cycle, input int expected, input string label,
                           output longint sampled);
    while (cycle + read_lead < sample_cycle) @(posedge clk);
    i2c.reg_check(RegStatus, expected, {"STATUS ", label});
    sampled = i2c.data_cycle;
  endtask

  function automatic int status_value(input bit running, input int bank, input bit busy,
                                      input bit single, input bit double);
    return 1 | (int'(running) << StatusRunning) | (bank << StatusBankSelect) |
           (int'(busy) << StatusReadbackBusy) | (int'(single) << StatusReadbackSingle) |
           (int'(double) << StatusReadbackDouble);
  endfunction

  // Flip bits of one word of one copy of a bank
  task automatic table_flip(input int copy, input int bank, input int word, input logic [511:0] mask,
                            input string label);
    $display("tb: %s in table word %0d of copy %0d, bank %0d", label, word, copy, bank);
    ram_error(table_macro(copy, bank, word), 256, 72, word % TableMacroWords, mask);
    if (ram_applied != 1) fail($sformatf("%0d RAMs changed for word %0d, expected 1", ram_applied, word));
  endtask

  // Put the model's code word back into both copies of a bank
  task automatic table_restore(input int bank, input int word);
    table_ram_access(bank, word, RamWriteNow);
    hm_table_set_double(bank, word, 0);
  endtask

  task automatic readback_start(output longint started);
    i2c.reg_write(RegControl, control_value | (1 << ControlReadbackStart));
    started = cycle;
    $display("tb: readback started at cycle %0d", started);
  endtask

  // A bank change during a readback restarts it from word 0 on the new shadow bank. The restart must
  // forget what the first part of the pass found, so each case plants a double error that only the
  // first part reads and a single error that only the restarted pass reads. Words 124 and 125 of a
  // region macro hold bends 15 and -16, which no lookup reads at a bend window of 8.
  task automatic test_readback_restart();
    int first;
    int second;
    longint started;
    longint swapped;
    longint sampled;
    int value;
    logic [7:0] swap_command[$];
    int addrs[$];
    string names[$];

    addrs = {RegCntShadowRefused, RegCntSwapIgnored, RegCntTableDouble};
    names = {"CNT_SHADOW_REFUSED", "CNT_SWAP_IGNORED", "CNT_TABLE_DOUBLE"};
    bring_up();
    first = hm_bank_select();
    second = first ^ 1;
    $display("tb: bank %0d active with the bend 2 table, bank %0d loaded with the bend 0 table", first, second);
    load_table(0);
    measure_read_lead();
    readback_run(table_crc(second), table_crc(second), 0, 0, "of the bend 0 table");

    // A second start during the pass is ignored, so the pass ends about 2,048 cycles after the first
    $display("tb: a second readback start during the pass");
    readback_start(started);
    i2c.reg_write(RegControl, control_value | (1 << ControlReadbackStart));
    $display("tb: second start written %0d cycles after the first", cycle - started);
    status_at(started + 2200, status_value(1'b1, first, 1'b0, 1'b0, 1'b0), "2,200 cycles after the first start",
              sampled);
    i2c.reg_check(RegReadbackCrc0, int'(table_crc(second)), "READBACK_CRC0 after an ignored start");
    i2c.reg_check(RegReadbackCrc1, int'(table_crc(second)), "READBACK_CRC1 after an ignored start");

    // Running: a swap attached to a crossing start about 900 cycles into the pass
    $display("tb: swap by fast command, taken at a crossing start during the pass");
    table_flip(0, second, 124, (512'(1) << 3) | (512'(1) << 40), "double error");
    hm_table_set_double(second, 124, 1);
    readback_start(started);
    hits.idle_cycles(900 - int'(cycle - started));
    swap_command = {fcmd_word(FcmdSwap, 0)};
    fcmd.send(swap_command, 1'b0);
    hm_swap_request(1);
    swapped = cycle;
    hits.run_crossing(gen_crossing(60, 10, 10, 2, 50), xing_defaults(640));
    table_flip(1, first, 6 * TableMacroWords + 130, 512'(1) << 50, "single error in the new shadow bank");
    status_at(started + 2300, status_value(1'b1, second, 1'b1, 1'b0, 1'b0), "after the swap, past one pass",
              sampled);
    $display("tb: swap sent %0d cycles after the start, STATUS sampled %0d cycles after the start", swapped - started,
             sampled - started);
    if (sampled - started < 2200 || sampled - swapped > 2000) begin
      fail($sformatf("STATUS was sampled %0d cycles after the start, outside the window that tells a restart",
                     sampled - started));
    end
    i2c.wait_status_bit(StatusReadbackBusy, 1'b0);
    $display("tb: readback_busy seen clear %0d cycles after the start", cycle - started);
    i2c.reg_check(RegReadbackCrc0, int'(table_crc(first)), "READBACK_CRC0 after the restart");
    i2c.reg_check(RegReadbackCrc1, int'(table_crc(first)), "READBACK_CRC1 after the restart");
    i2c.reg_check(RegStatus, status_value(1'b1, second, 1'b0, 1'b1, 1'b0), "STATUS after the restarted pass");
    sb.drain();
    table_restore(second, 124);
    table_restore(first, 6 * TableMacroWords + 130);

    // Stopped: a swap request takes effect at once, about 1,100 cycles into the pass
    $display("tb: swap by CONTROL while stopped, during the pass");
    set_control(1'b0, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b0);
    table_flip(1, first, TableMacroWords + 124, (512'(1) << 65) | (512'(1) << 70), "double error");
    readback_start(started);
    set_control(1'b0, 1'b0, 1'b1);
    swapped = cycle;
    table_flip(0, second, 7 * TableMacroWords + 125, 512'(1) << 20, "single error in the new shadow bank");
    status_at(started + 2250, status_value(1'b0, first, 1'b1, 1'b0, 1'b0), "after the swap, past one pass",
              sampled);
    $display("tb: swap written %0d cycles after the start, STATUS sampled %0d cycles after the start",
             swapped - started, sampled - started);
    if (sampled - started < 2200 || sampled - swapped > 2000) begin
      fail($sformatf("STATUS was sampled %0d cycles after the start, outside the window that tells a restart",
                     sampled - started));
    end
    i2c.wait_status_bit(StatusReadbackBusy, 1'b0);
    $display("tb: readback_busy seen clear %0d cycles after the start", cycle - started);
    i2c.reg_check(RegReadbackCrc0, int'(table_crc(second)), "READBACK_CRC0 after the restart");
    i2c.reg_check(RegReadbackCrc1, int'(table_crc(second)), "READBACK_CRC1 after the restart");
    i2c.reg_check(RegStatus, status_value(1'b0, first, 1'b0, 1'b1, 1'b0), "STATUS after the restarted pass");
    table_restore(first, TableMacroWords + 124);
    table_restore(second, 7 * TableMacroWords + 125);

    // A clean pass clears the flags again, then traffic on the bend 2 table
    readback_run(table_crc(second), table_crc(second), 0, 0, "after the restores");
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    run_random(2);
    sb.drain();
    i2c.reg_check(RegStatus, status_value(1'b1, first, 1'b0, 1'b0, 1'b0), "STATUS at the end");
    check_counters(addrs, names);
    i2c.reg_read(RegCntScrubDouble, value);
    $display("tb: CNT_SCRUB_DOUBLE = %0d from the double errors left in the active bank", value);
    sb.check_reject_counters();
  endtask

  // Dropped scrub repair

  // Random data in every word of the shadow bank, written into the RAMs and the model; the last word
  // goes over I2C, so that TABLE_ADDR ends as a full load leaves it
  task automatic fill_shadow_random();
    int shadow;
    int data[$];
    shadow = hm_bank_select() ^ 1;
    $display("tb: random data in all %0d words of shadow bank %0d", TableWords, shadow);
    for (int word = 0; word < TableWords; word++) begin
      data = {word};
      for (int half = 0; half < 4; half++) data.push_back(hm_gen_random(65536));
      if (word == TableWords - 1) begin
        burst_write(RegTableAddr, data);
      end else begin
        foreach (data[index]) i2c.model_write(RegTableAddr + index, data[index]);
        table_ram_access(shadow, word, RamWriteNow);
      end
    end
  endtask

  // Compare every word of both copies of a bank with the model; returns the RAM words that differ,
  // and writes the model's word back into them when asked
  task automatic table_bank_check(input int bank, input bit repair, output int differing);
    int count_before;
    differing = 0;
    for (int word = 0; word < TableWords; word++) begin
      count_before = ram_mismatches;
      table_ram_access(bank, word, RamCheckNow);
      if (ram_mismatches != count_before) begin
        differing += ram_mismatches - count_before;
        if (repair) table_ram_access(bank, word, RamWriteNow);
      end
    end
  endtask

  // Single errors in every word of the active bank keep the scrubber repairing in every slot, so a swap
  // under traffic lands between a scrub read and its repair write. The repair must be dropped: the new
  // active bank must hold exactly the model's words, and every planted error is either repaired and
  // counted or still in the old bank. Scrub reads come every second cycle, so the odd delay of round 1
  // moves the bank change to the other stage of the scrub pipeline, where the word is already counted.
  task automatic test_scrub_repair_dropped();
    // The first three rounds always run. Whether a swap meets a repair that is counted but not yet
    // written depends on the phase of the sweep, so further rounds shift the swap until one does.
    int delays[9] = '{0, 501, 1500, 97, 211, 331, 449, 613, 787};
    int fixed_rounds = 3;
    int dropped_counted = 0;
    logic [7:0] swap_command[$];
    int addrs[$];
    string names[$];

    addrs = {RegCntTableDouble, RegCntScrubDouble, RegCntSwapIgnored};
    names = {"CNT_TABLE_DOUBLE", "CNT_SCRUB_DOUBLE", "CNT_SWAP_IGNORED"};
    apply_reset();
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    fill_shadow_random();
    set_control(1'b0, 1'b0, 1'b1);
    fill_shadow_random();
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    hm_require_exact(1);
    run_random(1);
    sb.drain();

    foreach (delays[round]) begin
      int old_bank;
      int planted;
      int left;
      int differing;
      int count_before;
      int count_after;
      int extra;
      longint planted_at;
      if (round >= fixed_rounds && dropped_counted != 0) break;
      old_bank = hm_bank_select();
      i2c.reg_read(RegCntScrubSingle, count_before);

      $display("tb: round %0d: single errors in every word of every macro of active bank %0d", round, old_bank);
      planted = 0;
      ram_verbose = 1'b0;
      for (int word = 0; word < TableMacroWords; word++) begin
        ram_error($sformatf("u_table.,g_bank[%0d].", old_bank), 256, 72, word,
                  512'(1) << ((5 * word + 11 * round) % TableRamWidth));
        planted += ram_applied;
      end
      ram_verbose = 1'b1;
      planted_at = cycle;
      if (planted != 2 * TableWords) fail($sformatf("%0d RAM words changed, expected %0d", planted, 2 * TableWords));

      // One crossing on the bank with errors, then one that swaps
      hits.idle_cycles(delays[round] + 1);
      hits.run_crossing(gen_crossing(80, 10, 10, 2, 60), xing_defaults(640));
      swap_command = {fcmd_word(FcmdSwap, 0)};
      fcmd.send(swap_command, 1'b0);
      hm_swap_request(1);
      $display("tb: round %0d: swap requested %0d cycles after the errors were planted", round, cycle - planted_at);
      hits.run_crossing(gen_crossing(80, 10, 10, 2, 60), xing_defaults(640));
      sb.drain();
      if (hm_bank_select() == old_bank) fail("the model did not swap");

      // The new active bank was clean and must still be; the old one keeps the unrepaired errors
      table_bank_check(old_bank ^ 1, 1'b0, differing);
      if (differing != 0) begin
        fail($sformatf("round %0d: %0d RAM words of the new active bank %0d differ from the model", round,
                       differing, old_bank ^ 1));
      end
      table_bank_check(old_bank, 1'b1, left);
      i2c.reg_read(RegCntScrubSingle, count_after);
      extra = count_after - count_before - (planted - left);
      $display("tb: round %0d: %0d errors planted, %0d left in bank %0d, CNT_SCRUB_SINGLE rose by %0d (%0d more than the words repaired)",
               round, planted, left, old_bank, count_after - count_before, extra);
      if (left == 0) fail($sformatf("round %0d: no error was left when the bank changed", round));
      if (extra < 0 || extra > 6) begin
        fail($sformatf("round %0d: CNT_SCRUB_SINGLE rose by %0d for %0d repaired words", round, count_after - count_before,
                       planted - left));
      end
      dropped_counted += extra;
      i2c.reg_check(RegStatus, status_value(1'b1, old_bank ^ 1, 1'b0, 1'b0, 1'b0), "STATUS after the round");
      check_counters(addrs, names);
    end
    if (dropped_counted == 0) fail("no round dropped a repair that the scrubber had already counted");
    run_random(2);
    sb.drain();
    check_counters(addrs, names);
    sb.check_reject_counters();
  endtask

  // Aborted correlation

  // Every bottom of an even grid has at least two accepted candidates at a row tolerance of 511, so
  // each compared bottom gives exactly two passing stubs and the packer, at two stubs a cycle, needs
  // over 2,048 cycles for one crossing. Crossings 640 cycles apart then abort the correlation of the
  // crossing two before them.
  task automatic test_aborted_correlation();
    int aborted;
    int checked;

    bring_up_wide(8'hFF);
    i2c.reg_write(RegBendWindow, 15);
    i2c.reg_write(RegRowTolerance, 511);
    i2c.reg_write(RegIdleClose, 8);
    i2c.reg_write(RegStubLimit, AbortStubLimit);
    seen_trailers.delete();
    trailer_capture = 1'b1;
    fork
      capture_trailers();
    join_none

    for (int index = 0; index < 5; index++) begin
      int handle;
      handle = hm_xing_new();
      hm_gen_clear();
      void'(hm_gen_even_grid(4, 1 + index % 2, 40, 0, 1));
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 300));
      $display("tb: crossing %0d: 256 clusters per region and layer, every bottom with two passing stubs", index);
      hits.run_crossing(handle, xing_defaults(index == 0 ? 4000 : 640));
    end
    sb.drain(40000);
    trailer_capture = 1'b0;
    @(negedge clk);

    // Check each frame's counts against the bottoms that it compared
    aborted = 0;
    checked = 0;
    foreach (seen_trailers[index]) begin
      int bottoms;
      int unprocessed;
      int passed;
      int emitted;
      bottoms = seen_trailers[index].field[17];
      unprocessed = seen_trailers[index].field[25];
      passed = seen_trailers[index].field[26];
      emitted = seen_trailers[index].field[27];
      $display("tb: frame %0d: %0d bottoms, %0d unprocessed, %0d passed, %0d emitted, flags 0x%04h",
               seen_trailers[index].number, bottoms, unprocessed, passed, emitted, seen_trailers[index].field[30]);
      checked++;
      if (unprocessed > 0) aborted++;
      if (unprocessed > bottoms) fail($sformatf("frame %0d: more bottoms unprocessed than stored", index));
      if (passed != 2 * (bottoms - unprocessed)) begin
        fail($sformatf("frame %0d: %0d stubs passed, expected two for each of the %0d compared bottoms", index,
                       passed, bottoms - unprocessed));
      end
      if (emitted != (passed < AbortStubLimit ? passed : AbortStubLimit)) begin
        fail($sformatf("frame %0d: %0d stubs emitted of %0d passed at a limit of %0d", index, emitted, passed,
                       AbortStubLimit));
      end
    end
    $display("tb: %0d of %0d frames aborted, %0d by the model's count", aborted, checked, hm_aborted_frames());
    if (checked != 5) fail($sformatf("%0d stub frames seen, expected 5", checked));
    if (checked > 0 && seen_trailers[0].field[25] != 0) fail("the first crossing, which had time to finish, was aborted");
    if (checked == 5 && seen_trailers[4].field[25] != 0) fail("the last crossing, which nothing followed, was aborted");
    if (aborted == 0) fail("no correlation was aborted");

    // Normal traffic afterwards is exact again
    i2c.reg_write(RegStubLimit, 600);
    i2c.reg_write(RegRowTolerance, 4);
    i2c.reg_write(RegBendWindow, 8);
    hm_require_exact(1);
    run_random(2);
    sb.drain();
    report_checks("aborted_correlation");
    i2c.reg_check_model(RegCntTableDouble, "CNT_TABLE_DOUBLE");
    sb.check_reject_counters();
  endtask

  // Single flips in random SRAM words

  typedef struct {
    int ram;
    int word;
    int bit_index;
    int wait_cycles;
  } sram_flip_t;

  // One flip in each of many random words of every SRAM, under traffic. Every single error is corrected,
  // so every frame must be exact and no double-error counter may move. Half of the words are drawn
  // from the first 32 of a RAM, where the stores and fragment stores place the words of a crossing.
  task automatic test_sram_single_flips();
    string       paths[$];
    int          depths[$];
    int          widths[$];
    sram_flip_t  flips[$];
    bit          used[string];
    int          count;
    int          crossings;
    int          planted;
    int          done;
    int          single_total;
    int          value;
    int          double_addrs[$];
    string       double_names[$];
    int          single_addrs[$];

    if (!$value$plusargs("flips=%d", count)) count = 300;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 8;
    double_addrs = {RegCntMaskDouble, RegCntStoreDouble, RegCntTableDouble, RegCntScrubDouble,
                    RegCntStubBufferDouble, RegCntFragDouble, RegCntQueueDouble, RegCntEdgeDouble,
                    RegCntSpyDouble};
    double_names = {"CNT_MASK_DOUBLE", "CNT_STORE_DOUBLE", "CNT_TABLE_DOUBLE", "CNT_SCRUB_DOUBLE",
                    "CNT_STUB_BUFFER_DOUBLE", "CNT_FRAG_DOUBLE", "CNT_QUEUE_DOUBLE", "CNT_EDGE_DOUBLE",
                    "CNT_SPY_DOUBLE"};
    single_addrs = {RegCntMaskSingle, RegCntStoreSingle, RegCntTableSingle, RegCntScrubSingle,
                    RegCntStubBufferSingle, RegCntFragSingle, RegCntQueueSingle, RegCntEdgeSingle};

    // Every RAM that a probe reached, with its shape
    foreach (ram_paths[index]) begin
      int depth;
      int width;
      string path;
      void'($sscanf(ram_paths[index], "%d x %d %s", depth, width, path));
      paths.push_back(path);
      depths.push_back(depth);
      widths.push_back(width);
    end
    $display("tb: %0d RAMs take part", paths.size());
    if (paths.size() == 0) fail("no RAM registered");

    // Draw every flip before the traffic, so that the generator's crossings do not depend on timing
    while (flips.size() < count && paths.size() > 0) begin
      sram_flip_t flip;
      string key;
      flip.ram = hm_gen_random(paths.size());
      flip.word = hm_gen_random(flips.size() % 2 == 0 ? depths[flip.ram] : 32);
      flip.bit_index = hm_gen_random(widths[flip.ram]);
      flip.wait_cycles = 8 + hm_gen_random(24);
      key = $sformatf("%0d:%0d", flip.ram, flip.word);
      if (used.exists(key)) continue;
      used[key] = 1'b1;
      flips.push_back(flip);
    end

    bring_up();
    hm_require_exact(1);
    done = 0;
    planted = 0;
    fork
      begin
        for (int index = 0; index < crossings; index++) begin
          hits.run_crossing(gen_crossing(60, 15, 15, 4, 120), xing_defaults(640));
        end
        done = 1;
      end
      begin
        ram_verbose = 1'b0;
        foreach (flips[index]) begin
          if (done) break;
          repeat (flips[index].wait_cycles) @(posedge clk);
          ram_error(paths[flips[index].ram], depths[flips[index].ram], widths[flips[index].ram],
                    flips[index].word, 512'(1) << flips[index].bit_index);
          if (ram_applied != 1) begin
            fail($sformatf("flip in word %0d of %s reached %0d RAMs", flips[index].word,
                           paths[flips[index].ram], ram_applied));
          end
          planted++;
        end
        ram_verbose = 1'b1;
      end
    join
    sb.drain();
    $display("tb: %0d single flips planted during %0d crossings", planted, crossings);
    check_counters(double_addrs, double_names);
    single_total = 0;
    foreach (single_addrs[index]) begin
      i2c.reg_read(single_addrs[index], value);
      single_total += value;
    end
    $display("tb: %0d corrected words counted by the SECDED counters", single_total);
    if (single_total == 0) fail("no planted error was read");
    report_checks("sram_single_flips");
    sb.check_reject_counters();
  endtask

  // Store buffer taken at the end of a crossing without clusters

  // A crossing whose clusters are all out of time, so no layer stores one. A hit every four cycles
  // up to offset 476 keeps the window open against the idle close.
  function automatic int discarded_crossing();
    int handle;
    handle = hm_xing_new();
    for (int index = 0; index < 120; index++) begin
      int bus;
      bus = index % 8;
      for (int layer = 0; layer < 2; layer++) begin
        hm_xing_push(handle, layer * 8 + bus, 4 * index, hm_hit_word(bus * 64 + 4 * (index / 8), 10 + 100 * layer,
                                                                     200, 6));
      end
    end
    return handle;
  endfunction

  // A few in-time pairs, so both layers store clusters
  function automatic int light_crossing();
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    void'(gen_keep(handle, 12, 0, 0, 0, 0, 0, 200));
    return handle;
  endfunction

  // Crossing A needs over 2,048 cycles in the packer, B stores clusters in the other buffer, and C
  // stores none, so C takes A's buffer when its window closes and stops A's correlation then. C's
  // window closes after 512 cycles, after 64 (a resync) or after its last out-of-time hit. An earlier
  // end must leave more of A's bottoms unprocessed.
  task automatic test_empty_crossing_abort();
    int         unprocessed[3];
    string      labels[3] = '{"empty, 512-cycle window", "empty, closed by a resync after 64 cycles",
                              "out-of-time clusters only, window open for 480 cycles"};
    int         first;

    bring_up_wide(8'hFF);
    i2c.reg_write(RegBendWindow, 15);
    i2c.reg_write(RegRowTolerance, 511);
    i2c.reg_write(RegIdleClose, 8);
    i2c.reg_write(RegStubLimit, AbortStubLimit);
    seen_trailers.delete();
    trailer_capture = 1'b1;
    fork
      capture_trailers();
    join_none

    for (int round = 0; round < 3; round++) begin
      int         handle;
      xing_opts_t opts;
      first = seen_trailers.size();
      $display("tb: round %0d: crossing C %s", round, labels[round]);
      handle = hm_xing_new();
      hm_gen_clear();
      void'(hm_gen_even_grid(4, 1, 40, 0, 1));
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 300));
      hits.run_crossing(handle, xing_defaults(640));
      hits.run_crossing(light_crossing(), xing_defaults(640));
      opts = xing_defaults(640);
      if (round == 1) opts.resync_at = 64;
      hits.run_crossing(round == 2 ? discarded_crossing() : hm_xing_new(), opts);
      sb.drain(40000);
      @(negedge clk);
      if (seen_trailers.size() - first != 3) begin
        fail($sformatf("round %0d: %0d stub frames, expected 3", round, seen_trailers.size() - first));
        unprocessed[round] = 0;
        continue;
      end
      for (int index = first; index < first + 3; index++) begin
        int bottoms;
        int left;
        int passed;
        bottoms = seen_trailers[index].field[17];
        left = seen_trailers[index].field[25];
        passed = seen_trailers[index].field[26];
        $display("tb: frame %0d: %0d bottoms, %0d unprocessed, %0d passed, %0d emitted, flags 0x%04h",
                 seen_trailers[index].number, bottoms, left, passed, seen_trailers[index].field[27],
                 seen_trailers[index].field[30]);
        if (index == first) begin
          unprocessed[round] = left;
          if (left == 0) fail($sformatf("round %0d: crossing A was not aborted", round));
          if (left > bottoms) fail($sformatf("round %0d: more bottoms unprocessed than stored", round));
          if (passed != 2 * (bottoms - left)) begin
            fail($sformatf("round %0d: %0d stubs passed, expected two for each of the %0d compared bottoms",
                           round, passed, bottoms - left));
          end
        end else if (left != 0) begin
          fail($sformatf("round %0d: crossing %0d aborted, although no crossing took its buffer", round,
                         seen_trailers[index].number));
        end
      end
    end
    trailer_capture = 1'b0;

    $display("tb: bottoms of A left unprocessed: %0d, %0d and %0d", unprocessed[0], unprocessed[1],
             unprocessed[2]);
    if (unprocessed[2] >= unprocessed[1]) begin
      fail($sformatf("C with out-of-time clusters only, open for 480 cycles, left %0d bottoms unprocessed, %s %0d",
                     unprocessed[2], "not fewer than the resync after 64 cycles, so it took the buffer early:",
                     unprocessed[1]));
    end
    if (unprocessed[1] <= unprocessed[0]) begin
      fail($sformatf("C closed 448 cycles earlier left %0d bottoms unprocessed, not more than the %0d %s",
                     unprocessed[1], unprocessed[0], "of a full window, so C took no buffer at its end"));
    end

    // Normal traffic afterwards is exact again
    i2c.reg_write(RegStubLimit, 600);
    i2c.reg_write(RegRowTolerance, 4);
    i2c.reg_write(RegBendWindow, 8);
    hm_require_exact(1);
    run_random(2);
    sb.drain();
    report_checks("empty_crossing_abort");
    sb.check_reject_counters();
  endtask

  // Full stub buffers on every crossing at minimum spacing with every crossing spied, so the output lags
  task automatic test_slot_reuse_overload();
    int crossings;

    if (!$value$plusargs("crossings=%d", crossings)) crossings = 8;
    options_to_model();
    bring_up();
    spy_setup(1'b1, 0, 3, 0);
    i2c.reg_write(RegStubLimit, 1024);
    i2c.reg_write(RegBendWindow, 1);
    hm_set_buffer_loose(1);
    for (int index = 0; index < crossings; index++) begin
      int handle;
      handle = hm_xing_new();
      hm_gen_clear();
      for (int col = 2; col < 510; col++) begin
        for (int pair = 0; pair < 2; pair++) begin
          int row;
          row = (col * 7 + index * 3) % 120 + 128 * pair;
          hm_gen_pixel(0, col, row, 20, 6);
          hm_gen_pixel(1, col, row, 20, 6);
        end
      end

      // Fill the spied bus to a whole capture
      for (int col = 192; col < 256; col++) begin
        for (int row = 250; row < 256; row++) hm_gen_pixel(0, col, row, 20, 6);
      end
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 400));
      hits.run_crossing(handle, xing_defaults(640));
    end
    spy_drain();
    hm_set_buffer_loose(0);
    $display("tb: %0d overloaded crossings, %0d truncated by a full buffer", crossings,
             hm_buffer_truncated_frames());
    i2c.reg_write(RegStubLimit, 600);
    i2c.reg_write(RegBendWindow, 8);
    run_random(1);
    sb.drain();
    sb.check_reject_counters();
  endtask

  task automatic run_corner_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "readback_restart": test_readback_restart();
      "scrub_repair_dropped": test_scrub_repair_dropped();
      "aborted_correlation": test_aborted_correlation();
      "sram_single_flips": test_sram_single_flips();
      "empty_crossing_abort": test_empty_crossing_abort();
      "slot_reuse_overload": test_slot_reuse_overload();
      default: found = 1'b0;
    endcase
  endtask
