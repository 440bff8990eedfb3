// Top-level test cases, included in module tb

`include "tb_sequences.svh"
`include "tb_tests_errors.svh"

  // Crafted words

  function automatic int lane_of(input int layer, input int col);
    return layer * BusesPerLayer + (col / 64) % BusesPerLayer;
  endfunction

  function automatic void push_hit(input int handle, input int layer, input int offset,
                                   input int col, input int row, input int toa, input int tot);
    hm_xing_push(handle, lane_of(layer, col), offset, hm_hit_word(col, row, toa, tot));
  endfunction

  function automatic int gen_keep(input int handle, input int signals, input int out_of_time,
                                  input int steep, input int wide, input int noise,
                                  input int fill = 0, input int spread = 500);
    return hm_gen_crossing(handle, signals, out_of_time, steep, wide, noise, fill, spread);
  endfunction

  task automatic burst_write(input int addr, input int data[$]);
    bit acked;
    i2c.write(addr, data, acked);
    if (!acked) fail($sformatf("I2C write to 0x%04h not acknowledged", addr));
  endtask

  // Random crossings while one register is written, so the write lands inside the traffic
  task automatic random_with_write(input int crossings, input int spacing, input int addr,
                                   input int data);
    fork
      run_random(crossings, spacing);
      begin
        repeat (100) @(posedge clk);
        i2c.reg_write(addr, data);
      end
    join
  endtask

  task automatic mask_write(input int layer, input int bus, input int word, input int data);
    i2c.reg_write(RegMaskAddr, (layer << 13) | (bus << 10) | word);
    i2c.reg_write(RegMaskData, data);
  endtask

  task automatic mask_check(input int layer, input int bus, input int word, input int data);
    i2c.reg_write(RegMaskAddr, (layer << 13) | (bus << 10) | word);
    i2c.reg_write(RegMaskCmd, 1);
    i2c.wait_status_bit(StatusMaskBusy, 1'b0);
    i2c.reg_check(RegMaskData, data, $sformatf("mask word %0d of layer %0d bus %0d", word, layer, bus));
  endtask

  task automatic check_latency(input int limit);
    $display("tb: latency from last hit to the end of the trailer: %0d cycles (limit %0d)",
             hm_latency_max(), limit);
    if (hm_latency_max() > limit) fail($sformatf("latency %0d over %0d", hm_latency_max(), limit));
  endtask

  // Reset, start-up and traffic seen_before run enable
  task automatic test_startup();
    int handle;
    int saved_half;
    xing_opts_t opts;
    logic [7:0] invalid[$];

    saved_half = i2c.half;
    i2c.half = 120;
    apply_reset();
    $display("tb: I2C read in the first cycle after reset release, 400 kHz");
    i2c.start_now = 1'b1;
    i2c.reg_check(RegChipId, 'h4842, "CHIP_ID");
    i2c.reg_check(RegVersion, 'h0100, "VERSION");
    i2c.half = saved_half;
    i2c.reg_check(RegOptions, {TriggerEnable, HistogramEnable, TimeWalkEnable, SpyEnable}, "OPTIONS");
    i2c.reg_check_model(RegWindowLength, "WINDOW_LENGTH");
    i2c.reg_check_model(RegIdleClose, "IDLE_CLOSE");
    i2c.reg_check_model(RegHitCap, "HIT_CAP");
    i2c.reg_check_model(RegToaWindow, "TOA_WINDOW");
    i2c.reg_check_model(RegWdPeriod, "WD_PERIOD");
    i2c.reg_check_model(RegWdTolerance, "WD_TOLERANCE");
    i2c.reg_check_model(RegWdGuard, "WD_GUARD");
    i2c.reg_check_model(RegBendWindow, "BEND_WINDOW");
    i2c.reg_check_model(RegRowTolerance, "ROW_TOLERANCE");
    i2c.reg_check_model(RegDtMin, "DT_MIN");
    i2c.reg_check_model(RegDtShift, "DT_SHIFT");
    for (int index = 0; index < 5; index++) i2c.reg_check_model(RegRtEdge0 + index, "RT_EDGE");
    i2c.reg_check_model(RegStubLimit, "STUB_LIMIT");

    i2c.wait_status_bit(StatusInitDone, 1'b1);
    $display("tb: init done %0d cycles after reset release", cycle - reset_release_cycle);
    i2c.reg_check(RegStatus, 1, "STATUS after init");

    $display("tb: register write and readback");
    i2c.reg_write(RegToaWindow, 5);
    i2c.reg_check_model(RegToaWindow, "TOA_WINDOW");
    i2c.reg_write(RegToaWindow, 4);
    i2c.reg_write(RegTimewalk0 + 3, 7);
    i2c.reg_check_model(RegTimewalk0 + 3, "TIMEWALK0[3]");
    i2c.reg_write(RegTimewalk0 + 3, 0);
    i2c.reg_write(RegOffset0 + 64 + 5, 'hFE);
    i2c.reg_check_model(RegOffset0 + 64 + 5, "OFFSET1[5]");
    i2c.reg_write(RegOffset0 + 64 + 5, 0);

    $display("tb: traffic and fast commands before run enable are ignored");
    handle = gen_crossing(40, 10, 10, 4, 100);
    opts = xing_defaults(640);
    opts.model = 1'b0;
    opts.invalid_at = 300;
    opts.invalid_word = 8'h01;
    opts.cal_at = 200;
    hits.run_crossing(handle, opts);
    hm_xing_discard(handle, 1);
    invalid = {8'h01, 8'h80, 8'hA1};
    fcmd.send(invalid, 1'b1);
    hits.idle_cycles(100, 2);
    sb.check_reject_counters();
    i2c.reg_check_model(RegCntFcmdInvalid, "CNT_FCMD_INVALID");

    $display("tb: load the table, swap while stopped, run");
    load_table(table_bends);
    set_control(1'b0, 1'b0, 1'b1);
    i2c.reg_check(RegStatus, 1 | (1 << StatusBankSelect), "STATUS after swap");
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    run_random(3);
    sb.drain();
    sb.check_reject_counters();
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
  endtask

  // Each intake reject cause, with trailer and register counts
  task automatic test_rejects();
    int handle;
    int offset;

    bring_up();
    i2c.reg_write(RegHitCap, 10);

    handle = hm_xing_new();
    // layer 0 bus 0: parity, range, duplicate, order
    push_hit(handle, 0, 0, 5, 10, 30, 4);
    push_hit(handle, 0, 1, 5, 11, 31, 4);
    hm_xing_push(handle, 0, 2, hm_hit_word(6, 0, 30, 4) ^ 32'h1);
    hm_xing_push(handle, 0, 3, hm_hit_word(70, 0, 30, 4));
    push_hit(handle, 0, 4, 5, 11, 29, 9);
    push_hit(handle, 0, 5, 4, 3, 30, 4);
    push_hit(handle, 0, 6, 5, 11, 33, 2);
    push_hit(handle, 0, 7, 7, 0, 30, 4);
    hm_xing_push(handle, 0, 9, hm_hit_word(7, 1, 30, 4) ^ 32'h8000_0000);
    push_hit(handle, 0, 10, 7, 1, 30, 4);
    // layer 1 bus 3: fifteen words against a cap of ten, a duplicate after the cap
    offset = 0;
    for (int col = 192; col < 202; col++) begin
      push_hit(handle, 1, offset, col, 5, 40, 6);
      offset++;
    end
    push_hit(handle, 1, offset, 201, 5, 38, 7);
    offset++;
    for (int col = 202; col < 207; col++) begin
      push_hit(handle, 1, offset, col, 5, 40, 6);
      offset++;
    end
    // layer 1 bus 7: range errors at both ends of the column range
    hm_xing_push(handle, 15, 0, hm_hit_word(447, 0, 30, 4));
    hm_xing_push(handle, 15, 1, hm_hit_word(448, 0, 30, 4));
    hm_xing_push(handle, 15, 2, hm_hit_word(511, 255, 30, 4));
    hm_xing_push(handle, 15, 3, hm_hit_word(0, 0, 30, 4));
    hits.run_crossing(handle, xing_defaults(640));

    $display("tb: random crossing against a hit cap of 10");
    run_random(1, 640, 100);
    i2c.reg_write(RegHitCap, 512);
    run_random(1);
    sb.drain();
    sb.check_reject_counters();
  endtask

  // Trailer error flag of a crossing with a word over the hit cap
  localparam int HitCapReachedFlag = 1 << 6;

  // Hit caps of 0, 1 and past 512, with trailer and register counts
  task automatic test_hit_cap_limits();
    int handle;
    int period;
    int number_zero;
    int number_one;
    int number_clamp;
    xing_opts_t opts;

    bring_up();
    trailers_keep(1'b1);

    // With nothing accepted, a repeated or falling pixel is neither a duplicate nor out of order
    $display("tb: a hit cap of 0 rejects every word that passes parity and range");
    i2c.reg_write(RegHitCap, 0);
    handle = hm_xing_new();
    push_hit(handle, 0, 0, 70, 10, 30, 4);
    push_hit(handle, 0, 1, 70, 10, 28, 6);
    push_hit(handle, 0, 2, 65, 3, 30, 4);
    hm_xing_push(handle, 1, 3, hm_hit_word(71, 0, 30, 4) ^ 32'h1);
    hm_xing_push(handle, 1, 4, hm_hit_word(10, 0, 30, 4));
    push_hit(handle, 0, 5, 127, 255, 30, 4);
    for (int row = 40; row < 44; row++) begin
      push_hit(handle, 0, row, 300, row, 20, 6);
      push_hit(handle, 1, row, 300, row, 20, 6);
    end
    number_zero = hm_counter();
    hits.run_crossing(handle, xing_defaults(640));
    run_random(1, 640, 100);

    $display("tb: a hit cap of 1 takes the first word, merges its repeat and rejects the rest");
    i2c.reg_write(RegHitCap, 1);
    handle = hm_xing_new();
    push_hit(handle, 1, 0, 200, 7, 30, 4);
    push_hit(handle, 1, 1, 200, 7, 27, 9);
    push_hit(handle, 1, 2, 200, 8, 30, 4);
    push_hit(handle, 1, 3, 230, 0, 30, 4);
    push_hit(handle, 1, 4, 199, 0, 30, 4);
    number_one = hm_counter();
    hits.run_crossing(handle, xing_defaults(640));

    // Only a crossing that a late start extends can bring more than 512 words on one bus
    $display("tb: HIT_CAP 1023 is used as 512 in a crossing of 542 words on one bus");
    period = 960 + 16;
    i2c.reg_write(RegHitCap, 1023);
    set_control(1'b1, 1'b1);
    run_random(2, 960);
    run_random(1, period + 1);
    handle = hm_xing_new();
    for (int index = 0; index < 542; index++) begin
      int col;
      col = 128 + index / 9;
      push_hit(handle, 0, index, col, (index % 9) * 28 + (col % 2) * 14, 20 + index % 3, 4 + index % 20);
    end
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.late_at = 30;
    opts.late_payload = hm_counter() & 15;
    number_clamp = hm_counter();
    hits.run_crossing(handle, opts);
    random_with_write(3, 960, RegControl, 1);
    sb.drain();
    trailers_keep(1'b0);
    sb.check_reject_counters();

    // Check the counts of the crafted crossings against the specification's rules
    trailer_expect(number_zero, '{0, 1, 7, 8, 9, 11, 12, 13, 14, 15, 16, 17, 26, 30},
                   '{4, 0, 4, 10, 0, 1, 1, 0, 0, 8, 0, 0, 0, HitCapReachedFlag}, "hit cap 0");
    trailer_expect(number_one, '{0, 1, 5, 6, 7, 30}, '{5, 1, 1, 1, 2, HitCapReachedFlag}, "hit cap 1");
    trailer_expect(number_clamp, '{8, 9, 15}, '{542, 512, 30}, "hit cap 1023");
  endtask

  // Repeated pixels merge with the earlier ToA and the larger ToT
  task automatic test_duplicate();
    int handle;

    bring_up();
    handle = hm_xing_new();
    push_hit(handle, 0, 0, 100, 50, 50, 3);
    push_hit(handle, 0, 1, 100, 50, 46, 20);
    push_hit(handle, 1, 0, 100, 50, 47, 5);
    push_hit(handle, 0, 0, 200, 10, 30, 4);
    push_hit(handle, 0, 1, 200, 10, 35, 9);
    push_hit(handle, 0, 2, 200, 10, 28, 2);
    push_hit(handle, 1, 0, 200, 10, 28, 5);
    push_hit(handle, 0, 0, 300, 5, 60, 4);
    push_hit(handle, 0, 1, 299, 5, 60, 4);
    push_hit(handle, 0, 2, 300, 5, 57, 4);
    push_hit(handle, 1, 0, 300, 5, 58, 4);
    push_hit(handle, 0, 0, 400, 1, 20, 4);
    push_hit(handle, 0, 1, 400, 2, 20, 4);
    push_hit(handle, 0, 2, 400, 1, 10, 4);
    push_hit(handle, 1, 0, 400, 1, 20, 4);
    hits.run_crossing(handle, xing_defaults(640));

    $display("tb: the merged ToT selects the time-walk entry");
    i2c.reg_write(RegTimewalk0 + 20, 1);
    i2c.reg_write(RegTimewalk0 + 3, 9);
    handle = hm_xing_new();
    push_hit(handle, 0, 0, 100, 50, 50, 3);
    push_hit(handle, 0, 1, 100, 50, 46, 20);
    push_hit(handle, 1, 0, 100, 50, 46, 5);
    hits.run_crossing(handle, xing_defaults(640));

    handle = hm_xing_new();
    hm_gen_clear();
    for (int index = 0; index < 40; index++) begin
      hm_gen_pixel(0, 64 + index * 3, 100 + index, 40, 5);
    end
    void'(gen_keep(handle, 30, 5, 5, 2, 50));
    for (int lane = 0; lane < NumLanes; lane++) begin
      int count;
      count = hm_xing_lane_count(handle, lane);
      if (count > 0) begin
        hm_xing_push(handle, lane, hm_xing_lane_offset(handle, lane, count - 1) + 1,
                     hm_xing_lane_word(handle, lane, count - 1));
      end
    end
    hits.run_crossing(handle, xing_defaults(640));
    sb.drain();
    sb.check_reject_counters();
  endtask

  // Mask writes during traffic apply from the next crossing
  task automatic test_mask_traffic();
    int done;

    bring_up(1'b0);
    mask_write(1, 5, 77, 'h00FF);
    mask_check(1, 5, 77, 'h00FF);
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    done = 0;
    fork
      begin
        for (int index = 0; index < 8; index++) begin
          int handle;
          handle = hm_xing_new();
          hm_gen_clear();
          for (int row = 32; row < 48; row++) hm_gen_pixel(0, 130, row, 40 + row % 3, 5);
          for (int row = 0; row < 16; row++) hm_gen_pixel(1, 5 * 64 + 4, 208 + row, 50, 5);
          for (int row = 0; row < 30; row++) hm_gen_pixel(1, 130, row * 8, 50, 5);
          void'(gen_keep(handle, 30, 10, 10, 2, 60));
          hits.run_crossing(handle, xing_defaults(640));
        end
        done = 1;
      end
      begin
        repeat (700) @(posedge clk);
        mask_write(0, 2, 34, 'hFFFF);
        i2c.wait_status_bit(StatusMaskBusy, 1'b0);
        mask_write(1, 2, 2 << 4, 'h5555);
        mask_write(1, 5, 77, 'h0000);
      end
    join
    sb.drain();
    mask_check(0, 2, 34, 'hFFFF);
    mask_check(1, 2, 2 << 4, 'h5555);
  endtask

  // Out-of-window hits: window length, idle close and hits between windows
  task automatic test_window();
    int handle;

    bring_up();
    i2c.reg_write(RegWindowLength, 200);
    handle = gen_crossing(40, 10, 10, 3, 150, 0, 450);
    hits.run_crossing(handle, xing_defaults(640));

    i2c.reg_write(RegWindowLength, 512);
    i2c.reg_write(RegIdleClose, 16);
    handle = hm_xing_new();
    for (int offset = 10; offset < 40; offset++) push_hit(handle, 0, offset, offset, 7, 20, 5);
    for (int offset = 10; offset < 40; offset++) push_hit(handle, 1, offset, offset, 7, 20, 5);
    push_hit(handle, 1, 55, 300, 9, 20, 5);
    push_hit(handle, 0, 56, 301, 9, 20, 5);
    for (int offset = 80; offset < 100; offset++) push_hit(handle, 0, offset, 400 + offset - 80, 3, 20, 5);
    hits.run_crossing(handle, xing_defaults(640));

    $display("tb: late first hit does not close early");
    handle = hm_xing_new();
    for (int offset = 300; offset < 320; offset++) push_hit(handle, 1, offset, offset - 100, 9, 20, 5);
    for (int offset = 300; offset < 320; offset++) push_hit(handle, 0, offset, offset - 100, 9, 20, 5);
    hits.run_crossing(handle, xing_defaults(640));

    i2c.reg_write(RegIdleClose, 0);
    $display("tb: stray hits while no window is open");
    hits.idle_cycles(300, 3);
    i2c.reg_write(RegWindowLength, 0);
    handle = hm_xing_new();
    push_hit(handle, 0, 0, 10, 10, 20, 5);
    push_hit(handle, 0, 1, 11, 10, 20, 5);
    push_hit(handle, 1, 0, 10, 10, 20, 5);
    hits.run_crossing(handle, xing_defaults(640));
    i2c.reg_write(RegWindowLength, 512);
    run_random(1);
    sb.drain();
    sb.check_reject_counters();
  endtask

  // Resync in the middle of a fully hot column
  task automatic test_resync_hot();
    int handle;
    xing_opts_t opts;

    bring_up();
    run_random(1);
    handle = hm_xing_new();
    hm_gen_clear();
    for (int row = 0; row < 256; row++) hm_gen_pixel(0, 200, row, 40, 10);
    for (int row = 0; row < 256; row++) hm_gen_pixel(1, 201, row, 41, 10);
    void'(gen_keep(handle, 20, 5, 5, 2, 40, 0, 400));
    opts = xing_defaults(640);
    opts.resync_at = 150;
    hits.run_crossing(handle, opts);
    hits.idle_cycles(200, 1);
    run_random(2);

    $display("tb: hot column with alternating times");
    handle = hm_xing_new();
    hm_gen_clear();
    for (int row = 0; row < 256; row++) hm_gen_pixel(0, 63, row, row % 2 ? 40 : 60, 10);
    for (int row = 0; row < 256; row++) hm_gen_pixel(1, 64, row, row % 2 ? 40 : 60, 10);
    for (int row = 0; row < 128; row++) hm_gen_pixel(0, 300, row * 2, 30, 10);
    void'(gen_keep(handle, 20, 5, 5, 2, 40, 0, 400));
    hits.run_crossing(handle, xing_defaults(640));
    sb.drain();
    sb.check_reject_counters();
  endtask

  // Crossing id mismatch and a corrupted start
  task automatic test_id_mismatch();
    int handle;
    xing_opts_t opts;

    bring_up();
    run_random(2);
    handle = gen_crossing(30, 5, 5, 2, 50);
    opts = xing_defaults(640);
    opts.payload = (hm_counter() + 5) & 15;
    hits.run_crossing(handle, opts);
    run_random(2);

    $display("tb: a start with one flipped bit starts nothing");
    handle = gen_crossing(30, 5, 5, 2, 50);
    opts = xing_defaults(640);
    opts.send_start = 1'b0;
    opts.model = 1'b0;
    opts.invalid_at = 0;
    opts.invalid_word = fcmd_word(FcmdStart, 4'(hm_counter())) ^ 8'h10;
    hm_fcmd_invalid();
    hits.run_crossing(handle, opts);
    hm_xing_discard(handle, 1);
    run_random(2);
    sb.drain();
    i2c.reg_check_model(RegCntIdMismatch, "CNT_ID_MISMATCH");
    i2c.reg_check_model(RegCntFcmdInvalid, "CNT_FCMD_INVALID");
    sb.check_reject_counters();
  endtask

  // Invalid and single-bit corrupted fast commands
  task automatic test_fcmd_invalid();
    logic [7:0] words[$];
    logic [7:0] valid[5];
    int handle;
    xing_opts_t opts;

    bring_up();
    run_random(1);
    valid = '{fcmd_word(FcmdNop, 0), fcmd_word(FcmdStart, 4'(hm_counter())),
              fcmd_word(FcmdResync, 0), fcmd_word(FcmdCal, 0), fcmd_word(FcmdSwap, 0)};
    foreach (valid[command]) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) words.push_back(valid[command] ^ (8'd1 << bit_index));
    end
    // The trigger type is a valid command in a build with the trigger buffer
    if (!TriggerEnable) words.push_back(fcmd_word(FcmdTrigger, 0));
    words.push_back(fcmd_word(3'b010, 0));
    words.push_back(fcmd_word(3'b100, 0));
    words.push_back(fcmd_word(FcmdResync, 4'd3));
    words.push_back(fcmd_word(FcmdCal, 4'd1));
    words.push_back(fcmd_word(FcmdSwap, 4'd8));
    words.push_back(fcmd_word(FcmdNop, 4'd2));
    $display("tb: %0d invalid fast commands while running", words.size());
    fcmd.send(words, 1'b1);
    hits.idle_cycles(50);

    $display("tb: corrupted resync inside a window, then a calibration pulse");
    handle = gen_crossing(30, 5, 5, 2, 50);
    opts = xing_defaults(640);
    opts.invalid_at = 120;
    opts.invalid_word = fcmd_word(FcmdResync, 0) ^ 8'h02;
    opts.cal_at = 400;
    hits.run_crossing(handle, opts);
    run_random(2);
    sb.drain();
    i2c.reg_check_model(RegCntFcmdInvalid, "CNT_FCMD_INVALID");
  endtask

  // Watchdog: inserted start, late start within the guard, resync then silence
  task automatic test_watchdog();
    int handle;
    int period;
    xing_opts_t opts;

    period = 960 + 16;
    bring_up();
    set_control(1'b1, 1'b1);
    run_random(2, 960);

    $display("tb: a missing start is inserted after period plus tolerance");
    run_random(1, period + 1);
    handle = gen_crossing(30, 5, 5, 2, 50);
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    hits.run_crossing(handle, opts);
    run_random(2, 960);

    $display("tb: a real start five cycles after the inserted one is late");
    run_random(1, period + 1);
    handle = gen_crossing(30, 5, 5, 2, 50);
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.late_at = 5;
    opts.late_payload = hm_counter() & 15;
    hits.run_crossing(handle, opts);

    $display("tb: a real start one cycle after the inserted one is late");
    run_random(1, period + 1);
    handle = gen_crossing(30, 5, 5, 2, 50);
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.late_at = 1;
    opts.late_payload = hm_counter() & 15;
    hits.run_crossing(handle, opts);
    random_with_write(3, 960, RegControl, 1);
    sb.drain();
    i2c.reg_check_model(RegCntWatchdog, "CNT_WATCHDOG");
    i2c.reg_check_model(RegCntLateStart, "CNT_LATE_START");
    i2c.reg_check_model(RegCntIdMismatch, "CNT_ID_MISMATCH");
  endtask

  // A real start exactly at period plus tolerance plus one
  task automatic test_watchdog_edge();
    int period;
    int handle;
    xing_opts_t opts;

    period = 960 + 16;
    bring_up();
    set_control(1'b1, 1'b1);
    run_random(2, 960);
    $display("tb: real start at period plus tolerance");
    run_random(1, period);
    $display("tb: real start at period plus tolerance plus one");
    run_random(1, period + 1);

    $display("tb: idle close in an inserted crossing waits for the guard interval");
    random_with_write(3, 960, RegIdleClose, 16);
    run_random(1, period + 1);
    handle = hm_xing_new();
    for (int offset = 5; offset < 10; offset++) push_hit(handle, 0, offset, offset, 20, 30, 5);
    for (int offset = 45; offset < 60; offset++) push_hit(handle, 1, offset, offset, 20, 30, 5);
    for (int offset = 45; offset < 60; offset++) push_hit(handle, 0, offset, offset, 20, 30, 5);
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    hits.run_crossing(handle, opts);
    random_with_write(3, 960, RegIdleClose, 0);
    random_with_write(3, 960, RegControl, 1);
    sb.drain();
    i2c.reg_check_model(RegCntWatchdog, "CNT_WATCHDOG");
    i2c.reg_check_model(RegCntLateStart, "CNT_LATE_START");
  endtask

  // Header flags of every stub frame by crossing number, bit 1 inserted and bit 0 calibration
  int  header_flags[int];
  bit  header_watch = 1'b0;

  task automatic watch_headers();
    while (header_watch) begin
      @(negedge clk);
      if (rst_n === 1'b1 && out_ctrl === 1'b1 && out_data[31:28] == 4'h1 && out_data[27:24] == 4'h0) begin
        header_flags[int'(out_data[15:0])] = {out_data[18], out_data[20]};
      end
    end
  endtask

  // A calibration in the cycle of an inserted start, one cycle before it and one cycle after it
  task automatic test_calibration_inserted_start();
    int period;
    int handle;
    int first;
    int calibrated[$];
    xing_opts_t opts;

    period = 960 + 16;
    bring_up();
    header_flags.delete();
    header_watch = 1'b1;
    fork
      watch_headers();
    join_none
    set_control(1'b1, 1'b1);
    run_random(2, 960);
    first = hm_counter();

    $display("tb: calibration in the cycle of the inserted start");
    run_random(1, period + 1);
    calibrated.push_back(hm_counter());
    handle = gen_crossing(30, 5, 5, 2, 50);
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.cal_at = 0;
    hits.run_crossing(handle, opts);
    run_random(1, 960);

    $display("tb: calibration one cycle before the inserted start");
    handle = gen_crossing(30, 5, 5, 2, 50);
    opts = xing_defaults(period + 1);
    opts.cal_at = period;
    hits.run_crossing(handle, opts);
    calibrated.push_back(hm_counter());
    handle = gen_crossing(30, 5, 5, 2, 50);
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    hits.run_crossing(handle, opts);
    run_random(1, 960);

    $display("tb: calibration one cycle after the inserted start");
    run_random(1, period + 1);
    handle = gen_crossing(30, 5, 5, 2, 50);
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.cal_at = 1;
    hits.run_crossing(handle, opts);
    calibrated.push_back(hm_counter());
    run_random(1, 960);
    random_with_write(2, 960, RegControl, 1);
    sb.drain();
    header_watch = 1'b0;
    i2c.reg_check_model(RegCntWatchdog, "CNT_WATCHDOG");

    // Check the calibration flag of every crossing against the specification's rule
    for (int number = first; number < hm_counter(); number++) begin
      bit expected;
      expected = 1'b0;
      foreach (calibrated[index]) if (calibrated[index] == number) expected = 1'b1;
      if (!header_flags.exists(number)) begin
        fail($sformatf("no stub frame for crossing %0d", number));
      end else if (header_flags[number][0] != expected) begin
        fail($sformatf("crossing %0d (inserted %0d): calibration %0d, expected %0d", number,
                       header_flags[number][1], header_flags[number][0], expected));
      end
    end
    $display("tb: calibration flags of crossings %0d to %0d checked, set on %0d, %0d and %0d", first,
             hm_counter() - 1, calibrated[0], calibrated[1], calibrated[2]);
  endtask

  // Resync followed by a long silence: no inserted crossings, hits rejected
  task automatic test_resync_silence();
    int handle;
    xing_opts_t opts;

    bring_up();
    set_control(1'b1, 1'b1);
    run_random(2, 960);
    handle = gen_crossing(30, 5, 5, 2, 50);
    opts = xing_defaults(960);
    opts.resync_at = 300;
    opts.follows = 1'b0;
    hits.run_crossing(handle, opts);
    $display("tb: silence for 5000 cycles after resync");
    hits.idle_cycles(5000, 1);
    random_with_write(3, 960, RegControl, 1);
    sb.drain();
    i2c.reg_check_model(RegCntWatchdog, "CNT_WATCHDOG");
    sb.check_reject_counters();
  endtask

  // Register changes during traffic take effect from the next crossing start
  task automatic test_config_change();
    int done;

    bring_up();
    done = 0;
    fork
      begin
        while (!done) begin
          int handle;
          handle = gen_crossing(60, 15, 15, 4, 120);
          hits.run_crossing(handle, xing_defaults(640));
        end
      end
      begin
        repeat (300) @(posedge clk);
        burst_write(RegBendWindow, '{3, 1, 'h1FE, 1, 0, 20, 50});
        burst_write(RegRegionOffset0 + 3, '{2, 0, 0, 'h1E});
        burst_write(RegWindowLength, '{300, 0, 40, 1});
        burst_write(RegStubLimit, '{5});
        burst_write(RegOffset0 + 20, '{3});
        burst_write(RegTimewalk0 + 32 + 8, '{2});
        burst_write(RegWindowLength, '{512, 0, 512, 4});
        burst_write(RegBendWindow, '{15, 4, 'h1FC, 0, 0, 32, 64});
        burst_write(RegStubLimit, '{600});
        done = 1;
      end
    join
    sb.drain();
    sb.check_reject_counters();
  endtask

  // Random crossings
  task automatic test_random();
    int crossings;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 8;
    bring_up();
    for (int index = 0; index < crossings; index++) begin
      int handle;
      handle = gen_crossing(20 + hm_gen_random(120), hm_gen_random(40), hm_gen_random(40),
                            hm_gen_random(10), hm_gen_random(300), 0, 300 + hm_gen_random(200));
      hits.run_crossing(handle, xing_defaults(640 + hm_gen_random(400)));
    end
    sb.drain();
    sb.check_reject_counters();
  endtask

  // Full load: 512 hits on every bus at full rate, minimum spacing
  task automatic test_full_load();
    int crossings;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 4;
    bring_up();
    for (int index = 0; index < crossings; index++) begin
      int handle;
      handle = gen_crossing(60, 20, 20, 6, 0, 512, 512);
      $display("tb: full-load crossing %0d with %0d words", index, hm_xing_total(handle));
      hits.run_crossing(handle, xing_defaults(640));
    end
    sb.drain();
    sb.check_reject_counters();
    $display("tb: %0d of %0d full-load frames had their correlation aborted", hm_aborted_frames(),
             hm_frames_checked());
    check_latency(700);
  endtask

  // Latency with up to 512 passing stubs, idle close after a few cycles
  task automatic test_latency();
    bring_up();
    i2c.reg_write(RegIdleClose, 8);

    // Two pairs per column in regions 0 to 3, each bottom with a second top that the table rejects
    $display("tb: 504 passing stubs in one region half, each with a rejected second candidate");
    i2c.reg_write(RegBendWindow, 1);
    for (int index = 0; index < 2; index++) begin
      int handle;
      handle = hm_xing_new();
      hm_gen_clear();
      for (int col = 2; col < 254; col++) begin
        for (int pair = 0; pair < 2; pair++) begin
          int row;
          row = (col * 7 + index * 3) % 120 + 128 * pair;
          hm_gen_pixel(0, col, row, 20, 6);
          hm_gen_pixel(1, col, row, 20, 6);
          hm_gen_pixel(1, col, row + 2, 23, 6);
        end
      end
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 400));
      hits.run_crossing(handle, xing_defaults(640));
    end
    i2c.reg_write(RegBendWindow, 8);

    for (int index = 0; index < 3; index++) begin
      int handle;
      handle = gen_crossing(400, 30, 30, 5, 200, 0, 400);
      hits.run_crossing(handle, xing_defaults(640));
    end
    sb.drain();
    check_latency(700);
  endtask

  // Swap requested mid-crossing takes effect at the next start
  task automatic test_swap_mid();
    int handle;
    xing_opts_t opts;
    logic [7:0] swap_command[$];

    bring_up();
    $display("tb: load a narrower table into the shadow bank");
    load_table(0);
    run_random(1);
    handle = gen_crossing(80, 10, 10, 2, 50);
    opts = xing_defaults(640);
    opts.swap_at = 100;
    opts.swap2_at = 300;
    hits.run_crossing(handle, opts);
    run_random(2);
    sb.drain();
    i2c.reg_check(RegStatus, 3, "STATUS after swap");
    i2c.reg_check_model(RegCntSwapIgnored, "CNT_SWAP_IGNORED");

    $display("tb: a shadow write while a swap is pending is refused");
    swap_command = {fcmd_word(FcmdSwap, 0)};
    fcmd.send(swap_command, 1'b0);
    hm_swap_request(1);
    i2c.reg_check(RegStatus, 3 | (1 << StatusSwapPending), "STATUS with a swap pending");
    begin
      int words[$];
      bit acked;
      words = {5, 'h1111, 'h2222, 'h3333, 'h4444};
      i2c.write(RegTableAddr, words, acked);
    end
    i2c.reg_check(RegStatus, 3 | (1 << StatusSwapPending) | (1 << StatusShadowRefused),
              "STATUS after a refused write");
    i2c.reg_check_model(RegCntShadowRefused, "CNT_SHADOW_REFUSED");
    i2c.reg_write(RegStatus, 1 << StatusShadowRefused);
    run_random(3);
    sb.drain();
    i2c.reg_check(RegStatus, 3 | (1 << StatusBankSelect), "STATUS after the second swap");
  endtask

  // Reset alone in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_mid();
    int handle;
    xing_opts_t opts;

    bring_up();
    run_random(2);
    sb.drain();
    handle = gen_crossing(60, 10, 10, 3, 100, 0, 258);
    opts = xing_defaults(640);
    opts.model = 1'b0;
    fork
      hits.run_crossing(handle, opts);
      begin
        repeat (250) @(posedge clk);
        #(2.1ns) rst_n = 1'b0;
        $display("tb: reset asserted at cycle %0d in mid-crossing", cycle);
        model_running = 1'b0;
        hm_model_reset(int'(TimeWalkEnable));
        repeat (12) @(posedge clk);
        #(3.3ns) rst_n = 1'b1;
        @(posedge clk);
        reset_release_cycle = cycle;
        i2c.start_now = 1'b1;
        i2c.reg_check(RegChipId, 'h4842, "CHIP_ID in the first cycle after reset");
      end
    join
    hm_xing_discard(handle, 0);
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    i2c.reg_check(RegStatus, 1, "STATUS after the mid-traffic reset");
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
    load_table(table_bends);
    set_control(1'b0, 1'b0, 1'b1);
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    run_random(3);
    sb.drain();
    sb.check_reject_counters();
  endtask

  // Upsets in triplicated registers under traffic
  task automatic test_seu();
    int flips;
    int done;
    int seu_count;

    if (!$value$plusargs("seu_count=%d", flips)) flips = 300;
    bring_up();
    $display("tb: %0d triplicated registers registered for injection", seu_registered);
    if (seu_registered == 0) fail("no injector registered");
    done = 0;
    fork
      begin
        while (!done) begin
          int handle;
          handle = gen_crossing(60, 15, 15, 4, 120);
          hits.run_crossing(handle, xing_defaults(640 + hm_gen_random(100)));
        end
      end
      begin
        for (int index = 0; index < flips && seu_registered > 0; index++) begin
          int seen_before;
          repeat (random_range(StreamUpset, 12, 3)) @(posedge clk);
          seen_before = seu_done;
          seu_target = int'(random_range(StreamUpset, seu_registered - 1));
          seu_copy = int'(random_range(StreamUpset, 2));
          seu_bit = int'(random_range(StreamUpset, 1023));
          ->seu_fire;
          while (seu_done == seen_before) @(posedge clk);
          if (index % 1000 == 999) $display("tb: %0d upsets injected, last %s", index + 1, seu_last_path);
        end
        $display("tb: %0d upsets injected, last %s", flips, seu_last_path);
        done = 1;
      end
    join
    sb.drain();
    i2c.reg_read(RegCntSeu, seu_count);
    $display("tb: CNT_SEU = %0d after %0d upsets", seu_count, flips);
    if (seu_count == 0 && flips > 0) fail("CNT_SEU did not count any upset");
    sb.check_reject_counters();
  endtask

  // Double and single errors planted in the acceptance table
  task automatic test_table_double();
    int value;
    int single_count;

    bring_up();
    i2c.reg_write(RegDefaultDecision, 'hD);
    run_random(1);
    sb.drain();

    $display("tb: plant a double error in word 4 of every table macro");
    ram_target_width = 72;
    ram_target_depth = 256;
    ram_target_word = 4;
    ram_target_mask = (128'd1 << 3) | (128'd1 << 40);
    ram_applied = 0;
    ->ram_fire;
    repeat (3) @(posedge clk);
    $display("tb: %0d table RAMs of %0d RAMs changed", ram_applied, ram_registered);
    if (ram_applied == 0) fail("no RAM of 256 x 72 found for the acceptance table");
    for (int region = 0; region < 8; region++) begin
      hm_table_set_double(0, (region << 8) | 4, 1);
      hm_table_set_double(1, (region << 8) | 4, 1);
    end

    $display("tb: plant a single error in word 20 of every table macro");
    ram_target_word = 20;
    ram_target_mask = 128'd1 << 17;
    ->ram_fire;
    repeat (3) @(posedge clk);

    for (int index = 0; index < 4; index++) begin
      int handle;
      handle = gen_crossing(200, 10, 10, 2, 50);
      hits.run_crossing(handle, xing_defaults(640));
    end
    sb.drain();
    i2c.reg_check_model(RegCntTableDouble, "CNT_TABLE_DOUBLE");
    i2c.reg_read(RegCntTableSingle, single_count);
    i2c.reg_read(RegCntTableSingle + 2, value);
    $display("tb: CNT_TABLE_SINGLE = %0d, CNT_SCRUB_SINGLE = %0d", single_count, value);
    if (single_count + value == 0) fail("the planted single error was neither corrected at lookup nor scrubbed");
  endtask

  // A bottom cluster at columns 176 and 177 closed by the last hit of its bus at column 189.
  // The first crossing is the generator's crossing on which the design first lost this stub.
  task automatic test_close_order();
    int handle;

    bring_up();
    hm_gen_seed(-239295360);
    handle = gen_crossing(60, 20, 20, 6, 150);
    hits.run_crossing(handle, xing_defaults(960));
    handle = hm_xing_new();
    push_hit(handle, 0, 10, 176, 85, 11, 13);
    push_hit(handle, 0, 11, 177, 85, 12, 5);
    push_hit(handle, 0, 12, 189, 19, 25, 22);
    push_hit(handle, 1, 10, 177, 85, 11, 14);
    push_hit(handle, 1, 11, 178, 85, 12, 29);
    hits.run_crossing(handle, xing_defaults(640));
    sb.drain();
  endtask

  `include "tb_tests_corr.svh"
  `include "tb_tests_automask.svh"
  `include "tb_tests_spy.svh"
  `include "tb_tests_checks.svh"
  `include "tb_tests_config.svh"
  `include "tb_tests_upsets.svh"
  `include "tb_tests_body_queue.svh"
  `include "tb_tests_corners.svh"
  `include "tb_tests_cluster.svh"
  `include "tb_tests_edge.svh"
  `include "tb_tests_offsets.svh"
  `include "tb_tests_latency.svh"
  `include "tb_tests_registers.svh"
  `include "tb_tests_timing.svh"
  `include "tb_tests_trigger.svh"
  `include "tb_tests_slots.svh"
  `include "tb_tests_slot_cut.svh"
  `include "tb_tests_slot_deadline.svh"
  `include "tb_tests_row_tolerance.svh"

  task automatic run_test(input string name);
    case (name)
      "startup": test_startup();
      "rejects": test_rejects();
      "hit_cap_limits": test_hit_cap_limits();
      "duplicate": test_duplicate();
      "mask_traffic": test_mask_traffic();
      "window": test_window();
      "resync_hot": test_resync_hot();
      "id_mismatch": test_id_mismatch();
      "fcmd_invalid": test_fcmd_invalid();
      "watchdog": test_watchdog();
      "watchdog_edge": test_watchdog_edge();
      "calibration_inserted_start": test_calibration_inserted_start();
      "resync_silence": test_resync_silence();
      "config_change": test_config_change();
      "random": test_random();
      "full_load": test_full_load();
      "latency": test_latency();
      "swap_mid": test_swap_mid();
      "reset_mid": test_reset_mid();
      "seu": test_seu();
      "table_double": test_table_double();
      "close_order": test_close_order();
      default: begin
        bit found;
        run_error_test(name, found);
        if (!found) run_test_corr(name, found);
        if (!found) run_spy_test(name, found);
        if (!found) run_checks_test(name, found);
        if (!found) run_config_test(name, found);
        if (!found) run_upset_test(name, found);
        if (!found) run_body_queue_test(name, found);
        if (!found) run_corner_test(name, found);
        if (!found) run_cluster_test(name, found);
        if (!found) run_edge_test(name, found);
        if (!found) run_offset_test(name, found);
        if (!found) run_latency_test(name, found);
        if (!found) run_register_test(name, found);
        if (!found) run_timing_test(name, found);
        if (!found) run_trigger_test(name, found);
        if (!found) run_slot_test(name, found);
        if (!found) run_slot_cut_test(name, found);
        if (!found) run_slot_deadline_test(name, found);
        if (!found) run_row_tolerance_test(name, found);
        // The last group fails on a name that no group knows
        if (!found) run_automask_test(name);
      end
    endcase
  endtask
