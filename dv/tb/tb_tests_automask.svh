// Auto-mask test cases, included in module tb

  import "DPI-C" function void hm_am_now(input longint cycle);
  import "DPI-C" function int hm_am_pixel_state(input int layer, input int col, input int row);
  import "DPI-C" function int hm_am_used(input int layer);
  import "DPI-C" function int hm_am_candidates(input int layer);
  import "DPI-C" function int hm_am_clear_pending();
  import "DPI-C" function int hm_am_clear_undecided();
  import "DPI-C" function void hm_gen_fill_bus(input int layer, input int bus, input int count);

  localparam int AutomaskEnable = 1;
  localparam int AutomaskClear = 2;

  // Give the model the cycle of every register write
  always @(negedge clk) hm_am_now(cycle);

  // Pixels that fire on a schedule: from crossing first to last, in the crossings whose bit is set
  // in a pattern that repeats every length crossings
  typedef struct {
    int layer;
    int col;
    int row;
    int first;
    int last;
    int pattern;
    int length;
  } hot_pixel_t;

  hot_pixel_t hot_pixels[$];
  int         busy_layer[$];
  int         busy_bus[$];
  int         busy_hits[$];
  int         am_crossing = 0;

  localparam int Forever = 1 << 30;

  function automatic void hot_add(input int layer, input int col, input int row, input int first = 0,
                                  input int last = Forever, input int pattern = 1,
                                  input int length = 1);
    hot_pixel_t pixel;
    pixel.layer = layer;
    pixel.col = col;
    pixel.row = row;
    pixel.first = first;
    pixel.last = last;
    pixel.pattern = pattern;
    pixel.length = length;
    hot_pixels.push_back(pixel);
  endfunction

  function automatic void busy_add(input int layer, input int bus, input int hits);
    busy_layer.push_back(layer);
    busy_bus.push_back(bus);
    busy_hits.push_back(hits);
  endfunction

  function automatic bit hot_fires(input hot_pixel_t pixel, input int crossing);
    return crossing >= pixel.first && crossing <= pixel.last &&
           pixel.pattern[(crossing - pixel.first) % pixel.length];
  endfunction

  // One crossing: the scheduled hot pixels, the busy buses, then the generator's background
  function automatic int am_gen_crossing(input int signals, input int noise, input int spread = 450);
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    foreach (hot_pixels[index]) begin
      if (hot_fires(hot_pixels[index], am_crossing)) begin
        hm_gen_pixel(hot_pixels[index].layer, hot_pixels[index].col, hot_pixels[index].row,
                     8 + hm_gen_random(90), 1 + hm_gen_random(31));
      end
    end
    foreach (busy_bus[index]) hm_gen_fill_bus(busy_layer[index], busy_bus[index], busy_hits[index]);
    void'(gen_keep(handle, signals, signals / 4, signals / 4, 1, noise, 0, spread));
    return handle;
  endfunction

  task automatic am_run(input int crossings, input int signals = 20, input int noise = 40,
                        input int spacing = 640);
    for (int index = 0; index < crossings; index++) begin
      int handle;
      handle = am_gen_crossing(signals, noise);
      hits.run_crossing(handle, xing_defaults(spacing));
      am_crossing++;
    end
  endtask

  task automatic automask_setup(input bit enable, input int n, input int t);
    burst_write(RegAutomaskN, '{n, t});
    i2c.reg_write(RegAutomaskControl, enable ? AutomaskEnable : 0);
  endtask

  // Read a run of registers in one transfer and compare each with the model
  task automatic am_check_run(input int addr, input int count, input string name);
    int words[$];
    bit acked;
    int mismatches;
    i2c.read(addr, count, words, acked);
    if (!acked) fail($sformatf("I2C read of %s not acknowledged", name));
    mismatches = 0;
    foreach (words[index]) begin
      int expected;
      expected = hm_reg_expect(addr + index);
      if (expected < 0) begin
        fail($sformatf("model has no value for 0x%04h", addr + index));
      end else if (words[index] != expected) begin
        mismatches++;
        fail($sformatf("%s: 0x%04h reads 0x%04h, expected 0x%04h", name, addr + index,
                       words[index], expected));
      end
    end
    $display("tb: %s: %0d registers from 0x%04h read, %0d differ", name, words.size(), addr,
             mismatches);
  endtask

  task automatic am_check_summary();
    am_check_run(RegAutomaskControl, 8, "auto-mask control, status and counts");
    am_check_run(RegCntAutomask, 6, "auto-mask counters");
    if (hm_am_clear_undecided() > 0) fail("a crossing started where the clear may or may not apply");
  endtask

  task automatic am_check_lane(input int layer, input int bus);
    am_check_run(RegAutomaskEntry0 + layer * 64 + bus * 8, 8,
                 $sformatf("auto-mask entries of layer %0d bus %0d", layer, bus));
  endtask

  task automatic am_check_all_entries();
    am_check_run(RegAutomaskEntry0, 128, "auto-mask entries of both layers");
  endtask

  function automatic bit text_contains(input string text, input string part);
    for (int index = 0; index + part.len() <= text.len(); index++) begin
      if (text.substr(index, index + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int am_pixel_state(input hot_pixel_t pixel);
    return hm_am_pixel_state(pixel.layer, pixel.col, pixel.row);
  endfunction

  // A hot pixel on a bus with 200 other hits per crossing and one on a quiet bus
  task automatic test_automask_hot_busy();
    int n;
    int t;
    int busy_masked_at;
    int quiet_masked_at;
    int limit;

    n = 16;
    t = 8;
    limit = 100;
    bring_up();
    automask_setup(1'b1, n, t);
    hot_add(0, 3 * 64 + 60, 100);
    hot_add(1, 5 * 64 + 20, 30);
    busy_add(0, 3, 201);
    busy_masked_at = -1;
    quiet_masked_at = -1;
    while (am_crossing < limit && (busy_masked_at < 0 || am_crossing < busy_masked_at + 2)) begin
      am_run(1);
      if (quiet_masked_at < 0 && am_pixel_state(hot_pixels[1]) == 2) begin
        quiet_masked_at = am_crossing;
        $display("tb: quiet-bus pixel masked from crossing %0d", quiet_masked_at);
      end
      if (busy_masked_at < 0 && am_pixel_state(hot_pixels[0]) == 2) begin
        busy_masked_at = am_crossing;
        $display("tb: busy-bus pixel masked from crossing %0d", busy_masked_at);
      end
      if (am_crossing % 10 == 0) begin
        $display("tb: %0d crossings, %0d candidates in layer 0", am_crossing, hm_am_candidates(0));
      end
    end
    if (quiet_masked_at < 0 || quiet_masked_at > t + 1) begin
      fail($sformatf("quiet-bus pixel masked from crossing %0d, expected by %0d", quiet_masked_at,
                     t + 1));
    end
    if (busy_masked_at < 0) fail($sformatf("busy-bus pixel not masked within %0d crossings", limit));
    sb.drain();
    am_check_summary();
    am_check_lane(0, 3);
    am_check_lane(1, 5);
    sb.check_reject_counters();
  endtask

  // Hot pixels on every bus of both layers over the generator's background
  task automatic test_automask_noisy();
    int n;
    int t;

    n = 8;
    t = 4;
    bring_up();
    automask_setup(1'b1, n, t);
    for (int layer = 0; layer < 2; layer++) begin
      for (int bus = 0; bus < 8; bus++) begin
        hot_add(layer, bus * 64 + 5 + 7 * bus, 20 + 30 * layer + bus);
        hot_add(layer, bus * 64 + 40 + layer, 200 - bus, 1, Forever, 'b011, 3);
      end
    end
    // Eleven pixels on one lane qualify against eight entries
    for (int index = 0; index < 9; index++) hot_add(0, 2 * 64 + 10 + 5 * index, 128 + index);
    // Candidates that go quiet: after two hits, after one hit, and one that runs out of slack
    hot_add(1, 6 * 64 + 50, 77, 0, 1);
    hot_add(1, 4 * 64 + 51, 78, 0, 0);
    hot_add(0, 7 * 64 + 52, 79, 0, 7, 'b0001_0011, 8);
    busy_add(1, 1, 120);

    am_run(3, 30, 150);
    sb.drain();
    $display("tb: %0d and %0d candidates in use after 3 crossings", hm_am_candidates(0),
             hm_am_candidates(1));
    am_check_summary();
    am_check_lane(1, 6);
    am_run(5, 30, 150);
    sb.drain();
    am_check_summary();
    am_check_lane(0, 2);
    am_run(6, 30, 150);
    sb.drain();
    $display("tb: %0d and %0d entries in use, %0d and %0d qualified against a full lane", hm_am_used(0),
             hm_am_used(1), hm_reg_expect(RegCntAutomask), hm_reg_expect(RegCntAutomask + 1));
    if (hm_reg_expect(RegCntAutomask) == 0) fail("no pixel qualified against the full lane");
    am_check_summary();
    am_check_all_entries();
    sb.check_reject_counters();
  endtask

  // Clear, and changes of N, T and enable while crossings run
  task automatic test_automask_config();
    int done;
    int status;

    bring_up();
    automask_setup(1'b1, 6, 3);
    for (int bus = 0; bus < 8; bus++) begin
      hot_add(bus % 2, bus * 64 + 3 + 6 * bus, 11 * bus);
      hot_add(1 - bus % 2, bus * 64 + 60 - bus, 250 - bus, 0, Forever, 'b011, 3);
    end
    busy_add(0, 6, 200);
    am_run(5);
    done = 0;
    fork
      begin
        while (!done) am_run(1);
      end
      begin
        // A one-word write started at a crossing start lands about 1,100 cycles later, in the next window
        @(hits.xing_started);
        $display("tb: N and T changed during a window");
        burst_write(RegAutomaskN, '{10, 5});
        repeat (3) @(hits.xing_started);
        $display("tb: clear during a window");
        i2c.reg_write(RegAutomaskControl, AutomaskEnable | AutomaskClear);
        repeat (3000) @(posedge clk);
        $display("tb: disabled for a while, then T of 0 and N of 0");
        i2c.reg_write(RegAutomaskControl, 0);
        repeat (2500) @(posedge clk);
        burst_write(RegAutomaskN, '{0, 0});
        i2c.reg_write(RegAutomaskControl, AutomaskEnable);
        repeat (2500) @(posedge clk);
        $display("tb: T larger than N");
        burst_write(RegAutomaskN, '{4, 9});
        repeat (2500) @(posedge clk);
        done = 1;
      end
    join
    sb.drain();
    am_check_summary();
    am_check_all_entries();

    $display("tb: clear while no window is open");
    i2c.reg_write(RegAutomaskControl, AutomaskEnable | AutomaskClear);
    for (int poll = 0; poll < 20; poll++) begin
      i2c.reg_read(RegAutomaskStatus, status);
      if (status == 0) break;
    end
    if (status != 0) fail("AUTOMASK_STATUS.clear_pending stays set with no window open");
    am_check_summary();
    burst_write(RegAutomaskN, '{6, 3});
    am_run(6);
    sb.drain();
    am_check_summary();
    am_check_all_entries();
  endtask

  // Reset in mid-traffic with entries in use, a read in the first cycle after release
  task automatic test_automask_reset_mid();
    int handle;
    xing_opts_t opts;

    bring_up();
    automask_setup(1'b1, 4, 2);
    for (int bus = 0; bus < 8; bus++) hot_add(bus % 2, bus * 64 + 9 * bus, 3 * bus + 1);
    am_run(4);
    sb.drain();
    am_check_summary();
    // The last hits arrive during reset, so none is counted out of window after it
    handle = am_gen_crossing(20, 40, 258);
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
        i2c.reg_check(RegAutomaskN, 1000, "AUTOMASK_N in the first cycle after reset");
      end
    join
    hm_xing_discard(handle, 0);
    am_check_summary();
    am_check_all_entries();
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    load_table(table_bends);
    set_control(1'b0, 1'b0, 1'b1);
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    $display("tb: traffic with the auto-mask still disabled after reset");
    am_run(2);
    automask_setup(1'b1, 4, 2);
    am_run(4);
    sb.drain();
    am_check_summary();
    am_check_all_entries();
    sb.check_reject_counters();
  endtask

  // Append a word to a lane one cycle after its last word
  function automatic void am_push_after(input int handle, input int layer, input int bus,
                                        input int unsigned word);
    int lane;
    int count;
    lane = layer * BusesPerLayer + bus;
    count = hm_xing_lane_count(handle, lane);
    hm_xing_push(handle, lane, count > 0 ? hm_xing_lane_offset(handle, lane, count - 1) + 1 : 0, word);
  endfunction

  // Only hits that the intake accepts and the programmed mask passes reach the auto-mask
  task automatic test_automask_intake();
    hot_pixel_t programmed;
    hot_pixel_t duplicated;
    hot_pixel_t capped;
    hot_pixel_t parity;
    hot_pixel_t out_of_order;

    bring_up(1'b0);
    programmed = '{0, 64 + 10, 37, 0, Forever, 1, 1};
    duplicated = '{1, 2 * 64 + 63, 255, 0, Forever, 1, 1};
    capped = '{0, 3 * 64 + 63, 255, 0, Forever, 1, 1};
    parity = '{1, 6 * 64 + 63, 250, 0, Forever, 1, 1};
    out_of_order = '{0, 5 * 64, 0, 0, Forever, 1, 1};
    mask_write(0, 1, (10 << 4) | (37 >> 4), 1 << (37 % 16));
    i2c.reg_write(RegHitCap, 20);
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    automask_setup(1'b1, 4, 2);
    hot_pixels.push_back(programmed);
    hot_pixels.push_back(duplicated);
    hot_pixels.push_back(capped);
    busy_add(0, 3, 100);
    busy_add(0, 5, 10);
    for (int index = 0; index < 6; index++) begin
      int handle;
      handle = am_gen_crossing(6, 10);
      am_push_after(handle, 1, 2, hm_hit_word(duplicated.col, duplicated.row, 7, 3));
      am_push_after(handle, 1, 6, hm_hit_word(parity.col, parity.row, 30, 4) ^ 32'h0000_0100);
      am_push_after(handle, 0, 5, hm_hit_word(out_of_order.col, out_of_order.row, 30, 4));
      hits.run_crossing(handle, xing_defaults(640));
      am_crossing++;
    end
    sb.drain();
    if (am_pixel_state(duplicated) != 2) fail("model did not mask the duplicated pixel");
    if (am_pixel_state(programmed) + am_pixel_state(capped) + am_pixel_state(parity) +
        am_pixel_state(out_of_order) != 0) begin
      fail("model entered a pixel whose hits never reached the auto-mask");
    end
    am_check_summary();
    am_check_lane(0, 1);
    am_check_lane(1, 2);
    am_check_lane(0, 3);
    am_check_lane(0, 5);
    am_check_lane(1, 6);
    sb.check_reject_counters();
  endtask

  // Short hot-pixel run for the build without options
  task automatic test_automask_reduced();
    bring_up();
    automask_setup(1'b1, 4, 2);
    hot_add(0, 64, 0);
    hot_add(1, 7 * 64 + 63, 255);
    hot_add(1, 300, 128, 0, Forever, 'b011, 3);
    hot_add(0, 5 * 64 + 2, 40);
    busy_add(0, 5, 200);
    am_run(8);
    sb.drain();
    am_check_summary();
    am_check_lane(0, 1);
    am_check_lane(0, 5);
    am_check_lane(1, 4);
    am_check_lane(1, 7);
  endtask

  // Upsets in triplicated registers while the auto-mask is busy
  task automatic test_automask_seu();
    int flips;
    int done;
    int seu_count;
    int automask_flips;

    if (!$value$plusargs("seu_count=%d", flips)) flips = 300;
    automask_flips = 0;
    bring_up();
    automask_setup(1'b1, 6, 3);
    for (int layer = 0; layer < 2; layer++) begin
      for (int bus = 0; bus < 8; bus++) begin
        hot_add(layer, bus * 64 + 8 * layer + bus, 40 + bus);
        hot_add(layer, bus * 64 + 33, 90 + layer, 0, Forever, 'b011, 3);
        hot_add(layer, bus * 64 + 50, 10 * bus, 2 * bus, 2 * bus + 1);
      end
    end
    busy_add(0, 4, 200);
    $display("tb: %0d triplicated registers registered for injection", seu_registered);
    if (seu_registered == 0) fail("no injector registered");
    done = 0;
    fork
      begin
        while (!done) am_run(1, 40, 100, 640 + hm_gen_random(100));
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
          if (text_contains(seu_last_path, "automask")) automask_flips++;
        end
        $display("tb: %0d upsets injected, %0d of them in the auto-mask", flips, automask_flips);
        done = 1;
      end
    join
    sb.drain();
    i2c.reg_read(RegCntSeu, seu_count);
    $display("tb: CNT_SEU = %0d after %0d upsets, %0d crossings", seu_count, flips, am_crossing);
    if (seu_count == 0 && flips > 0) fail("CNT_SEU did not count any upset");
    am_check_summary();
    am_check_all_entries();
  endtask

  // Auto-mask clear whose outcome is free

  localparam int AutomaskProbeCol0 = 90;
  localparam int AutomaskProbeCol1 = 333;

  // One hit on a layer 0 pixel and one on a layer 1 pixel, neither of them an entry
  function automatic int automask_probe_crossing();
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    hm_gen_pixel(0, AutomaskProbeCol0, 50, 30, 6);
    hm_gen_pixel(1, AutomaskProbeCol1, 60, 30, 6);
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 100));
    return handle;
  endfunction

  // A clear written 0 to 7 cycles before a crossing start may apply before or after that crossing.
  // Before it, the probe pixels take a candidate slot each; after it, the clear frees them again.
  // The first trial starts the probe crossing once the model has taken the write, which fixes the
  // write's lead, and the others aim at the distances from 2 to 7 cycles. The model takes a crossing's
  // settings two cycles before its start, so it cannot place a write in those two cycles.
  task automatic test_automask_clear_free();
    int     seen_before;
    int     seen_after;
    int     trials;
    int     targets[6] = '{3, 1, 2, 4, 5, 6};
    longint write_lead;

    if (!$value$plusargs("trials=%d", trials)) trials = 6;
    bring_up();
    automask_setup(1'b1, 2, 2);
    hot_add(0, 70, 40);
    hot_add(1, 300, 100);
    seen_before = 0;
    seen_after = 0;
    write_lead = -1;

    for (int trial = 0; trial < trials; trial++) begin
      int     words[$];
      bit     acked;
      int     undecided;
      int     handle;
      longint write_begin;
      longint written;

      // Two crossings make the hot pixels entries
      am_run(2, 10, 20);
      sb.drain();
      am_check_run(RegAutomaskUsed0, 2, "entries before the clear");

      handle = automask_probe_crossing();
      undecided = hm_am_clear_undecided();
      write_begin = cycle;
      written = -1;
      fork
        i2c.reg_write(RegAutomaskControl, AutomaskEnable | AutomaskClear);
        begin
          while (hm_am_clear_pending() == 0) @(posedge clk);
          written = cycle;
        end
        begin
          if (write_lead < 0) wait (written >= 0);
          else repeat (write_lead + targets[trial % 6] - 3) @(posedge clk);
          hits.run_crossing(handle, xing_defaults(640));
        end
      join
      if (write_lead < 0) write_lead = written - write_begin;
      $display("tb: trial %0d: clear taken at cycle %0d, probe crossing started at cycle %0d", trial,
               written, last_start_cycle);
      if (hm_am_clear_undecided() != undecided + 1) begin
        fail($sformatf("trial %0d: the probe crossing did not start where the clear is free", trial));
      end
      sb.drain();

      // Both outcomes free every entry; only a clear applied first leaves the probes in their slots
      i2c.read(RegAutomaskUsed0, 4, words, acked);
      if (!acked || words.size() != 4) begin
        fail("auto-mask counts not read");
      end else begin
        $display("tb: trial %0d: AUTOMASK_USED %0d %0d, AUTOMASK_CANDIDATES %0d %0d", trial, words[0],
                 words[1], words[2], words[3]);
        if (words[0] == 0 && words[1] == 0 && words[2] == 1 && words[3] == 1) begin
          $display("tb: trial %0d: the clear applied before the probe crossing", trial);
          seen_before++;
        end else if (words[0] == 0 && words[1] == 0 && words[2] == 0 && words[3] == 0) begin
          $display("tb: trial %0d: the clear applied after the probe crossing", trial);
          seen_after++;
        end else begin
          fail($sformatf("trial %0d: auto-mask counts fit neither allowed outcome of the clear", trial));
        end
      end

      // A second clear while idle brings the model and the design to the same state
      i2c.reg_write(RegAutomaskControl, AutomaskEnable | AutomaskClear);
      hits.idle_cycles(200);
      am_check_run(RegAutomaskControl, 8, "auto-mask registers after the second clear");
    end
    $display("tb: %0d trials saw the clear before the probe crossing, %0d after it", seen_before, seen_after);

    // The hot pixels qualify again and every frame stays equal to the model's
    am_run(3, 10, 20);
    sb.drain();
    am_check_run(RegAutomaskControl, 8, "auto-mask registers at the end");
    am_check_run(RegCntAutomask, 6, "auto-mask counters");
    sb.check_reject_counters();
  endtask

  // Clear written in every cycle around a crossing start

  localparam int ClearSweepFirst = -4;
  localparam int ClearSweepLast = 56;
  // SCL rise of the last data bit of a one-word write
  localparam int WriteLastBitRise = 44;

  // Wait for the given number of SCL rises and return the cycle in which the design samples the last
  task automatic wait_scl_rises(input int count, output longint seen);
    int   rises;
    logic previous;
    rises = 0;
    previous = scl;
    while (rises < count) begin
      @(posedge clk);
      if (scl === 1'b1 && previous !== 1'b1) rises++;
      previous = scl;
    end
    seen = cycle;
  endtask

  // The probe crossing of each trial starts a given number of cycles after the design first samples SCL
  // high for the last data bit of the clear. The clear cannot be taken before that edge, so a start at or
  // before it must see the clear after the crossing. A start at least 8 cycles after the write as the model
  // takes it, at the end of the acknowledge, must see it before. Every start between them may see either,
  // because the cycle of the write within the word is not specified.
  task automatic test_automask_clear_sweep();
    int first;
    int last;
    int forced_after;
    int forced_before;
    int free_after;
    int free_before;
    int lowest_before;
    int highest_after;
    int model_lead;

    first = ClearSweepFirst;
    last = ClearSweepLast;
    if (2 * i2c.half + first - 3 < 0) fail($sformatf("offset %0d cannot be placed with SCL half period %0d", first,
                                                     i2c.half));
    bring_up();
    automask_setup(1'b1, 2, 2);
    hot_add(0, 70, 40);
    hot_add(1, 300, 100);
    forced_after = 0;
    forced_before = 0;
    free_after = 0;
    free_before = 0;
    lowest_before = 1 << 30;
    highest_after = -(1 << 30);
    model_lead = -1;

    for (int offset = first; offset <= last; offset++) begin
      int     words[$];
      bit     acked;
      int     undecided;
      int     handle;
      int     seen_offset;
      bit     model_applied;
      bit     model_free;
      bit     cleared_before;
      longint before_last_rise;
      longint last_rise;
      longint written;

      // Two crossings make the hot pixels entries
      am_run(2, 10, 20);
      sb.drain();
      am_check_run(RegAutomaskUsed0, 2, "entries before the clear");

      // Start the probe crossing at the offset from the last data bit of the clear
      handle = automask_probe_crossing();
      undecided = hm_am_clear_undecided();
      written = -1;
      last_rise = -1;
      fork
        i2c.reg_write(RegAutomaskControl, AutomaskEnable | AutomaskClear);
        begin
          wait_scl_rises(WriteLastBitRise - 1, before_last_rise);
          fork
            begin
              repeat (2 * i2c.half + offset - 3) @(posedge clk);
              hits.run_crossing(handle, xing_defaults(640));
            end
            wait_scl_rises(1, last_rise);
          join
        end
        begin
          while (hm_am_clear_pending() == 0) @(posedge clk);
          written = cycle;
        end
      join
      seen_offset = int'(last_start_cycle - last_rise);
      model_applied = hm_am_clear_pending() == 0;
      model_free = hm_am_clear_undecided() != undecided;
      if (model_lead < 0) model_lead = int'(written - last_rise);
      if (seen_offset != offset) begin
        fail($sformatf("probe crossing started %0d cycles after the last data bit of the clear, aimed at %0d",
                       seen_offset, offset));
      end
      sb.drain();

      // Only a clear applied first leaves the probes in their candidate slots
      i2c.read(RegAutomaskUsed0, 4, words, acked);
      if (!acked || words.size() != 4) begin
        fail("auto-mask counts not read");
        continue;
      end
      if (words[0] == 0 && words[1] == 0 && words[2] == 1 && words[3] == 1) begin
        cleared_before = 1'b1;
      end else if (words[0] == 0 && words[1] == 0 && words[2] == 0 && words[3] == 0) begin
        cleared_before = 1'b0;
      end else begin
        fail($sformatf("offset %0d: AUTOMASK_USED %0d %0d, AUTOMASK_CANDIDATES %0d %0d fit neither outcome",
                       seen_offset, words[0], words[1], words[2], words[3]));
        continue;
      end
      $display("tb: offset %0d: clear applied %s the probe crossing (%s)", seen_offset,
               cleared_before ? "before" : "after",
               model_applied ? "must be before" : (seen_offset <= 0 ? "must be after" : "free"));

      // Check the outcome against the rule that holds at this offset
      if (model_applied) begin
        forced_before++;
        if (!cleared_before) begin
          fail($sformatf("offset %0d: the clear applied after a crossing %0d cycles after the model's write",
                         seen_offset, int'(last_start_cycle - written)));
        end
      end else if (seen_offset <= 0) begin
        forced_after++;
        if (cleared_before) begin
          fail($sformatf("offset %0d: the clear applied before a crossing that started before its last bit",
                         seen_offset));
        end
      end else if (cleared_before) begin
        free_before++;
      end else begin
        free_after++;
      end
      if (model_free && (model_applied || seen_offset <= 0)) begin
        fail($sformatf("offset %0d: the model leaves a start free that the sweep forces", seen_offset));
      end
      if (cleared_before && seen_offset < lowest_before) lowest_before = seen_offset;
      if (!cleared_before && seen_offset > highest_after) highest_after = seen_offset;

      // A second clear while idle brings the model and the design to the same state
      i2c.reg_write(RegAutomaskControl, AutomaskEnable | AutomaskClear);
      hits.idle_cycles(200);
      am_check_run(RegAutomaskUsed0, 4, "auto-mask counts after the second clear");
    end

    // Both outcomes must appear where the specification leaves the order free
    $display("tb: the model takes the clear %0d cycles after its last data bit", model_lead);
    $display("tb: %0d starts forced after, %0d forced before, %0d free seen after, %0d free seen before",
             forced_after, forced_before, free_after, free_before);
    $display("tb: lowest offset seen before %0d, highest seen after %0d", lowest_before, highest_after);
    if (free_after == 0) fail("no free start saw the clear after the probe crossing");
    if (free_before == 0) fail("no free start saw the clear before the probe crossing");
    if (forced_after == 0 || forced_before == 0) fail("the sweep did not reach both forced ends");

    // The hot pixels qualify again and every frame stays equal to the model's
    am_run(3, 10, 20);
    sb.drain();
    am_check_run(RegAutomaskControl, 8, "auto-mask registers at the end");
    am_check_run(RegCntAutomask, 6, "auto-mask counters");
    am_check_all_entries();
    sb.check_reject_counters();
  endtask

  // Clear held over a window that ends just before a crossing start

  localparam int AfterWindowGuard = 200;
  localparam int AfterWindowFirst = 12;
  localparam int AfterWindowLast = 28;
  localparam int AfterWindowClearAt = 60;
  localparam int WatchdogLimit = 960 + 16 + 1;

  // Only the exception to the 640-cycle spacing lets a start follow a window this closely: a real start
  // just after the guard interval of an inserted crossing. The clear is written inside the inserted
  // window, and the window length sets how many cycles after its last cycle the real start comes. A start
  // up to 16 cycles after it must see the clear after the crossing, one from 24 cycles on before it, and
  // one from 17 to 23 cycles may see either. A resync after each real crossing disarms the watchdog, so that
  // the register reads between trials need no crossings.
  task automatic test_automask_clear_after_window();
    int     forced_after;
    int     forced_before;
    int     free_after;
    int     free_before;
    int     lead;
    longint call;
    longint rise;
    logic [7:0] resync[$];

    resync = {fcmd_word(FcmdResync, 4'd0)};
    bring_up();
    automask_setup(1'b1, 2, 2);

    // Time a one-word write from its call to the last data bit
    call = cycle;
    fork
      i2c.reg_write(RegWdGuard, AfterWindowGuard);
      wait_scl_rises(WriteLastBitRise, rise);
    join
    lead = int'(rise - call);
    $display("tb: a one-word write reaches its last data bit %0d cycles after the call", lead);
    set_control(1'b1, 1'b1);
    forced_after = 0;
    forced_before = 0;
    free_after = 0;
    free_before = 0;

    for (int distance = AfterWindowFirst; distance <= AfterWindowLast; distance++) begin
      int     words[$];
      bit     acked;
      int     undecided;
      int     length;
      int     seen_distance;
      int     clear_offset;
      bit     model_applied;
      bit     model_free;
      bit     cleared_before;
      longint inserted;
      longint probe;
      longint clear_rise;

      // The real start comes one cycle after the guard interval
      length = AfterWindowGuard + 2 - distance;
      i2c.reg_write(RegWindowLength, length);
      undecided = hm_am_clear_undecided();
      clear_rise = -1;
      fork
        begin
          xing_opts_t opts;
          repeat (100) @(posedge clk);
          hits.run_crossing(hm_xing_new(), xing_defaults(WatchdogLimit));
          opts = xing_defaults(AfterWindowGuard + 1);
          opts.send_start = 1'b0;
          opts.inserted = 1'b1;
          hits.run_crossing(hm_xing_new(), opts);
          inserted = last_start_cycle;
          opts = xing_defaults(640);
          opts.follows = 1'b0;
          hits.run_crossing(automask_probe_crossing(), opts);
          probe = last_start_cycle;
          fcmd.send(resync, 1'b0);
          hm_fcmd_resync();
        end
        begin
          if (100 + 3 + WatchdogLimit + AfterWindowClearAt < lead) fail("the clear cannot be placed");
          repeat (100 + 3 + WatchdogLimit + AfterWindowClearAt - lead) @(posedge clk);
          fork
            i2c.reg_write(RegAutomaskControl, AutomaskEnable | AutomaskClear);
            wait_scl_rises(WriteLastBitRise, clear_rise);
          join
        end
      join
      seen_distance = int'(probe - (inserted + length - 1));
      clear_offset = int'(clear_rise - inserted);
      model_applied = hm_am_clear_pending() == 0;
      model_free = hm_am_clear_undecided() != undecided;
      if (probe != inserted + AfterWindowGuard + 1 || seen_distance != distance) begin
        fail($sformatf("real start %0d cycles after the inserted one and %0d after its window, aimed at %0d and %0d",
                       probe - inserted, seen_distance, AfterWindowGuard + 1, distance));
      end
      if (clear_offset < 48 || clear_offset + 48 > length) begin
        fail($sformatf("the last data bit of the clear came %0d cycles into a window of %0d", clear_offset,
                       length));
      end
      sb.drain();

      // Only a clear applied first leaves the probes in their candidate slots
      i2c.read(RegAutomaskUsed0, 4, words, acked);
      if (!acked || words.size() != 4) begin
        fail("auto-mask counts not read");
        continue;
      end
      if (words[0] == 0 && words[1] == 0 && words[2] == 1 && words[3] == 1) begin
        cleared_before = 1'b1;
      end else if (words[0] == 0 && words[1] == 0 && words[2] == 0 && words[3] == 0) begin
        cleared_before = 1'b0;
      end else begin
        fail($sformatf("distance %0d: AUTOMASK_USED %0d %0d, AUTOMASK_CANDIDATES %0d %0d fit neither outcome",
                       seen_distance, words[0], words[1], words[2], words[3]));
        continue;
      end
      $display("tb: start %0d cycles after the window: clear applied %s the crossing (%s)", seen_distance,
               cleared_before ? "before" : "after",
               seen_distance <= 16 ? "must be after" : (seen_distance >= 24 ? "must be before" : "free"));

      // Check the outcome against the rule, and the model's view of the start against the same rule
      if (seen_distance <= 16) begin
        forced_after++;
        if (cleared_before) fail($sformatf("distance %0d: the clear applied before the crossing", seen_distance));
      end else if (seen_distance >= 24) begin
        forced_before++;
        if (!cleared_before) fail($sformatf("distance %0d: the clear applied after the crossing", seen_distance));
      end else if (cleared_before) begin
        free_before++;
      end else begin
        free_after++;
      end
      if (model_applied != (seen_distance >= 24) || model_free != (seen_distance >= 17 && seen_distance <= 23)) begin
        fail($sformatf("distance %0d: the model applied the clear %0d and left it free %0d", seen_distance,
                       model_applied, model_free));
      end

      // A second clear while idle brings the model and the design to the same state
      i2c.reg_write(RegAutomaskControl, AutomaskEnable | AutomaskClear);
      hits.idle_cycles(200);
      am_check_run(RegAutomaskUsed0, 4, "auto-mask counts after the second clear");
    end
    $display("tb: %0d starts forced after, %0d forced before, %0d free seen after, %0d free seen before",
             forced_after, forced_before, free_after, free_before);

    // Frames and registers stay equal to the model's
    i2c.reg_write(RegWindowLength, 512);
    am_run(2, 10, 20);
    hits.idle_cycles(10);
    fcmd.send(resync, 1'b0);
    hm_fcmd_resync();
    sb.drain();
    am_check_run(RegAutomaskControl, 8, "auto-mask registers at the end");
    am_check_run(RegCntAutomask, 6, "auto-mask counters");
    i2c.reg_check_model(RegCntWatchdog, "CNT_WATCHDOG");
    sb.check_reject_counters();
  endtask

  // Hits that the intake holds from the first cycle of a window

  localparam int HeldCol = 5;
  localparam int HeldRow = 39;
  localparam int ReleaseCol = 9;
  localparam int ReleaseRow = 12;
  localparam int HeldToa = 20;
  localparam int HeldTot = 5;
  localparam int HeldN = 3;
  localparam int HeldT = 3;
  localparam int HeldLater = 10;
  localparam int HeldPeriod = 640;
  localparam int HeldClustered0 = 9;
  localparam int HeldMasked0 = 10;
  localparam int HeldClustered1 = 1;
  localparam int HeldMasked1 = 2;

  // Pixel A on every bus of one layer at one offset, and pixel B in the next cycle on buses 0 to
  // release_buses - 1, where B's arrival releases the held A
  function automatic void held_pixels(input int handle, input int layer, input int offset,
                                      input int release_buses);
    for (int bus = 0; bus < 8; bus++) begin
      push_hit(handle, layer, offset, 64 * bus + HeldCol, HeldRow, HeldToa, HeldTot);
      if (bus < release_buses) begin
        push_hit(handle, layer, offset + 1, 64 * bus + ReleaseCol, ReleaseRow, HeldToa, HeldTot);
      end
    end
  endfunction

  // Auto-mask counters of one layer against the model, once the model has been seen to count the
  // masked hits that the case is built for
  task automatic held_masked_counter(input int layer, input int built);
    int expected;
    expected = hm_reg_expect(RegCntAutomask + 4 + layer);
    $display("tb: CNT_AUTOMASK_MASKED%0d: model %0d, case built for %0d", layer, expected, built);
    if (expected != built) begin
      fail($sformatf("the model gives CNT_AUTOMASK_MASKED%0d %0d, the case is built for %0d", layer, expected,
                     built));
    end
    i2c.reg_check_model(RegCntAutomask + 4 + layer, $sformatf("CNT_AUTOMASK_MASKED%0d", layer));
  endtask

  // Crossing 0 is the first after reset and sends A in its first cycle, so A is held until B arrives
  // one cycle later on buses 0 to 3, and until the window ends on buses 4 to 7. A takes a slot in
  // crossing 0 with N and T of 3, fires in crossings 1 and 2 and is masked on all eight buses in
  // crossing 3.
  task automatic test_automask_held_first_hit();
    int handle;
    int first;

    bring_up(1'b0);
    automask_setup(1'b1, HeldN, HeldT);
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    trailers_keep(1'b1);

    first = hm_counter();
    handle = hm_xing_new();
    held_pixels(handle, 0, 0, 4);
    $display("tb: crossing %0d: A in the first cycle on every bus of layer 0, B in the second on buses 0 to 3", first);
    hits.run_crossing(handle, xing_defaults(HeldPeriod));
    for (int index = 1; index < 4; index++) begin
      handle = hm_xing_new();
      held_pixels(handle, 0, HeldLater, 0);
      $display("tb: crossing %0d: A alone %0d cycles after the start", first + index, HeldLater);
      hits.run_crossing(handle, xing_defaults(HeldPeriod));
    end
    sb.drain();

    trailer_expect_model(first + 3, '{HeldClustered0, HeldMasked0}, '{0, 8}, "A masked on every bus");
    trailers_keep(1'b0);
    held_masked_counter(0, 8);
    am_check_summary();
    am_check_lane(0, 0);
    am_check_lane(0, 4);
    sb.check_reject_counters();
  endtask

  // A real start one cycle after an inserted one, at a WD_GUARD of 0, opens crossing Y, whose first
  // cycle carries A on every bus of layer 0 with B one cycle later, so the release of A meets the end
  // of the inserted crossing. Layer 1 sends them five cycles later. The next three starts come in the
  // cycles of the watchdog's insertion, with A alone, and A is masked on all 16 buses in the last.
  task automatic test_automask_held_inserted_start();
    int handle;
    int held;
    int last;
    xing_opts_t opts;

    bring_up();
    automask_setup(1'b1, HeldN, HeldT);
    burst_write(RegWdPeriod, '{HeldPeriod, 0, 0});
    set_control(1'b1, 1'b1);
    trailers_keep(1'b1);

    $display("tb: crossing %0d: real start without hits", hm_counter());
    hits.run_crossing(hm_xing_new(), xing_defaults(HeldPeriod + 1));
    $display("tb: crossing %0d: inserted by the watchdog", hm_counter());
    opts = xing_defaults(1);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    hits.run_crossing(hm_xing_new(), opts);

    held = hm_counter();
    handle = hm_xing_new();
    held_pixels(handle, 0, 0, 8);
    held_pixels(handle, 1, 5, 8);
    $display("tb: crossing %0d: real start one cycle after the inserted one, A and B from its first cycle in layer 0 and five cycles later in layer 1",
             held);
    hits.run_crossing(handle, xing_defaults(HeldPeriod + 1));
    for (int index = 1; index < 4; index++) begin
      handle = hm_xing_new();
      held_pixels(handle, 0, HeldLater, 0);
      held_pixels(handle, 1, HeldLater, 0);
      $display("tb: crossing %0d: start in the insertion cycle, A alone %0d cycles after it", held + index,
               HeldLater);
      hits.run_crossing(handle, xing_defaults(HeldPeriod + 1));
    end
    last = held + 3;
    random_with_write(3, HeldPeriod + 1, RegControl, 1);
    sb.drain();

    trailer_expect_model(last, '{HeldClustered1, HeldMasked1, HeldClustered0, HeldMasked0}, '{0, 8, 0, 8},
                         "A masked on every bus");
    trailers_keep(1'b0);
    for (int layer = 0; layer < 2; layer++) held_masked_counter(layer, 8);
    am_check_summary();
    i2c.reg_check_model(RegCntWatchdog, "CNT_WATCHDOG");
    sb.check_reject_counters();
  endtask

  task automatic run_automask_test(input string name);
    case (name)
      "automask_hot_busy": test_automask_hot_busy();
      "automask_noisy": test_automask_noisy();
      "automask_config": test_automask_config();
      "automask_reset_mid": test_automask_reset_mid();
      "automask_reduced": test_automask_reduced();
      "automask_intake": test_automask_intake();
      "automask_seu": test_automask_seu();
      "automask_clear_free": test_automask_clear_free();
      "automask_clear_sweep": test_automask_clear_sweep();
      "automask_clear_after_window": test_automask_clear_after_window();
      "automask_held_first_hit": test_automask_held_first_hit();
      "automask_held_inserted_start": test_automask_held_inserted_start();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
