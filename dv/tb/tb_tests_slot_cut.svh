// Frame cut under slot reuse, included in module tb

  localparam int CutPeriod = 640;
  localparam int CutPair = CutPeriod + 2;
  localparam int CutWindow = 128;
  localparam int CutRealStarts = 4;
  localparam int CutSlots = 4;
  localparam int CutBuses = 4;
  localparam int CutColumns = 32;
  localparam int CutToa = 100;
  localparam int CutStubs = 2 * CutBuses * CutColumns * 4;
  localparam int CutWriteMargin = 320;
  localparam int TrailerPassed = 26;
  localparam int TrailerEmitted = 27;
  localparam int TrailerTruncated = 28;
  localparam int TrailerFlags = 30;
  localparam int FlagStubTruncated = 13;

  // The watchdog stop runs in a forked process, so the cycles it reads and writes stay at module
  // scope rather than in the task's automatic frame, which Verilator does not keep for it
  longint cut_stop_cycle;
  longint cut_control_cycle;

  // Rows g and g + 4 for g of 0 and 128, moved down by 64 in odd columns so that no cluster
  // touches the next column, on both layers: every bottom meets the two tops of its own pair
  function automatic int cut_pairs_crossing();
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int bus = 0; bus < CutBuses; bus++) begin
      for (int col = 64 * bus + 1; col <= 64 * bus + CutColumns; col++) begin
        for (int band = 0; band < 2; band++) begin
          int row;
          row = 128 * band + 64 * (col % 2);
          for (int layer = 0; layer < 2; layer++) begin
            hm_gen_pixel(layer, col, row, CutToa, 6);
            hm_gen_pixel(layer, col, row + 4, CutToa, 6);
          end
        end
      end
    end
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, CutWindow));
    return handle;
  endfunction

  // Real starts of 1,024-stub crossings 642 cycles apart, each followed 641 cycles later by an
  // inserted start, so a slot is taken again 1,284 cycles after it was last taken
  task automatic test_paired_starts_whole_frames();
    int     numbers[$];
    bit     inserted[$];
    longint starts[$];
    int     first;
    int     write_cycles;
    longint write_begin;
    longint last_insertion;
    int     cut_frames;
    int     addrs[$];
    string  names[$];

    addrs = {RegCntWatchdog, RegCntLateStart, RegCntIdMismatch, RegCntFrames};
    names = {"CNT_WATCHDOG", "CNT_LATE_START", "CNT_ID_MISMATCH", "CNT_FRAMES"};

    // Configure both layers and time one register write
    bring_up();
    i2c.reg_write(RegWindowLength, CutWindow);
    i2c.reg_write(RegBendWindow, 0);
    i2c.reg_write(RegRowTolerance, 8);
    write_begin = cycle;
    i2c.reg_write(RegStubLimit, 1024);
    write_cycles = int'(cycle - write_begin);
    burst_write(RegWdPeriod, '{CutPeriod, 0, 0});
    set_control(1'b1, 1'b1);
    $display("tb: one register write takes %0d cycles", write_cycles);

    edge_trailers_start();
    slot_header_flags.delete();
    slot_header_seen.delete();
    slot_header_watch = 1'b1;
    fork
      watch_slot_headers();
    join_none
    first = hm_counter();
    if (first != 0) fail($sformatf("first crossing number %0d, expected 0", first));
    cut_control_cycle = -1;

    // Run real and inserted starts in pairs
    for (int pair = 0; pair < CutRealStarts; pair++) begin
      int         handle;
      xing_opts_t opts;

      hm_set_buffer_loose(1);
      handle = cut_pairs_crossing();
      $display("tb: crossing %0d: real start, payload %0d, %0d words", hm_counter(), 2 * pair,
               hm_xing_total(handle));
      numbers.push_back(hm_counter());
      inserted.push_back(1'b0);
      opts = xing_defaults(CutPeriod + 1);
      opts.payload = 2 * pair;
      hits.run_crossing(handle, opts);
      starts.push_back(last_start_cycle);

      // End the insertions with a write that lands between the last insertion and the next one
      if (pair == 0) begin
        cut_stop_cycle = starts[0] + (CutRealStarts - 1) * CutPair + CutPeriod + 1 + CutWriteMargin -
            write_cycles;
        fork
          begin
            wait (cycle >= cut_stop_cycle);
            i2c.reg_write(RegControl, 1);
            cut_control_cycle = cycle;
          end
        join_none
      end

      hm_set_buffer_loose(0);
      $display("tb: crossing %0d: inserted by the watchdog", hm_counter());
      numbers.push_back(hm_counter());
      inserted.push_back(1'b1);
      opts = xing_defaults(pair == CutRealStarts - 1 ? CutPeriod : 1);
      opts.send_start = 1'b0;
      opts.inserted = 1'b1;
      hits.run_crossing(hm_xing_new(), opts);
      starts.push_back(last_start_cycle);
    end

    // Drain and check that the watchdog stop landed in time
    wait (cut_control_cycle >= 0);
    last_insertion = starts[starts.size()-1];
    $display("tb: watchdog turned off %0d cycles after the last insertion", cut_control_cycle - last_insertion);
    if (cut_control_cycle - last_insertion >= CutPeriod) begin
      fail($sformatf("watchdog turned off %0d cycles after the last insertion, not within %0d",
                     cut_control_cycle - last_insertion, CutPeriod));
    end
    sb.drain(40000);
    @(negedge clk);
    slot_header_watch = 1'b0;
    edge_trailers_report(1'b0);

    // Check one frame per crossing, in crossing order
    if (seen_trailers.size() != numbers.size()) begin
      fail($sformatf("%0d stub frames seen, expected %0d", seen_trailers.size(), numbers.size()));
    end
    foreach (seen_trailers[index]) begin
      if (seen_trailers[index].number != first + index) begin
        fail($sformatf("stub frame %0d carries crossing %0d, expected %0d", index, seen_trailers[index].number,
                       first + index));
      end
    end
    foreach (numbers[index]) begin
      if (!slot_header_flags.exists(numbers[index])) begin
        fail($sformatf("no stub frame header for crossing %0d", numbers[index]));
      end else if (slot_header_seen[numbers[index]] != 1) begin
        fail($sformatf("%0d stub frame headers for crossing %0d", slot_header_seen[numbers[index]],
                       numbers[index]));
      end else if (slot_header_flags[numbers[index]][2] != inserted[index] ||
                   slot_header_flags[numbers[index]][1] != 1'b0 ||
                   slot_header_flags[numbers[index]][0] != 1'b0 ||
                   slot_header_flags[numbers[index]][3] != 1'b0) begin
        fail($sformatf("crossing %0d: header flags 0x%02h, expected inserted %0d and no late, resync or id_mismatch",
                       numbers[index], slot_header_flags[numbers[index]], inserted[index]));
      end
    end

    // Check the stub balance, the flag and the slot of every frame
    cut_frames = 0;
    foreach (seen_trailers[index]) begin
      int     number;
      int     slot_index;
      int     passed;
      int     emitted;
      int     truncated;
      bit     flagged;
      longint last_word;

      number = seen_trailers[index].number;
      slot_index = number - first;
      passed = seen_trailers[index].field[TrailerPassed];
      emitted = seen_trailers[index].field[TrailerEmitted];
      truncated = seen_trailers[index].field[TrailerTruncated];
      flagged = seen_trailers[index].field[TrailerFlags][FlagStubTruncated];
      last_word = edge_end_cycle.exists(number) && slot_index < starts.size() ? edge_end_cycle[number] -
          starts[slot_index] : -1;
      $display("tb: crossing %0d: %0d stubs passed, %0d emitted, %0d truncated, last trailer word %0d cycles after its start",
               number, passed, emitted, truncated, last_word);
      if (truncated > 0) cut_frames++;

      if (emitted + truncated != passed) begin
        fail($sformatf("crossing %0d: %0d emitted and %0d truncated, but %0d passed", number, emitted,
                       truncated, passed));
      end
      if (seen_trailers[index].stubs != emitted) begin
        fail($sformatf("crossing %0d: %0d stub words sent, trailer counts %0d emitted", number,
                       seen_trailers[index].stubs, emitted));
      end
      if (flagged != (truncated > 0)) begin
        fail($sformatf("crossing %0d: stub_truncated flag %0d with %0d truncated", number, flagged, truncated));
      end
      if (slot_index >= starts.size() || passed != (inserted[slot_index] ? 0 : CutStubs)) begin
        fail($sformatf("crossing %0d: %0d stubs passed, expected %0d", number, passed,
                       slot_index < starts.size() && inserted[slot_index] ? 0 : CutStubs));
      end
      if (last_word < 0) begin
        fail($sformatf("crossing %0d: no last trailer word seen", number));
      end else if (slot_index + CutSlots < starts.size() &&
                   edge_end_cycle[number] >= starts[slot_index + CutSlots]) begin
        fail($sformatf("crossing %0d: last trailer word %0d cycles after crossing %0d took its slot", number,
                       edge_end_cycle[number] - starts[slot_index + CutSlots], number + CutSlots));
      end
    end
    $display("tb: %0d crossings, %0d frames with truncated stubs", numbers.size(), cut_frames);

    check_counters(addrs, names);
    sb.check_reject_counters();
    report_checks("paired_starts_whole_frames");
    $display("tb: most stubs passed in one crossing: %0d", hm_passed_max());
  endtask

  task automatic run_slot_cut_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "paired_starts_whole_frames": test_paired_starts_whole_frames();
      default: found = 1'b0;
    endcase
  endtask
