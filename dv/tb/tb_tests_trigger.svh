// Triggered readout test cases, included in module tb

  localparam int TriggerCounters = 9;
  localparam int WatchdogPeriod = 960 + 16;
  localparam int TriggerSlotWords = 512;

  // Trigger set-up and checks

  function automatic string trigger_outcome_name(input int outcome);
    case (outcome)
      0: return "held";
      1: return "refused off";
      2: return "refused gone";
      3: return "refused busy";
      4: return "ignored";
      5: return "invalid";
      default: return "unknown";
    endcase
  endfunction

  task automatic trigger_setup(input bit enable, input int latency);
    i2c.reg_write(RegTriggerControl, int'(enable));
    i2c.reg_write(RegTriggerLatency, latency);
    $display("tb: trigger %s, latency %0d", enable ? "enabled" : "disabled", latency);
  endtask

  // Compare the model's outcome of the oldest unchecked trigger with the one the case sets up
  task automatic trigger_expect(input int expected, input string label);
    int outcome;
    if (trigger_outcomes.size() == 0) begin
      fail($sformatf("%s: no trigger was sent", label));
      return;
    end
    outcome = trigger_outcomes.pop_front();
    if (outcome != expected) begin
      fail($sformatf("%s: the model resolved the trigger as %s, the case expects %s", label,
                     trigger_outcome_name(outcome), trigger_outcome_name(expected)));
    end else begin
      $display("tb: %s: %s", label, trigger_outcome_name(outcome));
    end
  endtask

  // Wait until no crossing is held and no trigger segment is on the output
  task automatic trigger_wait(input int max_cycles = 60000);
    int waited;
    waited = 0;
    while (hm_trig_outstanding() > 0 && waited < max_cycles) begin
      @(posedge clk);
      waited++;
      if (waited % 1000 == 0) kick();
    end
    if (hm_trig_outstanding() > 0) begin
      fail($sformatf("%0d triggered crossings still held after %0d cycles", hm_trig_held(), max_cycles));
    end
    repeat (20) @(posedge clk);
    kick();
  endtask

  // Wait for the stub frames and then for every held crossing
  task automatic trigger_drain(input int max_cycles = 60000);
    sb.drain();
    trigger_wait(max_cycles);
    $display("tb: trigger: %0d segments checked, %0d crossings served", hm_trig_segments_seen(),
             hm_trig_served_seen());
  endtask

  // Trigger registers and counters against the model, and the counters' balance as the design reads it
  task automatic trigger_check_registers();
    string names[TriggerCounters] = '{"RECEIVED", "SERVED", "REFUSED_OFF", "REFUSED_GONE", "REFUSED_BUSY",
                                      "DROPPED", "SEGMENTS", "SINGLE", "DOUBLE"};
    int    values[$];
    int    status;
    bit    acked;
    i2c.reg_check_model(RegTriggerControl, "TRIGGER_CONTROL");
    i2c.reg_check_model(RegTriggerLatency, "TRIGGER_LATENCY");
    i2c.reg_read(RegTriggerStatus, status);
    if (status != hm_reg_expect(RegTriggerStatus)) begin
      fail($sformatf("TRIGGER_STATUS reads 0x%04h, expected 0x%04h", status, hm_reg_expect(RegTriggerStatus)));
    end
    i2c.read(RegCntTrigReceived, TriggerCounters, values, acked);
    if (!acked || values.size() != TriggerCounters) begin
      fail("trigger counter read not acknowledged");
      return;
    end
    foreach (values[index]) begin
      int expected;
      expected = hm_reg_expect(RegCntTrigReceived + index);
      if (values[index] != expected) begin
        fail($sformatf("CNT_TRIG_%s reads %0d, expected %0d", names[index], values[index], expected));
      end
    end
    $display("tb: trigger counters: received %0d, served %0d, off %0d, gone %0d, busy %0d, dropped %0d, %0d segments, %0d single, %0d double",
             values[0], values[1], values[2], values[3], values[4], values[5], values[6], values[7], values[8]);
    if (TriggerEnable && status == 0 && values[0] != values[1] + values[2] + values[3] + values[4] + values[5]) begin
      fail($sformatf("CNT_TRIG_RECEIVED %0d is not served plus refused plus dropped, %0d", values[0],
                     values[1] + values[2] + values[3] + values[4] + values[5]));
    end
  endtask

  // Status and the counters that stay still while a crossing is sent: received, refusals and drops
  task automatic trigger_check_while_sending();
    string names[6] = '{"RECEIVED", "SERVED", "REFUSED_OFF", "REFUSED_GONE", "REFUSED_BUSY", "DROPPED"};
    int    values[$];
    bit    acked;
    i2c.reg_check_model(RegTriggerStatus, "TRIGGER_STATUS while a crossing is sent");
    i2c.read(RegCntTrigReceived, 6, values, acked);
    if (!acked || values.size() != 6) begin
      fail("trigger counter read not acknowledged");
      return;
    end
    foreach (values[index]) begin
      if (index != 1 && values[index] != hm_reg_expect(RegCntTrigReceived + index)) begin
        fail($sformatf("CNT_TRIG_%s reads %0d while a crossing is sent, expected %0d", names[index], values[index],
                       hm_reg_expect(RegCntTrigReceived + index)));
      end
    end
  endtask

  // Crossing builders

  // Random pixels on every bus, exactly the given number of words each
  function automatic int trigger_sized_crossing(input int words_per_bus, input int spread = 400);
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    void'(gen_keep(handle, 0, 0, 0, 0, 0, words_per_bus, spread > words_per_bus ? spread : words_per_bus));
    return handle;
  endfunction

  // A full-load crossing that also passes about 500 stubs: two in-time pairs per column in regions 0 to 3,
  // then every bus filled to 512 words with out-of-time blocks in the rows that the pairs leave free. Each
  // block is one wide cluster, so the stores never overflow and the stub frame stays full.
  function automatic int trigger_loaded_crossing(input int index);
    int handle;
    int words[NumLanes];
    int free_rows[$];
    handle = hm_xing_new();
    hm_gen_clear();
    foreach (words[lane]) words[lane] = 0;
    for (int col = 2; col < 254; col++) begin
      for (int pair = 0; pair < 2; pair++) begin
        int row;
        row = (col * 7 + index * 3) % 120 + 128 * pair;
        hm_gen_pixel(0, col, row, 20, 6);
        hm_gen_pixel(1, col, row, 20, 6);
        hm_gen_pixel(1, col, row + 2, 23, 6);
        words[col / 64]++;
        words[BusesPerLayer + col / 64] += 2;
      end
    end
    for (int row = 250; row < 256; row++) free_rows.push_back(row);
    for (int row = 122; row < 128; row++) free_rows.push_back(row);
    for (int lane = 0; lane < NumLanes; lane++) begin
      foreach (free_rows[position]) begin
        for (int col = 0; col < 64 && words[lane] < 512; col++) begin
          hm_gen_pixel(lane / BusesPerLayer, (lane % BusesPerLayer) * 64 + col, free_rows[position], 200, 5);
          words[lane]++;
        end
      end
    end
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 512));
    return handle;
  endfunction

  function automatic int trigger_light_crossing();
    return gen_crossing(40, 10, 10, 4, 100);
  endfunction

  // One crossing of the given handle and spacing with up to two triggers in it
  task automatic trigger_crossing(input int handle, input int cycles, input int trigger_at,
                                  input int trigger2_at = -1);
    xing_opts_t opts;
    opts = xing_defaults(cycles);
    opts.trigger_at = trigger_at;
    opts.trigger2_at = trigger2_at;
    hits.run_crossing(handle, opts);
  endtask

  // Random crossings at watchdog-safe spacing while a register is written
  task automatic trigger_write_in_traffic(input int crossings, input int addr, input int data);
    fork
      run_random(crossings, 960);
      begin
        repeat (40) @(posedge clk);
        i2c.reg_write(addr, data);
      end
    join
  endtask

  // Full load with 512-stub frames: a trigger for the previous crossing, segments counted per spacing
  task automatic test_trigger_full_load();
    int spacing;
    int crossings;
    int latency_before;
    int per_spacing[$];
    int total;
    int lowest;
    real mean;
    real specified;

    if (!$value$plusargs("spacing=%d", spacing)) spacing = 640;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 12;
    specified = spacing == 640 ? 2.0 : 14.0;
    bring_up();
    i2c.reg_write(RegIdleClose, 8);
    i2c.reg_write(RegBendWindow, 1);
    trigger_setup(1'b1, 1);

    $display("tb: %0d full-load crossings at %0d-cycle spacing, triggers in crossings 2 to 4 for the crossing before",
             crossings, spacing);
    for (int index = 0; index < crossings; index++) begin
      int handle;
      int segments_start;
      handle = trigger_loaded_crossing(index);
      if (index == 3) begin
        latency_before = hm_latency_max();
        hm_latency_clear();
      end
      segments_start = hm_trig_segments_seen();
      trigger_crossing(handle, spacing, index >= 2 && index <= 4 ? 20 : -1);
      if (index >= 3) per_spacing.push_back(hm_trig_segments_seen() - segments_start);
      if (index == 2) trigger_expect(0, "trigger under full load");
      if (index == 3) trigger_expect(0, "second trigger under full load, waiting");
      if (index == 4) trigger_expect(3, "third trigger under full load, beyond the sustained rate");
    end

    // Report the segments per spacing while the full load lasted
    total = 0;
    lowest = 1 << 30;
    foreach (per_spacing[index]) begin
      total += per_spacing[index];
      if (per_spacing[index] < lowest) lowest = per_spacing[index];
    end
    mean = real'(total) / real'(per_spacing.size());
    $display("tb: %0d-cycle spacing: %0d trigger segments in %0d full-load spacings, %.2f per spacing (fewest %0d), specified %.0f",
             spacing, total, per_spacing.size(), mean, lowest, specified);
    $display("tb: latency before the readout %0d cycles, during it %0d cycles", latency_before,
             hm_latency_max());
    if (real'(lowest) < specified) begin
      fail($sformatf("%0d trigger segments in a full-load spacing, under the specified %.0f", lowest, specified));
    end
    check_latency(700);
    if (latency_before > 700) fail($sformatf("latency %0d before the readout", latency_before));

    // Send the rest of the crossing on an idle link, every word still against the model
    trigger_drain(200000);
    trigger_check_registers();
    if (hm_trig_served_seen() != 2) fail($sformatf("%0d triggered crossings served, expected 2", hm_trig_served_seen()));
  endtask

  // Resync while one crossing is sent and another waits, then crossings that reuse the free slots
  task automatic test_trigger_resync_held();
    int handle;
    xing_opts_t opts;

    bring_up();
    trigger_setup(1'b1, 1);
    run_random(1);

    $display("tb: a full-load crossing, triggered, and a light one, triggered while the first is sent");
    handle = gen_crossing(60, 20, 20, 6, 0, 512, 512);
    hits.run_crossing(handle, xing_defaults(640));
    trigger_crossing(trigger_light_crossing(), 640, 20);
    trigger_expect(0, "full-load crossing held and sent");
    trigger_crossing(trigger_light_crossing(), 640, 20);
    trigger_expect(0, "second crossing held, waiting");

    $display("tb: resync at cycle 300 of the next crossing");
    handle = trigger_light_crossing();
    opts = xing_defaults(640);
    opts.resync_at = 300;
    hits.run_crossing(handle, opts);
    if (hm_trig_held() != 1) fail($sformatf("%0d crossings held after the resync, expected 1", hm_trig_held()));

    $display("tb: five crossings after the resync while the first crossing is still sent");
    trigger_crossing(trigger_light_crossing(), 640, 20);
    trigger_expect(2, "trigger for the crossing before the resync");
    trigger_crossing(trigger_light_crossing(), 640, 20);
    trigger_expect(0, "trigger for the first crossing after the resync");
    trigger_crossing(trigger_light_crossing(), 640, 20);
    trigger_expect(3, "trigger with two crossings held");
    run_random(2);
    if (!hm_trig_sending()) fail("the full-load crossing was sent before the last crossing, so the case is weak");
    $display("tb: %0d segments of the sending crossing left", hm_trig_sending_segments_left());
    trigger_drain(100000);
    trigger_check_registers();
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
  endtask

  // Triggers right after a crossing start for crossings whose window idle close, the window length and a
  // resync cut short
  task automatic test_trigger_window_cut();
    int handle;
    xing_opts_t opts;

    bring_up();
    trigger_setup(1'b1, 1);
    run_random(1);

    $display("tb: window closed by 8 idle cycles after cycle 80, words at 100 to 199 outside it");
    i2c.reg_write(RegIdleClose, 8);
    handle = hm_xing_new();
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int word = 0; word < 180; word++) begin
        int offset;
        offset = word < 80 ? word : word + 20;
        hm_xing_push(handle, lane, offset, hm_hit_word((lane % 8) * 64 + word / 3, (word % 3) * 80 + lane,
                                                       30 + word % 5, 4 + word % 9));
      end
    end
    hits.run_crossing(handle, xing_defaults(640));
    trigger_crossing(trigger_light_crossing(), 640, 1);
    trigger_expect(0, "trigger one cycle after the start, idle-closed crossing");
    trigger_wait();
    i2c.reg_write(RegIdleClose, 0);

    $display("tb: window length 200, words up to cycle 299");
    i2c.reg_write(RegWindowLength, 200);
    handle = trigger_sized_crossing(300, 300);
    hits.run_crossing(handle, xing_defaults(640));
    i2c.reg_write(RegWindowLength, 512);
    trigger_crossing(trigger_light_crossing(), 640, 2);
    trigger_expect(0, "trigger two cycles after the start, crossing cut by the window length");
    trigger_wait();

    $display("tb: resync at cycle 150 of a crossing with words up to cycle 299");
    handle = trigger_sized_crossing(300, 300);
    opts = xing_defaults(640);
    opts.resync_at = 150;
    hits.run_crossing(handle, opts);
    trigger_crossing(trigger_light_crossing(), 640, 1);
    trigger_expect(2, "trigger for the crossing that the resync cut");
    i2c.reg_write(RegTriggerLatency, 2);
    trigger_crossing(trigger_light_crossing(), 640, 3);
    trigger_expect(2, "latency 2 with two starts since the resync");
    i2c.reg_write(RegTriggerLatency, 0);
    trigger_crossing(trigger_light_crossing(), 640, 1);
    trigger_expect(0, "latency 0, taken as 1, one cycle after the start");
    trigger_wait();
    i2c.reg_write(RegTriggerLatency, 2);
    trigger_crossing(trigger_light_crossing(), 640, 3);
    trigger_expect(0, "latency 2 with four starts since the resync");
    run_random(1);
    trigger_drain();
    trigger_check_registers();
  endtask

  // Triggers in the cycle of inserted starts, right after a real start and around a late real start
  task automatic test_trigger_inserted_start();
    int handle;
    xing_opts_t opts;

    bring_up();
    trigger_setup(1'b1, 1);
    set_control(1'b1, 1'b1);
    run_random(2, 960);

    $display("tb: trigger with latency 1 in the cycle of an inserted start");
    run_random(1, WatchdogPeriod + 1);
    handle = trigger_light_crossing();
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.trigger_at = 0;
    hits.run_crossing(handle, opts);
    trigger_expect(0, "latency 1 at an inserted start names the crossing before it");
    trigger_write_in_traffic(2, RegTriggerLatency, 3);

    $display("tb: trigger with latency 3 in the cycle of an inserted start, no crossing held");
    run_random(1, WatchdogPeriod + 1);
    handle = trigger_light_crossing();
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.trigger_at = 0;
    hits.run_crossing(handle, opts);
    trigger_expect(0, "latency 3 at an inserted start with four slots rotating");
    trigger_write_in_traffic(2, RegTriggerLatency, 1);

    $display("tb: late real start five cycles after an inserted one, trigger at cycle 10");
    run_random(1, WatchdogPeriod + 1);
    handle = trigger_light_crossing();
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.late_at = 5;
    opts.late_payload = (hm_counter() + 1) & 15;
    opts.trigger_at = 10;
    hits.run_crossing(handle, opts);
    trigger_expect(0, "trigger after a late start names the crossing before the inserted one");
    $display("tb: trigger one cycle after the next real start names the renumbered crossing %0d",
             hm_trig_newest_number(0));
    trigger_crossing(trigger_light_crossing(), 960, 1);
    trigger_expect(0, "trigger right after a real start");
    run_random(2, 960);

    $display("tb: a long crossing held, then latency 3 at an inserted start whose slot move takes the named slot");
    handle = gen_crossing(60, 20, 20, 6, 0, 512, 512);
    hits.run_crossing(handle, xing_defaults(960));
    fork
      begin
        trigger_crossing(trigger_light_crossing(), 960, 1);
        run_random(1, 960);
      end
      begin
        repeat (40) @(posedge clk);
        i2c.reg_write(RegTriggerLatency, 3);
      end
    join
    trigger_expect(0, "full-load crossing held");
    run_random(1, WatchdogPeriod + 1);
    handle = trigger_light_crossing();
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.trigger_at = 0;
    hits.run_crossing(handle, opts);
    trigger_expect(2, "slot taken by the inserted start in the same cycle");
    if (!hm_trig_sending()) fail("the full-load crossing was no longer held at the inserted start");
    random_with_write(3, 960, RegControl, 1);
    trigger_drain(100000);
    trigger_check_registers();
    i2c.reg_check_model(RegCntWatchdog, "CNT_WATCHDOG");
    i2c.reg_check_model(RegCntLateStart, "CNT_LATE_START");
  endtask

  // An inserted crossing that a late start extends to 542 words on one bus: 512 kept, truncated set
  task automatic test_trigger_truncated();
    int handle;
    xing_opts_t opts;

    bring_up();
    trigger_setup(1'b1, 1);
    set_control(1'b1, 1'b1);
    run_random(2, 960);
    run_random(1, WatchdogPeriod + 1);
    $display("tb: inserted crossing %0d with 542 words on layer 0 bus 6, real start at cycle 30", hm_counter());
    handle = hm_xing_new();
    hm_gen_clear();
    spy_fill_bus(0, 6, 542, 40);
    spy_pairs_off_bus(20, 6);
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 300));
    opts = xing_defaults(960);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.late_at = 30;
    opts.late_payload = (hm_counter() + 1) & 15;
    hits.run_crossing(handle, opts);
    if (hm_trig_newest_kept(0, 6) != TriggerSlotWords) begin
      fail($sformatf("the model keeps %0d words of bus 6, expected %0d", hm_trig_newest_kept(0, 6), TriggerSlotWords));
    end
    trigger_crossing(trigger_light_crossing(), 960, 1);
    trigger_expect(0, "trigger for the extended crossing");
    random_with_write(3, 960, RegControl, 1);
    trigger_drain();
    trigger_check_registers();
    i2c.reg_check_model(RegCntLateStart, "CNT_LATE_START");
  endtask

  // Triggers in consecutive crossings, two crossings held, the option disabled and crossings gone
  task automatic test_trigger_refusals();
    int handle;

    bring_up();
    $display("tb: trigger with the buffer disabled");
    trigger_crossing(trigger_sized_crossing(8), 640, -1);
    trigger_crossing(trigger_sized_crossing(8), 640, 50);
    trigger_expect(1, "trigger while disabled");
    trigger_setup(1'b1, 1);

    $display("tb: triggers in four consecutive crossings of 8 words a bus");
    trigger_crossing(trigger_sized_crossing(8), 640, -1);
    for (int index = 0; index < 4; index++) begin
      trigger_crossing(trigger_sized_crossing(8), 640, 100);
      trigger_expect(0, $sformatf("consecutive trigger %0d", index));
    end
    trigger_wait();

    $display("tb: a full-load crossing sent while a second one waits");
    handle = gen_crossing(60, 20, 20, 6, 0, 512, 512);
    hits.run_crossing(handle, xing_defaults(640));
    trigger_crossing(trigger_light_crossing(), 640, 20);
    trigger_expect(0, "full-load crossing held");
    trigger_crossing(trigger_light_crossing(), 640, 20, 300);
    trigger_expect(0, "second crossing held, waiting");
    trigger_expect(3, "trigger for the crossing that already waits");
    trigger_crossing(trigger_light_crossing(), 640, 20);
    trigger_expect(3, "third crossing with two held");
    i2c.reg_write(RegTriggerLatency, 2);
    trigger_crossing(trigger_light_crossing(), 640, 20);
    trigger_expect(2, "latency 2 with two slots rotating");
    i2c.reg_write(RegTriggerLatency, 3);
    trigger_crossing(trigger_light_crossing(), 640, 20);
    trigger_expect(2, "latency 3 with two slots rotating");
    if (hm_trig_held() != 2) fail($sformatf("%0d crossings held, expected 2", hm_trig_held()));
    trigger_check_while_sending();
    run_random(1);
    trigger_drain(100000);
    trigger_check_registers();
  endtask

  // Reset in the middle of a trigger segment, with an I2C access and a trigger in the first cycle after it
  task automatic test_trigger_reset_mid();
    int handle;
    int waited;
    xing_opts_t opts;

    bring_up();
    trigger_setup(1'b1, 1);
    run_random(1);
    handle = gen_crossing(60, 20, 20, 6, 0, 512, 512);
    hits.run_crossing(handle, xing_defaults(640));
    handle = trigger_light_crossing();
    opts = xing_defaults(640);
    opts.trigger_at = 20;
    opts.follows = 1'b0;
    hits.run_crossing(handle, opts);
    trigger_expect(0, "full-load crossing held");
    repeat (1500) @(posedge clk);
    waited = 0;
    while (!hm_trig_in_segment() && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (!hm_trig_in_segment()) fail("no trigger segment on the output before the reset");
    repeat (random_range(StreamTiming, 12, 2)) @(posedge clk);
    #(2.1ns) rst_n = 1'b0;
    $display("tb: reset asserted at cycle %0d inside a trigger segment: %0d, %0d segments sent", cycle,
             hm_trig_in_segment(), hm_trig_segments_seen());
    model_running = 1'b0;
    hm_model_reset(int'(TimeWalkEnable));
    repeat (12) @(posedge clk);
    #(3.3ns) rst_n = 1'b1;
    fork
      begin
        @(posedge clk);
        reset_release_cycle = cycle;
        i2c.start_now = 1'b1;
        i2c.reg_check(RegChipId, 'h4842, "CHIP_ID in the first cycle after reset");
      end
      fcmd.trigger();
    join
    trigger_expect(4, "trigger in the first cycle after reset");
    trigger_check_registers();
    i2c.reg_check_model(RegCntFcmdInvalid, "CNT_FCMD_INVALID");
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    load_table(table_bends);
    set_control(1'b0, 1'b0, 1'b1);
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);

    $display("tb: triggers after the reset");
    trigger_setup(1'b1, 1);
    trigger_crossing(trigger_light_crossing(), 640, 5);
    trigger_expect(2, "trigger in the first crossing after reset");
    trigger_crossing(trigger_light_crossing(), 640, 5);
    trigger_expect(0, "trigger in the second crossing after reset");
    run_random(1);
    trigger_drain();
    trigger_check_registers();
  endtask

  // Run enable cleared during a readout: the readout goes on and trigger commands are ignored. Then a
  // counter clear.
  task automatic test_trigger_stop_run();
    int handle;

    bring_up();
    trigger_setup(1'b1, 1);
    run_random(1);
    handle = gen_crossing(60, 20, 20, 6, 0, 512, 512);
    hits.run_crossing(handle, xing_defaults(640));
    trigger_crossing(trigger_light_crossing(), 640, 20);
    trigger_expect(0, "full-load crossing held");
    sb.drain();
    if (!hm_trig_sending()) fail("the triggered crossing was sent before the stop, so the case is weak");
    $display("tb: run enable cleared with %0d segments left", hm_trig_sending_segments_left());
    set_control(1'b0, 1'b0);
    fcmd.trigger();
    trigger_expect(4, "trigger while stopped");
    trigger_wait();
    trigger_check_registers();

    $display("tb: run again, one more trigger, then clear the counters");
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    run_random(1);
    trigger_crossing(trigger_light_crossing(), 640, 5);
    trigger_expect(0, "trigger after the restart");
    run_random(1);
    trigger_drain();
    trigger_check_registers();
    set_control(1'b1, 1'b0, 1'b0, 1'b1);
    trigger_check_registers();
  endtask

  // Random crossings with triggers at random cycles and latencies, resyncs and triggers while stopped
  task automatic test_trigger_random();
    int crossings;
    int outcomes[6];
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 24;
    bring_up();
    trigger_setup(1'b1, 1);
    foreach (outcomes[index]) outcomes[index] = 0;
    for (int index = 0; index < crossings; index++) begin
      int handle;
      xing_opts_t opts;
      if (hm_gen_random(6) == 0) begin
        int latency;
        latency = hm_gen_random(4);
        i2c.reg_write(RegTriggerLatency, latency);
        $display("tb: crossing %0d: latency %0d", index, latency);
      end
      handle = gen_crossing(20 + hm_gen_random(60), hm_gen_random(20), hm_gen_random(20), hm_gen_random(4),
                            hm_gen_random(200), hm_gen_random(4) == 0 ? 100 + hm_gen_random(300) : 0,
                            300 + hm_gen_random(200));
      opts = xing_defaults(640 + hm_gen_random(360));
      if (hm_gen_random(3) != 0) opts.trigger_at = 1 + hm_gen_random(500);
      if (hm_gen_random(4) == 0) opts.trigger2_at = 520 + hm_gen_random(100);
      if (hm_gen_random(10) == 0) opts.resync_at = 100 + hm_gen_random(400);
      hits.run_crossing(handle, opts);
      while (trigger_outcomes.size() > 0) outcomes[trigger_outcomes.pop_front()]++;
    end
    $display("tb: random triggers: %0d held, %0d refused off, %0d gone, %0d busy", outcomes[0], outcomes[1],
             outcomes[2], outcomes[3]);
    run_random(1);
    trigger_drain(200000);
    trigger_check_registers();
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
  endtask

  // A spy capture and a trigger of the same crossing, both sent in full
  task automatic test_trigger_spy_same();
    int handle;

    options_to_model();
    bring_up();
    spy_setup(1'b1, 0, 3, 0);
    trigger_setup(1'b1, 1);
    run_random(1);
    spy_drain();
    $display("tb: crossing with 300 words on the spied bus, captured and triggered");
    handle = spy_full_bus_crossing(0, 3, 300, 30);
    hits.run_crossing(handle, xing_defaults(640));
    trigger_crossing(trigger_light_crossing(), 640, 30);
    trigger_expect(0, "trigger for the spied crossing");
    run_random(2);
    spy_drain();
    trigger_drain();
    spy_check_registers();
    trigger_check_registers();
  endtask

  // Single and double errors in ring words, planted after the window and before the readout
  task automatic test_trigger_ring_errors();
    int handle;
    int lanes[$];
    int words[$];
    longint unsigned flips[$];
    int doubles;

    bring_up();
    trigger_setup(1'b1, 1);
    run_random(1);
    handle = trigger_sized_crossing(64, 300);
    hits.run_crossing(handle, xing_defaults(640));

    // Data and check bits, single and double, in first, middle and last words of segments
    lanes = {0, 5, 15, 8, 2, 12, 7, 9};
    words = {0, 17, 63, 20, 5, 40, 63, 31};
    flips = {64'd1 << 3, 64'd1 << 34, 64'd1 << 31, 64'd1 << 38, (64'd1 << 1) | (64'd1 << 7),
             (64'd1 << 33) | (64'd1 << 36), (64'd1 << 0) | (64'd1 << 35), (64'd1 << 16) | (64'd1 << 17)};
    doubles = 4;
    foreach (lanes[index]) begin
      int address;
      address = hm_trig_word_error(0, lanes[index], words[index], flips[index]);
      if (address < 0) continue;
      ram_error($sformatf("u_trigger.,g_lane[%0d].,u_lane.,u_ram", lanes[index]), 0, 0, address,
                512'(flips[index]), RamFlipNow);
      if (ram_applied != 1) begin
        fail($sformatf("ring word %0d of lane %0d reached %0d RAMs, expected 1", address, lanes[index],
                       ram_applied));
      end
    end
    $display("tb: %0d ring words of crossing %0d changed, %0d with double errors", lanes.size(),
             hm_trig_newest_number(0), doubles);
    trigger_crossing(trigger_light_crossing(), 640, 1);
    trigger_expect(0, "trigger for the crossing with planted errors");
    run_random(1);
    trigger_drain();
    trigger_check_registers();
    if (hm_trig_double_segments() != doubles) begin
      fail($sformatf("%0d segments flagged double_error, expected %0d", hm_trig_double_segments(), doubles));
    end
  endtask

  // Reduced build: the trigger command is an invalid word and the trigger registers read zero
  task automatic test_trigger_reduced();
    bring_up();
    i2c.reg_check(RegOptions, {TriggerEnable, HistogramEnable, TimeWalkEnable, SpyEnable}, "OPTIONS");
    trigger_setup(1'b1, 3);
    trigger_check_registers();
    run_random(1);
    trigger_crossing(trigger_light_crossing(), 640, 1, 200);
    trigger_expect(TriggerEnable ? 0 : 5, "trigger command in the reduced build");
    trigger_expect(TriggerEnable ? 3 : 5, "second trigger command in the reduced build");
    fcmd.trigger();
    trigger_expect(TriggerEnable ? 3 : 5, "trigger command between crossings");
    run_random(1);
    trigger_drain();
    i2c.reg_check_model(RegCntFcmdInvalid, "CNT_FCMD_INVALID");
    trigger_check_registers();
    if (!TriggerEnable && hm_trig_segments_seen() != 0) fail("trigger segments from the reduced build");
  endtask

  task automatic run_trigger_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "trigger_full_load": test_trigger_full_load();
      "trigger_resync_held": test_trigger_resync_held();
      "trigger_window_cut": test_trigger_window_cut();
      "trigger_inserted_start": test_trigger_inserted_start();
      "trigger_refusals": test_trigger_refusals();
      "trigger_reset_mid": test_trigger_reset_mid();
      "trigger_spy_same": test_trigger_spy_same();
      "trigger_ring_errors": test_trigger_ring_errors();
      "trigger_reduced": test_trigger_reduced();
      "trigger_truncated": test_trigger_truncated();
      "trigger_stop_run": test_trigger_stop_run();
      "trigger_random": test_trigger_random();
      default: found = 1'b0;
    endcase
  endtask
