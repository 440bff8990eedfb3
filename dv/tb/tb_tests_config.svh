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

  // Mask fetch refused behind a held mask write

  localparam int RefusedLayer = 0;
  localparam int RefusedBus = 3;
  localparam int RefusedColumn = 17;
  localparam int RefusedRowGroup = 5;
  localparam int RefusedData = 'h0F0F;
  // SCL rises of a transfer from MASK_DATA up to the last data bit of its first and second word
  localparam int MaskDataLastRise = 44;
  localparam int MaskCmdLastRise = 62;

  // Hits on all 16 pixels of the mask word over a light background
  function automatic int refused_crossing();
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int row = 0; row < 16; row++) begin
      hm_gen_pixel(RefusedLayer, RefusedBus * 64 + RefusedColumn, RefusedRowGroup * 16 + row, 40 + row % 3, 5);
    end
    void'(gen_keep(handle, 20, 5, 5, 1, 40, 0, 450));
    return handle;
  endfunction

  // A transfer from MASK_DATA writes a mask word and then MASK_CMD, so the fetch arrives 18 SCL periods
  // after the write. The crossing starts just before the write, which the window then holds, so the
  // fetch finds the layer busy and must be refused.
  task automatic test_mask_fetch_refused();
    int     address;
    int     status;
    int     handle;
    longint before_last_rise;
    longint data_rise;
    longint command_rise;
    longint start;
    longint window_last;

    address = (RefusedLayer << 13) | (RefusedBus << 10) | (RefusedColumn << 4) | RefusedRowGroup;
    bring_up();
    i2c.reg_read(RegStatus, status);
    if (status[StatusMaskBusy] || status[StatusMaskRefused]) begin
      fail($sformatf("STATUS reads 0x%04h before any mask access", status));
    end
    i2c.reg_write(RegMaskAddr, address);

    // Start the crossing two SCL periods before the mask word completes
    handle = refused_crossing();
    fork
      burst_write(RegMaskData, '{RefusedData, 1});
      begin
        wait_scl_rises(MaskDataLastRise - 1, before_last_rise);
        hits.run_crossing(handle, xing_defaults(640));
      end
      begin
        wait_scl_rises(MaskDataLastRise, data_rise);
        wait_scl_rises(MaskCmdLastRise - MaskDataLastRise, command_rise);
      end
    join
    start = last_start_cycle;
    window_last = start + 511;
    $display("tb: crossing started at cycle %0d, mask word at %0d, fetch at %0d, window ends at %0d", start,
             data_rise, command_rise, window_last);
    if (data_rise <= start || command_rise + 8 > window_last) begin
      fail("the mask write and the fetch did not both arrive in the window");
    end
    sb.drain();

    // The fetch was refused and the write applied once the window had closed
    i2c.reg_read(RegStatus, status);
    $display("tb: STATUS = 0x%04h after the transfer", status);
    if (!status[StatusMaskRefused]) fail("STATUS.mask_refused is clear after a fetch behind a held write");
    if (status[StatusMaskBusy]) fail("STATUS.mask_busy is still set after the window");
    i2c.reg_check(RegMaskAddr, address + 1, "MASK_ADDR after one write and a refused fetch");

    // Clear the flag by writing one
    i2c.reg_write(RegStatus, 1 << StatusMaskRefused);
    i2c.reg_read(RegStatus, status);
    if (status[StatusMaskRefused]) fail($sformatf("STATUS.mask_refused still set after its clear (0x%04h)", status));

    // Fetch the written word and the one after it while no window is open
    mask_check(RefusedLayer, RefusedBus, address & 1023, RefusedData);
    mask_check(RefusedLayer, RefusedBus, (address & 1023) + 1, 0);

    // The same transfer while no window is open writes two words on and fetches the third
    mask_write(RefusedLayer, RefusedBus, (address & 1023) + 3, 'h3C3C);
    i2c.reg_write(RegMaskAddr, address + 2);
    burst_write(RegMaskData, '{RefusedData ^ 'hFFFF, 1});
    i2c.wait_status_bit(StatusMaskBusy, 1'b0);
    i2c.reg_check(RegMaskData, 'h3C3C, "MASK_DATA fetched behind an applied write");
    i2c.reg_read(RegStatus, status);
    if (status[StatusMaskRefused]) fail($sformatf("a fetch while idle set STATUS.mask_refused (0x%04h)", status));
    mask_check(RefusedLayer, RefusedBus, (address & 1023) + 2, RefusedData ^ 'hFFFF);

    // The written word masks its pixels from now on
    hits.run_crossing(refused_crossing(), xing_defaults(640));
    hits.run_crossing(refused_crossing(), xing_defaults(640));
    sb.drain();
    sb.check_reject_counters();
  endtask

  task automatic run_config_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "time_corr_burst": test_time_corr_burst();
      "watchdog_lowered": test_watchdog_lowered();
      "mask_fetch_refused": test_mask_fetch_refused();
      default: found = 1'b0;
    endcase
  endtask
