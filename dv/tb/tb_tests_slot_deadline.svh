// Slot deadline cases, included in module tb

  localparam int DeadlinePeriod = 640;
  localparam int DeadlineWindow = 512;
  localparam int DeadlineSlots = 4;
  localparam int DeadlineToa = 100;
  localparam int DeadlineTot = 5;
  localparam int DeadlineLateToa = 200;
  localparam int DeadlineDtBin = 4;
  localparam int DeadlineLatency = 700;
  localparam int DeadlineStubs = 512;
  localparam int DeadlineResyncOffset = 570;
  localparam int DeadlineTrailerWords = 16;
  localparam int TrailerUnprocessed = 25;
  localparam int FlagCorrelationAborted = 11;

  // Numbers, idle words and last trailer word of every stub frame on the output
  typedef struct {
    int     number;
    int     trailer_number;
    int     stubs;
    int     idle_words;
    longint header_cycle;
    longint end_cycle;
  } deadline_frame_t;

  // The frame watcher runs in a forked process, so its state stays at module scope
  deadline_frame_t deadline_frames[$];
  bit              deadline_watch = 1'b0;

  task automatic watch_deadline_frames();
    deadline_frame_t frame;
    int state;
    int body;
    state = 0;
    body = 0;
    while (deadline_watch) begin
      @(negedge clk);
      if (rst_n !== 1'b1) begin
        state = 0;
        continue;
      end

      // Count idle words between a header and the last trailer word
      if (out_ctrl === 1'b1 && out_data === IdleWord) begin
        if (state != 0) frame.idle_words++;
        continue;
      end

      // Follow stub frames and step over raw segments
      if (out_ctrl === 1'b1 && out_data[31:28] == 4'h1) begin
        state = 0;
        if (out_data[27:24] == 4'h0) begin
          frame.number = int'(out_data[15:0]);
          frame.trailer_number = -1;
          frame.stubs = 0;
          frame.idle_words = 0;
          frame.header_cycle = cycle;
          frame.end_cycle = -1;
          state = 1;
        end
      end else if (state == 1 && out_ctrl === 1'b1 && out_data[31:28] == 4'h2) begin
        frame.trailer_number = int'(out_data[15:0]);
        body = 0;
        state = 2;
      end else if (state == 1 && out_ctrl === 1'b0) begin
        frame.stubs++;
      end else if (state == 2 && out_ctrl === 1'b0) begin
        body++;
        if (body == DeadlineTrailerWords) begin
          frame.end_cycle = cycle;
          deadline_frames.push_back(frame);
          state = 0;
        end
      end
    end
  endtask

  task automatic deadline_frames_start();
    deadline_frames.delete();
    deadline_watch = 1'b1;
    edge_trailers_start();
    fork
      watch_deadline_frames();
    join_none
  endtask

  task automatic deadline_frames_stop();
    @(negedge clk);
    deadline_watch = 1'b0;
    edge_trailers_report(1'b0);
  endtask

  // Hits of the full-rate pattern from offset first: on every bus of both layers one hit per cycle in
  // column order, two-row clusters at rows 64k and 64k + 1 of even columns and 32 rows lower in odd ones
  function automatic void push_full_rate(input int handle, input int first);
    for (int layer = 0; layer < 2; layer++) begin
      for (int bus = 0; bus < 8; bus++) begin
        int offset;
        offset = first;
        for (int col = 64 * bus; col < 64 * bus + 64; col++) begin
          for (int band = 0; band < 4; band++) begin
            int row;
            row = 64 * band + (col % 2 ? 32 : 0);
            push_hit(handle, layer, offset, col, row, DeadlineToa, DeadlineTot);
            push_hit(handle, layer, offset + 1, col, row + 1, DeadlineToa, DeadlineTot);
            offset += 2;
          end
        end
      end
    end
  endfunction

  function automatic int full_rate_crossing();
    int handle;
    handle = hm_xing_new();
    push_full_rate(handle, 0);
    return handle;
  endfunction

  // One-pixel hits in the boundary columns, out of the relative-time range: every second row of the last
  // column of every bus and every fourth row of the first column of buses 1 to 7, each bus ending in the
  // last cycle of the window
  function automatic int boundary_late_crossing();
    int handle;
    handle = hm_xing_new();
    for (int layer = 0; layer < 2; layer++) begin
      for (int bus = 0; bus < 8; bus++) begin
        int cols[$];
        int rows[$];
        int toas[$];
        if (bus > 0) begin
          for (int row = 0; row < 256; row += 4) begin
            cols.push_back(64 * bus);
            rows.push_back(row);
            toas.push_back(DeadlineLateToa);
          end
        end
        for (int row = 0; row < 256; row += 2) begin
          cols.push_back(64 * bus + 63);
          rows.push_back(row);
          toas.push_back(DeadlineLateToa);
        end
        push_bus(handle, layer, DeadlineWindow - cols.size(), cols, rows, toas);
      end
    end
    return handle;
  endfunction

  // Reset, then a table of the given bends in Δt bin 4 of the given regions, written over I2C
  task automatic bring_up_region_bends(input int regions[$], input int bends[$]);
    int addresses[$];
    int mismatches_before;
    int shadow;

    apply_reset();
    i2c.wait_status_bit(StatusInitDone, 1'b1);

    // Write the shadow words
    foreach (regions[slot]) begin
      foreach (bends[index]) begin
        int words[$];
        longint unsigned data;
        addresses.push_back((regions[slot] << 8) | ((bends[index] & 'h1F) << 3) | DeadlineDtBin);
        data = accept_word(bends[index], DeadlineDtBin);
        words = {addresses[$]};
        for (int half = 0; half < 4; half++) words.push_back(int'(data[16*half+:16]));
        burst_write(RegTableAddr, words);
      end
    end
    $display("tb: %0d table words written over I2C, bends %p in regions %p", addresses.size(), bends, regions);

    // Compare both shadow copies with the model
    shadow = hm_bank_select() ^ 1;
    mismatches_before = ram_mismatches;
    foreach (addresses[index]) table_ram_access(shadow, addresses[index], RamCheckNow);
    if (ram_mismatches != mismatches_before) begin
      fail($sformatf("%0d shadow RAM words differ from the model's table", ram_mismatches - mismatches_before));
    end

    set_control(1'b0, 1'b0, 1'b1);
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
  endtask

  // Drive one crossing and note its number, start and last hit
  task automatic deadline_crossing(input int handle, input xing_opts_t opts, input int last_offset,
                                   inout int numbers[$], inout longint starts[$], inout longint last_hits[$]);
    numbers.push_back(hm_counter());
    hits.run_crossing(handle, opts);
    starts.push_back(last_start_cycle);
    last_hits.push_back(last_offset < 0 ? longint'(-1) : last_start_cycle + last_offset);
    $display("tb: crossing %0d: %s start in cycle %0d, %0d words", numbers[$], opts.inserted ? "inserted" : "real",
             starts[$], hm_xing_total(handle));
  endtask

  // Resync in the next cycle, outside any window, which ends the insertions
  task automatic deadline_resync();
    @(posedge clk);
    fcmd.drive(fcmd_word(FcmdResync, 4'd0));
    hm_fcmd_resync();
    $display("tb: resync in cycle %0d", cycle + 2);
    @(posedge clk);
    fcmd.drive(fcmd_word(FcmdNop, 4'd0));
  endtask

  // Check one stub frame per crossing in crossing order, with its own numbers, the stub balance and its
  // flags, and its last trailer word before its slot is taken again. Crossings marked exact must also
  // give the model's stub counts and flags, and crossings marked timed an uncut trailer within the
  // latency budget of their last hit, with no idle word inside the frame when idle_checked is set.
  task automatic deadline_check(input int numbers[$], input longint starts[$], input longint last_hits[$],
                                input bit exact[$], input bit timed[$], input bit idle_checked);
    int fields[$];
    fields = {TrailerUnprocessed, TrailerPassed, TrailerEmitted, TrailerTruncated, TrailerFlags};

    if (deadline_frames.size() != numbers.size() || seen_trailers.size() != numbers.size()) begin
      fail($sformatf("%0d stub frames seen (%0d trailers), expected %0d", deadline_frames.size(),
                     seen_trailers.size(), numbers.size()));
    end
    foreach (numbers[index]) begin
      deadline_frame_t frame;
      int     number;
      int     passed;
      int     emitted;
      int     truncated;
      int     unprocessed;
      int     flags;
      int     found;
      longint latency;

      number = numbers[index];
      found = 0;
      foreach (deadline_frames[seen]) if (deadline_frames[seen].number == number) found++;
      if (found != 1) fail($sformatf("crossing %0d: %0d stub frames carry its number, expected 1", number, found));
      if (index >= deadline_frames.size() || index >= seen_trailers.size()) continue;

      // Numbers and order
      frame = deadline_frames[index];
      if (frame.number != number) begin
        fail($sformatf("stub frame %0d carries crossing %0d, expected %0d", index, frame.number, number));
      end
      if (frame.trailer_number != frame.number) begin
        fail($sformatf("crossing %0d: frame header %0d ends with trailer header %0d", number, frame.number,
                       frame.trailer_number));
      end

      // Stub balance and flags
      passed = seen_trailers[index].field[TrailerPassed];
      emitted = seen_trailers[index].field[TrailerEmitted];
      truncated = seen_trailers[index].field[TrailerTruncated];
      unprocessed = seen_trailers[index].field[TrailerUnprocessed];
      flags = seen_trailers[index].field[TrailerFlags];
      latency = last_hits[index] >= 0 ? frame.end_cycle - last_hits[index] : -1;
      $display("tb: crossing %0d: frame %0d to trailer %0d, %0d passed, %0d emitted, %0d truncated, %0d bottoms unprocessed, flags 0x%04h, %0d idle words inside, last word in cycle %0d, %0d after the last hit",
               number, frame.number, frame.trailer_number, passed, emitted, truncated, unprocessed, flags,
               frame.idle_words, frame.end_cycle, latency);
      if (emitted + truncated != passed) begin
        fail($sformatf("crossing %0d: %0d emitted and %0d truncated, but %0d passed", number, emitted, truncated,
                       passed));
      end
      if (frame.stubs != emitted) begin
        fail($sformatf("crossing %0d: %0d stub words sent, trailer counts %0d emitted", number, frame.stubs,
                       emitted));
      end
      if (flags[FlagStubTruncated] != (truncated > 0)) begin
        fail($sformatf("crossing %0d: stub_truncated flag %0d with %0d truncated", number,
                       flags[FlagStubTruncated], truncated));
      end
      if (flags[FlagCorrelationAborted] != (unprocessed > 0)) begin
        fail($sformatf("crossing %0d: correlation_aborted flag %0d with %0d bottoms unprocessed", number,
                       flags[FlagCorrelationAborted], unprocessed));
      end

      // Model counts, exact or as an upper bound
      if (exact[index]) begin
        foreach (fields[entry]) begin
          int expected;
          expected = hm_expected_field(number, fields[entry]);
          if (seen_trailers[index].field[fields[entry]] != expected) begin
            fail($sformatf("crossing %0d: trailer field %0d is %0d, the model gives %0d", number,
                           fields[entry] + 1, seen_trailers[index].field[fields[entry]], expected));
          end
        end
      end else begin
        if (passed > hm_expected_field(number, TrailerPassed)) begin
          fail($sformatf("crossing %0d: %0d stubs passed, more than the model's %0d", number, passed,
                         hm_expected_field(number, TrailerPassed)));
        end
        if (emitted > hm_expected_field(number, TrailerEmitted)) begin
          fail($sformatf("crossing %0d: %0d stubs emitted, more than the model's %0d", number, emitted,
                         hm_expected_field(number, TrailerEmitted)));
        end
      end

      // Slot deadline
      if (frame.end_cycle < 0) begin
        fail($sformatf("crossing %0d: no last trailer word seen", number));
      end else if (index + DeadlineSlots < starts.size() && frame.end_cycle >= starts[index + DeadlineSlots]) begin
        fail($sformatf("crossing %0d: last trailer word %0d cycles after crossing %0d took its slot", number,
                       frame.end_cycle - starts[index + DeadlineSlots], numbers[index + DeadlineSlots]));
      end

      // Latency and idle words
      if (timed[index]) begin
        if (latency > DeadlineLatency) begin
          fail($sformatf("crossing %0d: latency %0d over %0d", number, latency, DeadlineLatency));
        end
        if (idle_checked && frame.idle_words != 0) begin
          fail($sformatf("crossing %0d: %0d idle words inside the frame", number, frame.idle_words));
        end
        if (truncated != 0) fail($sformatf("crossing %0d: %0d stubs truncated", number, truncated));
      end
    end
  endtask

  // Real starts 642 cycles apart, each one cycle after an inserted start. Crossing 0 passes 2,048 stubs
  // and crossing 2 holds only discarded boundary clusters that end with its window, so crossing 4 takes
  // slot 0 while crossing 0's frame is still long.
  task automatic test_slot_deadline_whole_frames();
    int     numbers[$];
    longint starts[$];
    longint last_hits[$];
    bit     exact[$];
    bit     timed[$];
    int     addrs[$];
    string  names[$];
    xing_opts_t opts;

    addrs = {RegCntWatchdog, RegCntLateStart, RegCntIdMismatch, RegCntFrames};
    names = {"CNT_WATCHDOG", "CNT_LATE_START", "CNT_ID_MISMATCH", "CNT_FRAMES"};

    // Bend 0 in every region, one candidate for every bottom
    bring_up_bends('{0});
    burst_write(RegWdPeriod, '{DeadlinePeriod, 0, 0});
    i2c.reg_write(RegBendWindow, 0);
    i2c.reg_write(RegRowTolerance, 8);
    i2c.reg_write(RegStubLimit, 600);
    set_control(1'b1, 1'b1);
    deadline_frames_start();
    slot_header_flags.delete();
    slot_header_seen.delete();
    slot_header_watch = 1'b1;
    fork
      watch_slot_headers();
    join_none
    if (hm_counter() != 0) fail($sformatf("first crossing number %0d, expected 0", hm_counter()));

    // Crossing 0: full rate, stubs checked loosely
    hm_set_buffer_loose(1);
    opts = xing_defaults(DeadlinePeriod + 1);
    opts.payload = 0;
    deadline_crossing(full_rate_crossing(), opts, DeadlineWindow - 1, numbers, starts, last_hits);
    hm_set_buffer_loose(0);
    exact = {1'b0};

    // Crossing 1: inserted, no hits
    opts = xing_defaults(1);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    deadline_crossing(hm_xing_new(), opts, -1, numbers, starts, last_hits);

    // Crossing 2: boundary clusters out of time
    opts = xing_defaults(DeadlinePeriod + 1);
    opts.payload = 2;
    deadline_crossing(boundary_late_crossing(), opts, DeadlineWindow - 1, numbers, starts, last_hits);

    // Crossing 3: inserted, crossing 4: real, which takes slot 0
    opts = xing_defaults(1);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    deadline_crossing(hm_xing_new(), opts, -1, numbers, starts, last_hits);
    opts = xing_defaults(DeadlineResyncOffset);
    opts.payload = 4;
    opts.follows = 1'b0;
    deadline_crossing(hm_xing_new(), opts, -1, numbers, starts, last_hits);
    deadline_resync();
    exact = {exact, 1'b1, 1'b1, 1'b1, 1'b1};
    timed = {1'b0, 1'b0, 1'b0, 1'b0, 1'b0};

    // Drain and check
    sb.drain(40000);
    slot_header_watch = 1'b0;
    deadline_frames_stop();
    deadline_check(numbers, starts, last_hits, exact, timed, 1'b0);
    foreach (numbers[index]) begin
      logic [4:0] expected;
      expected = (index == 1 || index == 3) ? 5'b00100 : 5'b00000;
      if (!slot_header_flags.exists(numbers[index])) continue;
      if (slot_header_flags[numbers[index]][4:0] != expected) begin
        fail($sformatf("crossing %0d: header flags 0x%02h, expected 0x%02h below bank_select", numbers[index],
                       slot_header_flags[numbers[index]], expected));
      end
    end
    if (hm_exact_frames() != numbers.size() - 1) begin
      fail($sformatf("%0d frames checked exactly by the model, expected %0d", hm_exact_frames(), numbers.size() - 1));
    end
    check_counters(addrs, names);
    sb.check_reject_counters();
    report_checks("slot_deadline_whole_frames");
  endtask

  // Two 512-stub crossings, the second one inserted by the watchdog with a full window, then a real start
  // that closes it, an inserted start and a real start one cycle later. Neither 512-stub frame may be cut
  // or leave later than the latency budget allows.
  task automatic test_slot_deadline_latency();
    int     numbers[$];
    longint starts[$];
    longint last_hits[$];
    bit     exact[$];
    bit     timed[$];
    int     offsets[8];
    int     region;
    int     tolerance;
    int     addrs[$];
    string  names[$];
    xing_opts_t opts;

    addrs = {RegCntWatchdog, RegCntLateStart, RegCntIdMismatch, RegCntFrames};
    names = {"CNT_WATCHDOG", "CNT_LATE_START", "CNT_ID_MISMATCH", "CNT_FRAMES"};
    region = $test$plusargs("wide") ? 4 : 3;
    tolerance = $test$plusargs("wide") ? 511 : 0;
    $display("tb: stubs of region %0d at a row tolerance of %0d", region, tolerance);

    // Bends 0 and -4 of one region, every region offset at -16
    bring_up_region_bends('{region}, '{0, -4});
    burst_write(RegWdPeriod, '{DeadlinePeriod, 0, 0});
    i2c.reg_write(RegWindowLength, DeadlineWindow);
    offsets = '{default: -16};
    set_offsets(offsets);
    i2c.reg_write(RegBendWindow, 15);
    i2c.reg_write(RegRowTolerance, tolerance);
    set_control(1'b1, 1'b1);
    hm_require_exact(1);
    deadline_frames_start();
    if (hm_counter() != 0) fail($sformatf("first crossing number %0d, expected 0", hm_counter()));

    // Crossing 0: real, full rate
    opts = xing_defaults(DeadlinePeriod + 1);
    opts.payload = 0;
    deadline_crossing(full_rate_crossing(), opts, DeadlineWindow - 1, numbers, starts, last_hits);

    // Crossing 1: inserted, full rate through its whole window
    opts = xing_defaults(DeadlineWindow);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    deadline_crossing(full_rate_crossing(), opts, DeadlineWindow - 1, numbers, starts, last_hits);

    // Crossing 2: real, closes crossing 1's window
    opts = xing_defaults(DeadlinePeriod + 1);
    opts.payload = 2;
    deadline_crossing(hm_xing_new(), opts, -1, numbers, starts, last_hits);

    // Crossing 3: inserted, crossing 4: real one cycle later
    opts = xing_defaults(1);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    deadline_crossing(hm_xing_new(), opts, -1, numbers, starts, last_hits);
    opts = xing_defaults(DeadlineResyncOffset);
    opts.payload = 4;
    opts.follows = 1'b0;
    deadline_crossing(hm_xing_new(), opts, -1, numbers, starts, last_hits);
    deadline_resync();
    exact = {1'b1, 1'b1, 1'b1, 1'b1, 1'b1};
    timed = {1'b1, 1'b1, 1'b0, 1'b0, 1'b0};

    // Drain and check
    sb.drain(40000);
    deadline_frames_stop();
    deadline_check(numbers, starts, last_hits, exact, timed, 1'b0);
    for (int index = 0; index < 2; index++) begin
      if (hm_expected_field(numbers[index], TrailerPassed) != DeadlineStubs) begin
        fail($sformatf("the model passes %0d stubs in crossing %0d, the case is built for %0d",
                       hm_expected_field(numbers[index], TrailerPassed), numbers[index], DeadlineStubs));
      end
    end
    check_counters(addrs, names);
    sb.check_reject_counters();
    report_checks($test$plusargs("wide") ? "slot_deadline_latency_wide" : "slot_deadline_latency");
  endtask

  task automatic run_slot_deadline_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "slot_deadline_whole_frames": test_slot_deadline_whole_frames();
      "slot_deadline_latency": test_slot_deadline_latency();
      default: found = 1'b0;
    endcase
  endtask
