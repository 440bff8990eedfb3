// Spy readout and histogram test cases, included in module tb

  // Spy and histogram model
  import "DPI-C" function void hm_spy_build(input int spy_enable);
  import "DPI-C" function int hm_spy_in_segment();
  import "DPI-C" function int hm_spy_outstanding();
  import "DPI-C" function int hm_spy_finish();
  import "DPI-C" function int hm_spy_segments_seen();
  import "DPI-C" function int hm_spy_captures_seen();
  import "DPI-C" function int hm_spy_skips_seen();
  import "DPI-C" function int hm_spy_sampled();
  import "DPI-C" function void hm_spy_allow_double(input int on);
  import "DPI-C" function int hm_spy_double_segments();
  import "DPI-C" function void hm_spy_word_error(input int word, input int kind);
  import "DPI-C" function void hm_hist_build(input int histogram_enable);
  import "DPI-C" function int hm_hist_bin(input int index);
  import "DPI-C" function int hm_hist_data_read();
  import "DPI-C" function int hm_hist_counted();

  localparam int HistControlEnable = 1;
  localparam int HistControlClear = 2;
  localparam int HistStatusBusy = 0;
  localparam int HistDataWindow = 128;
  localparam int HistBins = 1024;
  localparam int SpyCaptureWords = 512;

  // Spy set-up and checks

  task automatic options_to_model();
    hm_spy_build(int'(SpyEnable));
    hm_hist_build(int'(HistogramEnable));
  endtask

  task automatic spy_setup(input bit enable, input int layer, input int bus, input int ratio);
    i2c.reg_write(RegSpySelect, (layer << 3) | bus);
    i2c.reg_write(RegSpyRatio, ratio);
    i2c.reg_write(RegSpyControl, int'(enable));
    $display("tb: spy %s on layer %0d bus %0d, one crossing in %0d", enable ? "enabled" : "disabled",
             layer, bus, 1 << ratio);
  endtask

  // Wait for the stub frames, then for every capture that must still be sent
  task automatic spy_drain(input int max_cycles = 40000);
    int waited;
    sb.drain();
    waited = 0;
    while (hm_spy_outstanding() > 0 && waited < max_cycles) begin
      @(posedge clk);
      waited++;
    end
    if (hm_spy_outstanding() > 0) begin
      fail($sformatf("%0d spy captures still unsent after %0d cycles", hm_spy_outstanding(),
                     max_cycles));
    end
    // A capture that was free to be skipped would have been sent by now
    repeat (1500) @(posedge clk);
    void'(hm_spy_finish());
    kick();
    $display("tb: spy: %0d sampled, %0d captured, %0d skipped, %0d segments", hm_spy_sampled(),
             hm_spy_captures_seen(), hm_spy_skips_seen(), hm_spy_segments_seen());
  endtask

  task automatic spy_check_registers(input bit with_errors = 1'b1);
    string names[6] = '{"CAPTURES", "SKIPPED", "DROPPED", "SEGMENTS", "SINGLE", "DOUBLE"};
    for (int index = 0; index < (with_errors ? 6 : 4); index++) begin
      i2c.reg_check_model(RegCntSpy + index, $sformatf("CNT_SPY_%s", names[index]));
    end
    i2c.reg_check_model(RegSpyStatus, "SPY_STATUS");
    i2c.reg_check_model(RegSpyControl, "SPY_CONTROL");
    i2c.reg_check_model(RegSpySelect, "SPY_SELECT");
    i2c.reg_check_model(RegSpyRatio, "SPY_RATIO");
  endtask

  // Crossing builders

  // Fill one bus with words in column-then-row order, one per cycle from offset 0
  function automatic void spy_fill_bus(input int layer, input int bus, input int words,
                                       input int toa);
    int per_column;
    per_column = (words + 63) / 64;
    if (per_column < 1) per_column = 1;
    for (int index = 0; index < words; index++) begin
      hm_gen_pixel(layer, bus * 64 + index / per_column, (index % per_column) * (256 / per_column),
                   toa + index % 3, 4 + index % 20);
    end
  endfunction

  // In-time pairs on both layers, kept off one bus
  function automatic void spy_pairs_off_bus(input int count, input int avoid_bus);
    for (int index = 0; index < count; index++) begin
      int col;
      int row;
      int toa;
      col = int'(random_range(StreamMain, 507, 4));
      if (col / 64 == avoid_bus) col = (col + 64) % 448 + 4;
      row = int'(random_range(StreamMain, 255));
      toa = int'(random_range(StreamMain, 90, 10));
      hm_gen_pixel(0, col, row, toa, 6);
      hm_gen_pixel(1, col, row, toa, 6);
    end
  endfunction

  // A crossing with a full spied bus and signal pairs on the other buses
  function automatic int spy_full_bus_crossing(input int layer, input int bus, input int words,
                                               input int pairs, input int toa = 200);
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    spy_fill_bus(layer, bus, words, toa);
    spy_pairs_off_bus(pairs, bus);
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, words > 300 ? words : 300));
    return handle;
  endfunction

  // Sampling ratios, spied bus selection and the enable
  task automatic test_spy_ratio();
    options_to_model();
    bring_up();

    spy_setup(1'b1, 0, 2, 0);
    spy_check_registers();
    $display("tb: every crossing sampled");
    run_random(2);

    spy_setup(1'b1, 1, 5, 1);
    $display("tb: one crossing in two");
    run_random(3);

    spy_setup(1'b1, 0, 7, 2);
    $display("tb: one crossing in four");
    run_random(4);

    spy_setup(1'b1, 1, 3, 15);
    $display("tb: one crossing in 32768, none of these");
    run_random(1);

    spy_setup(1'b0, 0, 4, 0);
    $display("tb: spy disabled");
    run_random(1);
    spy_drain();
    spy_check_registers();
    sb.check_reject_counters();
  endtask

  // Raw words of every reject cause, segment boundaries and an empty spied bus
  task automatic test_spy_raw_crc();
    int handle;
    int offset;

    options_to_model();
    bring_up();
    spy_setup(1'b1, 0, 1, 0);
    i2c.reg_write(RegHitCap, 20);
    mask_write(0, 1, (3 << 4) | 0, 'h00F0);

    $display("tb: words of every reject cause, a masked hit and a duplicate on the spied bus");
    handle = hm_xing_new();
    offset = 0;
    push_hit(handle, 0, offset++, 64, 10, 30, 4);
    hm_xing_push(handle, 1, offset++, hm_hit_word(65, 0, 30, 4) ^ 32'h1);
    hm_xing_push(handle, 1, offset++, hm_hit_word(130, 0, 30, 4));
    push_hit(handle, 0, offset++, 64, 10, 28, 9);
    push_hit(handle, 0, offset++, 64, 5, 30, 4);
    push_hit(handle, 0, offset++, 67, 4, 30, 4);
    hm_xing_push(handle, 1, offset++, 32'hFFFF_FFFF);
    hm_xing_push(handle, 1, offset++, 32'h0000_0000);
    hm_xing_push(handle, 1, offset++, hm_hit_word(68, 255, 255, 31) ^ 32'h3);
    for (int col = 70; col < 100; col++) push_hit(handle, 0, offset++, col, col % 7, 40, 5);
    push_hit(handle, 1, 3, 70, 2, 40, 5);
    hits.run_crossing(handle, xing_defaults(640));

    $display("tb: 16, 17 and 32 words on the spied bus");
    for (int index = 0; index < 3; index++) begin
      int words;
      words = index == 0 ? 16 : (index == 1 ? 17 : 32);
      handle = hm_xing_new();
      for (int word = 0; word < words; word++) push_hit(handle, 0, 2 * word, 64 + word, 9, 35, 6);
      for (int word = 0; word < 10; word++) push_hit(handle, 1, 2 * word, 64 + word, 9, 35, 6);
      hits.run_crossing(handle, xing_defaults(640));
    end

    $display("tb: empty spied bus gives one segment with count 0");
    handle = hm_xing_new();
    hm_gen_clear();
    spy_pairs_off_bus(40, 1);
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 300));
    hits.run_crossing(handle, xing_defaults(640));
    run_random(1);
    i2c.reg_write(RegHitCap, 512);
    spy_drain();
    spy_check_registers();
    sb.check_reject_counters();
  endtask

  // A capture of 512 words, then back-to-back sampled crossings at full load
  task automatic test_spy_full_load();
    options_to_model();
    bring_up();
    spy_setup(1'b1, 0, 3, 0);
    for (int index = 0; index < 3; index++) begin
      int handle;
      handle = gen_crossing(60, 20, 20, 6, 0, 512, 512);
      $display("tb: sampled full-load crossing %0d with %0d words", index, hm_xing_total(handle));
      hits.run_crossing(handle, xing_defaults(640));
    end
    run_random(1);
    spy_drain();
    spy_check_registers();
    sb.check_reject_counters();
    if (hm_spy_skips_seen() == 0) $display("tb: no sampled crossing was skipped");
    check_latency(700);
  endtask

  // A spied full bus followed at minimum spacing by crossings with 504 passing stubs
  task automatic test_spy_latency();
    options_to_model();
    bring_up();
    i2c.reg_write(RegIdleClose, 8);
    spy_setup(1'b1, 1, 7, 0);
    i2c.reg_write(RegBendWindow, 1);
    for (int round = 0; round < 2; round++) begin
      int handle;
      $display("tb: 512 words on the spied bus, then 504 passing stubs");
      handle = spy_full_bus_crossing(1, 7, SpyCaptureWords, 0);
      hits.run_crossing(handle, xing_defaults(640));
      handle = hm_xing_new();
      hm_gen_clear();
      for (int col = 2; col < 254; col++) begin
        for (int pair = 0; pair < 2; pair++) begin
          int row;
          row = (col * 7 + round * 3) % 120 + 128 * pair;
          hm_gen_pixel(0, col, row, 20, 6);
          hm_gen_pixel(1, col, row, 20, 6);
          hm_gen_pixel(1, col, row + 2, 23, 6);
        end
      end
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 400));
      hits.run_crossing(handle, xing_defaults(640));
    end
    i2c.reg_write(RegBendWindow, 8);
    for (int index = 0; index < 1; index++) begin
      int handle;
      handle = gen_crossing(400, 30, 30, 5, 200, 0, 400);
      hits.run_crossing(handle, xing_defaults(640));
    end
    spy_drain();
    spy_check_registers();
    check_latency(700);
  endtask

  // Resync closing a spied window while segments of an earlier capture are on the output
  task automatic test_spy_resync();
    int handle;
    int waited;
    xing_opts_t opts;

    options_to_model();
    bring_up();
    spy_setup(1'b1, 0, 1, 0);
    run_random(1);
    handle = spy_full_bus_crossing(0, 1, SpyCaptureWords, 30, 40);
    hits.run_crossing(handle, xing_defaults(640));

    handle = spy_full_bus_crossing(0, 1, SpyCaptureWords, 30, 40);
    opts = xing_defaults(640);
    opts.resync_at = 150;
    fork
      hits.run_crossing(handle, opts);
      begin
        repeat (152) @(posedge clk);
        $display("tb: resync %s a spy segment", hm_spy_in_segment() ? "inside" : "outside");
      end
    join
    run_random(1);

    $display("tb: resync with no window open while a segment is sent");
    handle = spy_full_bus_crossing(0, 1, 200, 20, 40);
    opts = xing_defaults(640);
    opts.follows = 1'b0;
    hits.run_crossing(handle, opts);

    // Wait for an edge of this process before driving, because the hit driver may have driven its last
    // command in the cycle in which the crossing returned
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!hm_spy_in_segment() && waited < 4000);
    if (!hm_spy_in_segment()) fail("no spy segment started after the capture");
    fcmd.drive(fcmd_word(FcmdResync, 4'd0));
    hm_fcmd_resync();
    @(posedge clk);
    $display("tb: resync at cycle %0d, inside a segment: %0d", cycle, hm_spy_in_segment());
    fcmd.drive(fcmd_word(FcmdNop, 4'd0));
    hits.idle_cycles(300);
    run_random(2);
    spy_drain();
    spy_check_registers();
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
  endtask

  // Reset in the middle of a spy segment discards every capture
  task automatic test_spy_reset();
    int handle;
    int waited;
    xing_opts_t opts;

    options_to_model();
    bring_up();
    spy_setup(1'b1, 1, 2, 0);
    run_random(1);
    handle = spy_full_bus_crossing(1, 2, SpyCaptureWords, 20, 40);
    opts = xing_defaults(640);
    opts.follows = 1'b0;
    hits.run_crossing(handle, opts);
    waited = 0;
    while (!hm_spy_in_segment() && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (!hm_spy_in_segment()) fail("no spy segment on the output before the reset");
    repeat (random_range(StreamTiming, 12, 2)) @(posedge clk);
    #(2.1ns) rst_n = 1'b0;
    $display("tb: reset asserted at cycle %0d inside a spy segment: %0d", cycle,
             hm_spy_in_segment());
    model_running = 1'b0;
    hm_model_reset(int'(TimeWalkEnable));
    repeat (12) @(posedge clk);
    #(3.3ns) rst_n = 1'b1;
    @(posedge clk);
    reset_release_cycle = cycle;
    i2c.start_now = 1'b1;
    i2c.reg_check(RegChipId, 'h4842, "CHIP_ID in the first cycle after reset");
    spy_check_registers();
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    load_table(table_bends);
    set_control(1'b0, 1'b0, 1'b1);
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);

    $display("tb: spy after the reset");
    spy_setup(1'b1, 1, 2, 1);
    run_random(2);
    handle = spy_full_bus_crossing(1, 2, 100, 20, 40);
    hits.run_crossing(handle, xing_defaults(640));
    spy_drain();
    spy_check_registers();
  endtask

  // An inserted crossing extended by a late start drops the words past 512
  task automatic test_spy_truncate();
    int handle;
    int period;
    xing_opts_t opts;

    period = 960 + 16;
    options_to_model();
    bring_up();
    spy_setup(1'b1, 0, 6, 1);
    set_control(1'b1, 1'b1);
    run_random(2, 960);
    run_random(1, 960);
    if (hm_counter() % 2 == 0) run_random(1, 960);

    $display("tb: inserted crossing %0d with 542 words on the spied bus, real start at offset 30",
             hm_counter() + 1);
    run_random(1, period + 1);
    if (hm_counter() % 2 != 0) fail("the inserted crossing would not be sampled");
    handle = spy_full_bus_crossing(0, 6, SpyCaptureWords + 30, 20, 40);
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.late_at = 30;
    opts.late_payload = (hm_counter() + 1) & 15;
    hits.run_crossing(handle, opts);
    random_with_write(3, 960, RegControl, 1);
    spy_drain();
    spy_check_registers();
    i2c.reg_check_model(RegCntLateStart, "CNT_LATE_START");
    i2c.reg_check_model(RegCntIdMismatch, "CNT_ID_MISMATCH");
  endtask

  // Late real starts one and two cycles after an inserted start change the number's low bit before the
  // spy sees the window open, which must not change the sampling decision
  task automatic test_spy_late_number();
    int handle;
    int period;
    xing_opts_t opts;

    period = 960 + 16;
    options_to_model();
    bring_up();
    spy_setup(1'b1, 0, 6, 1);
    set_control(1'b1, 1'b1);
    run_random(2, 960);
    for (int late_at = 1; late_at <= 2; late_at++) begin
      for (int parity = 0; parity < 2; parity++) begin
        if (hm_counter() % 2 == parity) run_random(1, 960);
        run_random(1, period + 1);
        if (hm_counter() % 2 != parity) fail("the inserted crossing has the wrong parity");
        $display("tb: inserted crossing %0d, real start at offset %0d renumbers it to %0d",
                 hm_counter(), late_at, (hm_counter() & 16'hFFF0) | ((hm_counter() + 1) & 15));
        handle = spy_full_bus_crossing(0, 6, 120, 20, 40);
        opts = xing_defaults(960);
        opts.send_start = 1'b0;
        opts.inserted = 1'b1;
        opts.late_at = late_at;
        opts.late_payload = (hm_counter() + 1) & 15;
        hits.run_crossing(handle, opts);
      end
    end
    random_with_write(3, 960, RegControl, 1);
    spy_drain();
    spy_check_registers();
    i2c.reg_check_model(RegCntLateStart, "CNT_LATE_START");
    i2c.reg_check_model(RegCntIdMismatch, "CNT_ID_MISMATCH");
  endtask

  // Single and double errors planted in spy buffer words between their capture write and their read
  task automatic test_spy_secded();
    int handle;
    int planted;
    int error_bit;
    int spacing;
    localparam int Words = 100;
    localparam int FirstDouble = 0;
    localparam int SecondDouble = 50;

    // A fixed bit for every single error, or spread over the word by default
    if (!$value$plusargs("error_bit=%d", error_bit)) error_bit = -1;
    options_to_model();
    bring_up();
    spy_setup(1'b1, 0, 1, 0);

    // Spied words four cycles apart, so that each capture write is seen before the next one
    spacing = 4;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int word = 0; word < Words; word++) begin
      push_hit(handle, 0, spacing * word, 64 + word / 2, (word % 2) * 128 + word % 50, 40 + word % 3,
               4 + word % 20);
    end
    spy_pairs_off_bus(20, 1);
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 300));

    planted = 0;
    fork
      hits.run_crossing(handle, xing_defaults(640));
      begin
        // Flip bits in the cycle after each word has been written, long before the window closes
        for (int word = 0; word < Words; word++) begin
          logic [511:0] mask;
          int waited;
          bit is_double;
          is_double = word == FirstDouble || word == SecondDouble;
          mask = is_double ? ((512'd1 << 5) | (512'd1 << 9))
                           : (512'd1 << (error_bit >= 0 ? error_bit : (word * 7) % 39));
          ram_verbose = word < 3;
          ram_error("g_spy.,u_spy.,u_ram", 512, 39, word, mask, RamFlipAfterWrite, 1);
          waited = 0;
          while (ram_applied == 0 && waited < 4 * spacing + 40) begin
            @(posedge clk);
            waited++;
          end
          if (ram_applied == 0) begin
            fail($sformatf("spy buffer word %0d was not written within %0d cycles", word, waited));
            break;
          end
          hm_spy_word_error(word, is_double ? 2 : 1);
          planted++;
        end
        ram_cancel();
        ram_verbose = 1'b1;
        $display("tb: %0d spy buffer words changed after their capture write, last at cycle %0d",
                 planted, cycle);
      end
    join
    if (planted != Words) fail($sformatf("%0d spy buffer words changed, expected %0d", planted, Words));
    run_random(1);
    spy_drain();
    spy_check_registers();
    if (hm_spy_double_segments() != 2) begin
      fail($sformatf("%0d segments flagged double_error, expected segments 0 and 3",
                     hm_spy_double_segments()));
    end
  endtask

  // Reduced build: spy registers read zero and no segment is sent
  task automatic test_spy_reduced();
    options_to_model();
    bring_up();
    i2c.reg_check(RegOptions, {TriggerEnable, HistogramEnable, TimeWalkEnable, SpyEnable}, "OPTIONS");
    spy_setup(1'b1, 0, 0, 0);
    for (int index = 0; index < 2; index++) begin
      int handle;
      handle = gen_crossing(60, 20, 20, 6, 0, 40, 300);
      hits.run_crossing(handle, xing_defaults(640));
    end
    spy_drain();
    spy_check_registers();
    if (hm_spy_segments_seen() != 0) fail("spy segments from the reduced build");
  endtask

  // Histogram reads and checks

  // Read bins from a first index on, in transfers of up to 128, against the model
  task automatic hist_read_bins(input int first, input int count, input string label);
    int done;
    int mismatches;
    int nonzero;
    i2c.reg_write(RegHistAddr, first);
    done = 0;
    mismatches = 0;
    nonzero = 0;
    while (done < count) begin
      int words[$];
      int chunk;
      bit acked;
      chunk = count - done > HistDataWindow ? HistDataWindow : count - done;
      i2c.read(RegHistData, chunk, words, acked);
      if (!acked || words.size() != chunk) fail("histogram read not acknowledged");
      foreach (words[index]) begin
        int expected;
        int bin;
        bin = (first + done + index) % HistBins;
        expected = hm_hist_data_read();
        if (words[index] != 0) nonzero++;
        if (words[index] != expected) begin
          mismatches++;
          if (mismatches <= 8) begin
            fail($sformatf("%s: bin %0d (layer %0d column %0d) reads %0d, expected %0d", label,
                           bin, bin >> 9, bin & 511, words[index], expected));
          end
        end
      end
      done += chunk;
    end
    $display("tb: %s: %0d bins from %0d read, %0d non-zero, %0d mismatches", label, count, first,
             nonzero, mismatches);
    i2c.reg_check_model(RegHistAddr, "HIST_ADDR after the reads");
  endtask

  task automatic hist_wait_idle();
    int value;
    for (int poll = 0; poll < 50; poll++) begin
      i2c.reg_read(RegHistStatus, value);
      if (((value >> HistStatusBusy) & 1) == 0) return;
    end
    fail("HIST_STATUS.busy did not clear");
  endtask

  // Stop counting and wait until the last counted crossing is in the bins
  task automatic hist_freeze();
    i2c.reg_write(RegHistControl, 0);
    hist_wait_idle();
    i2c.reg_check_model(RegHistStatus, "HIST_STATUS");
    i2c.reg_check_model(RegHistCount, "HIST_COUNT");
  endtask

  // Random crossings and one at full load, every bin read, crossing limit, clear
  task automatic test_hist_bins();
    int handle;

    options_to_model();
    bring_up();
    i2c.reg_check_model(RegHistControl, "HIST_CONTROL");
    i2c.reg_check_model(RegHistCount, "HIST_COUNT");
    i2c.reg_write(RegHistControl, HistControlEnable);
    i2c.reg_check_model(RegHistControl, "HIST_CONTROL");
    run_random(3);
    hist_freeze();
    hist_read_bins(0, 32, "after three random crossings");

    $display("tb: a crossing while frozen is not counted");
    run_random(1);
    sb.drain();
    hist_read_bins(0, 16, "frozen");

    $display("tb: a full-load crossing and more random crossings");
    i2c.reg_write(RegHistControl, HistControlEnable);
    handle = gen_crossing(60, 20, 20, 6, 0, 512, 512);
    hits.run_crossing(handle, xing_defaults(640));
    mask_write(1, 4, 10 << 4, 'hFFFF);
    run_random(2);
    sb.drain();
    hist_freeze();
    hist_read_bins(0, HistBins, "every bin");
    hist_read_bins(1010, 24, "read across the wrap");

    $display("tb: clear, then count two crossings of three");
    i2c.reg_write(RegHistControl, HistControlClear);
    i2c.reg_check_model(RegHistCount, "HIST_COUNT after clear");
    hist_read_bins(512 + 300, 16, "after clear");
    i2c.reg_write(RegHistCrossings, 2);
    i2c.reg_write(RegHistControl, HistControlEnable);
    run_random(3);
    sb.drain();
    hist_wait_idle();
    i2c.reg_check_model(RegHistStatus, "HIST_STATUS with the limit reached");
    i2c.reg_check_model(RegHistCount, "HIST_COUNT with the limit reached");
    i2c.reg_check_model(RegHistCrossings, "HIST_CROSSINGS");
    hist_read_bins(200, 64, "two of three crossings");
    sb.check_reject_counters();
  endtask

  // Bins saturate at 65,535 after 257 crossings with fully hot columns
  task automatic test_hist_saturation();
    int crossings;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 257;
    options_to_model();
    bring_up();
    i2c.reg_write(RegHistControl, HistControlEnable);
    $display("tb: %0d crossings with columns 10, 11 and 330 fully hot", crossings);
    for (int index = 0; index < crossings; index++) begin
      int handle;
      handle = hm_xing_new();
      hm_gen_clear();
      for (int row = 0; row < 256; row++) begin
        hm_gen_pixel(0, 10, row, 150 + row % 4, 5);
        hm_gen_pixel(0, 11, row, 150 + row % 4, 5);
        hm_gen_pixel(1, 330, row, 150 + row % 4, 5);
      end
      hm_gen_pixel(1, 12, index % 256, 150, 5);
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 512));
      hits.run_crossing(handle, xing_defaults(640));
      if (index % 64 == 63) $display("tb: %0d crossings sent", index + 1);
    end
    sb.drain();
    hist_freeze();
    if (hm_hist_bin(10) != 65535) fail("model bin of column 10 did not saturate");
    hist_read_bins(0, 16, "layer 0 near the hot columns");
    hist_read_bins(512 + 320, 16, "layer 1 near the hot column");

    $display("tb: clear and count one more crossing");
    i2c.reg_write(RegHistControl, HistControlClear | HistControlEnable);
    i2c.reg_check_model(RegHistCount, "HIST_COUNT after clear");
    run_random(1);
    sb.drain();
    hist_freeze();
    hist_read_bins(0, 16, "layer 0 after clear");
    hist_read_bins(512 + 320, 16, "layer 1 after clear");
  endtask

  // Reduced build: histogram registers read zero
  task automatic test_hist_reduced();
    options_to_model();
    bring_up();
    i2c.reg_write(RegHistControl, HistControlEnable);
    i2c.reg_write(RegHistCrossings, 5);
    i2c.reg_write(RegHistAddr, 7);
    i2c.reg_check_model(RegHistControl, "HIST_CONTROL");
    i2c.reg_check_model(RegHistCrossings, "HIST_CROSSINGS");
    i2c.reg_check_model(RegHistAddr, "HIST_ADDR");
    run_random(2);
    sb.drain();
    i2c.reg_check_model(RegHistCount, "HIST_COUNT");
    i2c.reg_check_model(RegHistStatus, "HIST_STATUS");
    hist_read_bins(0, 32, "reduced build");
  endtask

  // A capture frees its place for a crossing start exactly when its last word leaves no later than
  // five cycles after the start command: one trial on each side of that edge
  task automatic spy_hold_trial(input int after_start, input bit expect_skip);
    int handle;
    int waited;
    int skipped_before;
    int skipped_after;
    longint header_at;
    longint body_at;
    xing_opts_t opts;

    i2c.reg_read(RegCntSpy + 1, skipped_before);

    // Capture A, then capture B, which waits behind the segments of A
    handle = spy_full_bus_crossing(0, 1, SpyCaptureWords, 10, 40);
    opts = xing_defaults(640);
    opts.follows = 1'b0;
    hits.run_crossing(handle, opts);
    handle = spy_full_bus_crossing(0, 1, SpyCaptureWords, 10, 40);
    opts = xing_defaults(640);
    opts.follows = 1'b0;
    hits.run_crossing(handle, opts);

    // Find the header of the last segment of A, which is the first one with its last flag set
    waited = 0;
    header_at = -1;
    while (header_at < 0 && waited < 4000) begin
      @(posedge clk);
      waited++;
      if (out_ctrl === 1'b1 && out_data[31:24] === 8'h11 && out_data[23] === 1'b1) header_at = cycle;
    end
    if (header_at < 0) begin
      fail("no last spy segment seen");
      return;
    end

    // Start C so that the last word of A, 19 cycles after that header, is on the output the
    // given number of cycles after the start command
    repeat (19 - after_start - 2) @(posedge clk);
    handle = spy_full_bus_crossing(0, 1, 40, 10, 40);
    opts = xing_defaults(640);
    opts.follows = 1'b0;
    fork
      hits.run_crossing(handle, opts);
      begin
        body_at = -1;
        while (cycle <= header_at + 19) begin
          @(posedge clk);
          if (out_ctrl === 1'b0 && cycle == header_at + 19) body_at = cycle;
        end
      end
    join
    $display("tb: last word of A at cycle %0d, %0d cycles after the start command on the pin at %0d",
             header_at + 19, int'(header_at + 19 - (last_start_cycle - 1)), last_start_cycle - 1);
    if (body_at < 0) fail("the last segment of A did not end 19 cycles after its header");
    if (header_at + 19 - (last_start_cycle - 1) != after_start) begin
      fail($sformatf("the start landed %0d cycles before the last word, not %0d",
                     header_at + 19 - (last_start_cycle - 1), after_start));
    end
    spy_drain();
    i2c.reg_read(RegCntSpy + 1, skipped_after);
    $display("tb: CNT_SPY_SKIPPED %0d before, %0d after", skipped_before, skipped_after);
    if (skipped_after - skipped_before != int'(expect_skip)) begin
      fail($sformatf("C %s skipped with the last word of A %0d cycles after its start",
                     expect_skip ? "was not" : "was", after_start));
    end
  endtask

  task automatic test_spy_hold_edge();
    options_to_model();
    bring_up();
    spy_setup(1'b1, 0, 1, 0);
    run_random(1);
    spy_drain();
    $display("tb: last word five cycles after the start, so the place is free");
    spy_hold_trial(5, 1'b0);
    $display("tb: last word six cycles after the start, so two places are held");
    spy_hold_trial(6, 1'b1);
    spy_check_registers();
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
  endtask

  task automatic run_spy_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "spy_ratio": test_spy_ratio();
      "spy_raw_crc": test_spy_raw_crc();
      "spy_full_load": test_spy_full_load();
      "spy_latency": test_spy_latency();
      "spy_resync": test_spy_resync();
      "spy_reset": test_spy_reset();
      "spy_hold_edge": test_spy_hold_edge();
      "spy_truncate": test_spy_truncate();
      "spy_late_number": test_spy_late_number();
      "spy_secded": test_spy_secded();
      "spy_reduced": test_spy_reduced();
      "hist_bins": test_hist_bins();
      "hist_saturation": test_hist_saturation();
      "hist_reduced": test_hist_reduced();
      default: found = 1'b0;
    endcase
  endtask
