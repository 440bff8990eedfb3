// Configuration writes under traffic, included in module tb

  // Long time-correction bursts while crossings run back to back: no write is lost
  task automatic test_time_corr_burst();
    int walk[$];
    int offset[$];
    int seen[$];
    int done;
    bit acked;

    for (int index = 1; index < 32; index++) walk.push_back(index);
    for (int index = 0; index < 16; index++) offset.push_back((index * 5) % 7);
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
        $display("tb: 31-word TIMEWALK0 burst starts at cycle %0d", cycle);
        burst_write(RegTimewalk0 + 1, walk);
        $display("tb: 16-word OFFSET1 burst starts at cycle %0d", cycle);
        burst_write(RegOffset0 + 64, offset);
        $display("tb: bursts end at cycle %0d", cycle);
        repeat (2000) @(posedge clk);
        done = 1;
      end
    join
    sb.drain();

    // Read every entry back as applied
    i2c.read(RegTimewalk0 + 1, walk.size(), seen, acked);
    if (!acked) fail("TIMEWALK0 read not acknowledged");
    foreach (walk[index]) begin
      if (seen[index] != walk[index]) begin
        fail($sformatf("TIMEWALK0[%0d] reads %0d, written %0d", index + 1, seen[index], walk[index]));
      end
    end
    i2c.read(RegOffset0 + 64, offset.size(), seen, acked);
    if (!acked) fail("OFFSET1 read not acknowledged");
    foreach (offset[index]) begin
      if (seen[index] != offset[index]) begin
        fail($sformatf("OFFSET1[%0d] reads %0d, written %0d", index, seen[index], offset[index]));
      end
    end
    $display("tb: %0d time-correction entries read back", walk.size() + offset.size());
    run_random(2);
    sb.drain();
  endtask

  // A watchdog limit lowered below the cycles already counted still inserts a start
  task automatic test_watchdog_lowered();
    int handle;
    xing_opts_t opts;

    bring_up();
    i2c.reg_write(RegWdPeriod, 3000);
    i2c.reg_write(RegWdTolerance, 100);
    set_control(1'b1, 1'b1);
    run_random(2, 640);

    // Lower the period about 2,000 cycles after the last start; the insert follows at once
    run_random(1, 1000);
    $display("tb: WD_PERIOD lowered to 640 at cycle %0d", cycle);
    i2c.reg_write(RegWdPeriod, 640);
    handle = gen_crossing(0, 0, 0, 0, 0);
    opts = xing_defaults(660);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    hits.run_crossing(handle, opts);

    // Keep real starts inside the new limit, then disarm during traffic
    run_random(2, 640);
    random_with_write(3, 640, RegControl, 1);
    sb.drain();
    i2c.reg_check_model(RegCntWatchdog, "CNT_WATCHDOG");
  endtask

  task automatic run_config_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "time_corr_burst": test_time_corr_burst();
      "watchdog_lowered": test_watchdog_lowered();
      default: found = 1'b0;
    endcase
  endtask
