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

  // Clearing run_enable inside a window closes it at once and the crossing finishes normally. The
  // words after the stop, fast commands while stopped and a swap left pending follow the rules of a
  // stopped block.
  task automatic test_stop_mid_window();
    localparam int EarlyEnd = 110;
    localparam int LateStart = 320;
    localparam int Cycles = 500;
    localparam int StopEnd = 265;
    int handle;
    int write_cycles;
    int stop_offset;
    int status_stopped;
    longint started;
    xing_opts_t opts;

    options_to_model();
    bring_up();
    hm_require_exact(1);
    load_table(0);
    spy_setup(1'b1, 0, 2, 0);
    run_random(1);
    hits.idle_cycles(200);

    // Time a CONTROL write, so that the stop can be placed inside the window
    started = cycle;
    set_control(1'b1, 1'b0);
    write_cycles = int'(cycle - started);
    $display("tb: a CONTROL write takes %0d cycles", write_cycles);

    // Send early words, then a gap that holds the stop, then words that the stop leaves out of window
    handle = gen_crossing(40, 5, 5, 2, 60, 0, EarlyEnd);
    for (int index = 0; index < Cycles - LateStart; index++) begin
      int col;
      int row;
      col = 128 + index / 3;
      row = 60 + (index % 3) * 40;
      push_hit(handle, 0, LateStart + index, col, row, 40, 6);
      push_hit(handle, 1, LateStart + index, col, row, 40, 6);
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      int bus;
      bus = lane % BusesPerLayer;
      if (bus != 2) push_hit(handle, lane / BusesPerLayer, LateStart + 7 + lane, bus * 64 + 20, 9, 40, 6);
    end
    opts = xing_defaults(Cycles);
    opts.follows = 1'b0;
    opts.swap_at = 40;
    // The model closes the window where the early words end, the earliest cycle the stop can
    // land, so the driver must not close it
    opts.late_at = 1 << 30;
    // The write outlasts a window, so it starts before the crossing and ends in the gap
    fork
      begin
        hits.idle_cycles(write_cycles - StopEnd);
        hits.run_crossing(handle, opts);
      end
      begin
        set_control(1'b0, 1'b0);
        stop_offset = int'(cycle - started);
      end
      begin
        @(hits.xing_started);
        started = cycle;
        @(posedge clk);
        hm_xing_close(handle, EarlyEnd, 0);
      end
    join
    $display("tb: stop write ended at offset %0d, early words end at %0d, late words start at %0d",
             stop_offset, EarlyEnd, LateStart);
    if (stop_offset < EarlyEnd + 10 * i2c.half || stop_offset > LateStart) begin
      fail($sformatf("the stop write ended at offset %0d, outside the gap between the early and late words",
                     stop_offset));
    end
    sb.drain();
    if (!hm_swap_pending()) fail("the model holds no pending swap after the stop");
    status_stopped = (1 << StatusInitDone) | (1 << StatusSwapPending) | (hm_bank_select() << StatusBankSelect);
    i2c.reg_check(RegStatus, status_stopped, "STATUS after the stop");

    // Send start, calibration, swap and invalid commands while stopped, which are ignored
    $display("tb: a crossing with commands while stopped");
    handle = gen_crossing(40, 5, 5, 2, 60);
    opts = xing_defaults(640);
    opts.model = 1'b0;
    opts.follows = 1'b0;
    opts.cal_at = 20;
    opts.swap_at = 30;
    opts.invalid_at = 40;
    opts.invalid_word = fcmd_word(3'b001, 4'd0);
    hits.run_crossing(handle, opts);
    hm_xing_discard(handle, 1);
    hits.idle_cycles(100, 2);
    i2c.reg_check(RegStatus, status_stopped, "STATUS after commands while stopped");
    i2c.reg_check_model(RegCntFcmdInvalid, "CNT_FCMD_INVALID");
    i2c.reg_check_model(RegCntSwapIgnored, "CNT_SWAP_IGNORED");

    // Run again: the pending swap applies to the first crossing, which has no calibration flag
    $display("tb: run again with the swap still pending");
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    run_random(2);
    spy_drain();
    spy_check_registers();
    sb.check_reject_counters();
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
    i2c.reg_check(RegStatus, (1 << StatusInitDone) | (1 << StatusRunning) | (hm_bank_select() << StatusBankSelect),
                  "STATUS at the end");
    report_checks("stop_mid_window");
  endtask

  // Stop while a stub frame and the spy segments of its crossing are still leaving, then run again
  task automatic test_stop_during_output();
    localparam int StopAt = 760;
    int handle;
    int write_cycles;
    int stop_offset;
    int pending_segments;
    int pending_frames;
    longint started;
    xing_opts_t opts;

    options_to_model();
    bring_up();
    hm_require_exact(1);
    spy_setup(1'b1, 0, 1, 0);
    run_random(1);
    hits.idle_cycles(200);

    // Time a CONTROL write, so that the stop can land after the window has closed
    started = cycle;
    set_control(1'b1, 1'b0);
    write_cycles = int'(cycle - started);
    $display("tb: a CONTROL write takes %0d cycles", write_cycles);
    if (write_cycles <= StopAt) fail("the CONTROL write is too short to start before the crossing");

    // Send a full spied bus with many stubs; the stop write starts before the crossing and ends
    // while its frame leaves
    handle = spy_full_bus_crossing(0, 1, SpyCaptureWords, 400, 40);
    opts = xing_defaults(640);
    opts.follows = 1'b0;
    fork
      begin
        hits.idle_cycles(write_cycles - StopAt);
        hits.run_crossing(handle, opts);
      end
      begin
        set_control(1'b0, 1'b0);
        stop_offset = int'(cycle - started);
        pending_segments = hm_spy_outstanding();
        pending_frames = hm_frames_pending();
      end
      begin
        @(hits.xing_started);
        started = cycle;
      end
    join
    $display("tb: stop landed %0d cycles after the crossing start with %0d captures and %0d frames unsent, in a segment: %0d",
             stop_offset, pending_segments, pending_frames, hm_spy_in_segment());
    if (stop_offset < SpyCaptureWords + 20) begin
      fail($sformatf("the stop landed at offset %0d, inside the window", stop_offset));
    end
    if (pending_frames == 0) fail("no stub frame was left to send when the stop landed");
    if (pending_segments == 0) fail("no spy capture was left to send when the stop landed");

    // Drain the frames and captures, which still leave while the block is stopped
    hits.idle_cycles(200);
    spy_drain();
    spy_check_registers();
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
    i2c.reg_check(RegStatus, (1 << StatusInitDone) | (hm_bank_select() << StatusBankSelect),
                  "STATUS while stopped");

    // Run again, which continues the crossing slots and spy halves
    $display("tb: run again");
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    run_random(3);
    spy_drain();
    spy_check_registers();
    sb.check_reject_counters();
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
    report_checks("stop_during_output");
  endtask

  task automatic run_config_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "time_corr_burst": test_time_corr_burst();
      "watchdog_lowered": test_watchdog_lowered();
      "mask_fetch_refused": test_mask_fetch_refused();
      "stop_mid_window": test_stop_mid_window();
      "stop_during_output": test_stop_during_output();
      default: found = 1'b0;
    endcase
  endtask
