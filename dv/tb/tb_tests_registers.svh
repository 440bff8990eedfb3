// Register map tests, included in module tb

  // Write one value and compare the readback with the model's mirror
  task automatic register_write_check(input int addr, input int value, input string name);
    i2c.reg_write(addr, value);
    i2c.reg_check_model(addr, $sformatf("%s after writing 0x%04h", name, value));
  endtask

  // Every configuration register that is not clamped with all ones, all zeros and alternating
  // bits, then the read-only and unlisted addresses, which ignore writes
  task automatic test_register_map();
    int    patterns[$];
    int    addresses[$];
    string names[$];
    int    unlisted[$];
    int    table_ends[$];
    int    read_only[$];
    bit    acked;
    int    words[$];
    int    status;

    table_ends = {RegTimewalk0, RegTimewalk0 + 31, RegTimewalk0 + 32, RegTimewalk0 + 63, RegOffset0,
                  RegOffset0 + 63, RegOffset0 + 64, RegOffset0 + 127};
    read_only = {RegChipId, RegVersion, RegOptions};
    apply_reset();
    i2c.wait_status_bit(StatusInitDone, 1'b1);

    // Collect the configuration registers that the model mirrors
    addresses = {RegIdleClose, RegToaWindow, RegWdPeriod, RegWdTolerance, RegWdGuard, RegBendWindow,
                 RegRowTolerance, RegDtMin, RegDtShift, RegDefaultDecision, RegTableAddr};
    names = {"IDLE_CLOSE", "TOA_WINDOW", "WD_PERIOD", "WD_TOLERANCE", "WD_GUARD", "BEND_WINDOW",
             "ROW_TOLERANCE", "DT_MIN", "DT_SHIFT", "DEFAULT_DECISION", "TABLE_ADDR"};
    for (int index = 0; index < 5; index++) begin
      addresses.push_back(RegRtEdge0 + index);
      names.push_back($sformatf("RT_EDGE%0d", index));
    end
    for (int index = 0; index < 8; index++) begin
      addresses.push_back(RegRegionOffset0 + index);
      names.push_back($sformatf("REGION_OFFSET%0d", index));
    end
    foreach (table_ends[index]) begin
      addresses.push_back(table_ends[index]);
      names.push_back($sformatf("table entry 0x%04h", table_ends[index]));
    end
    if (SpyEnable) begin
      addresses.push_back(RegSpySelect);
      names.push_back("SPY_SELECT");
      addresses.push_back(RegSpyRatio);
      names.push_back("SPY_RATIO");
    end

    // Write the patterns into every register
    patterns = {'hFFFF, 'h0000, 'hA5A5, 'h5A5A};
    $display("tb: %0d registers with %0d patterns each", addresses.size(), patterns.size());
    foreach (addresses[index]) begin
      foreach (patterns[pattern]) register_write_check(addresses[index], patterns[pattern], names[index]);
    end

    // Write the ends of the signed Δt range
    register_write_check(RegDtMin, 'h0100, "DT_MIN");
    register_write_check(RegDtMin, 'h00FF, "DT_MIN");

    // Write the read-only registers, which keep their values
    $display("tb: read-only registers ignore writes");
    words = {'hFFFF};
    foreach (read_only[index]) i2c.write(read_only[index], words, acked, 1'b0);
    i2c.reg_check(RegChipId, 'h4842, "CHIP_ID");
    i2c.reg_check(RegVersion, 'h0100, "VERSION");
    i2c.reg_check(RegOptions, {TriggerEnable, HistogramEnable, TimeWalkEnable, SpyEnable}, "OPTIONS");

    // Clear both refusal flags while neither is set
    i2c.reg_read(RegStatus, status);
    i2c.reg_write(RegStatus, (1 << StatusShadowRefused) | (1 << StatusMaskRefused));
    i2c.reg_check(RegStatus, status, "STATUS after clearing refusal flags that were clear");

    // Write the unlisted addresses, which read as zero
    $display("tb: unlisted addresses read as zero");
    unlisted = {'h0005, 'h000F, 'h0017, 'h0029, 'h003A, 'h0140, 'h0280, 'h0303, 'h0407};
    foreach (unlisted[index]) begin
      words = {'hFFFF};
      i2c.write(unlisted[index], words, acked, 1'b0);
      if (!acked) fail($sformatf("I2C write to unlisted 0x%04h not acknowledged", unlisted[index]));
      i2c.reg_check(unlisted[index], 0, $sformatf("unlisted 0x%04h", unlisted[index]));
    end

    // Leave the registers at their reset values and run traffic through them
    $display("tb: traffic after reset");
    bring_up();
    run_random(2);
    sb.drain();
  endtask

  // The clamped registers written in range, at their limits and past them
  task automatic test_register_clamp();
    int window_values[$];
    int stub_values[$];

    window_values = {'hFFFF, 'h0000, 'hA5A5, 'h5A5A, 1, 511, 512, 513, 'h3FF};
    stub_values = {'hFFFF, 'h0000, 'hA5A5, 'h5A5A, 1023, 1024, 1025, 'h7FF};
    apply_reset();
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    foreach (window_values[index]) begin
      register_write_check(RegWindowLength, window_values[index], "WINDOW_LENGTH");
      register_write_check(RegHitCap, window_values[index], "HIT_CAP");
    end
    foreach (stub_values[index]) register_write_check(RegStubLimit, stub_values[index], "STUB_LIMIT");

    // Leave the registers at their reset values and run traffic through them
    bring_up();
    run_random(1);
    sb.drain();
  endtask

  // Counters driven past 65,535 hold there, and a counter clear starts them again from zero
  task automatic test_counter_saturation();
    localparam int WindowCycles = 8200;
    localparam int InvalidWords = 65600;
    localparam int ParityCrossings = 17;
    logic [7:0] invalid[$];

    bring_up();

    // Send a word on every bus in every cycle while no window is open
    $display("tb: %0d cycles of out-of-window words on all %0d buses", WindowCycles, NumLanes);
    hits.idle_cycles(WindowCycles, NumLanes);
    sb.check_reject_counters();

    // Send one invalid fast command per cycle
    $display("tb: %0d invalid fast commands", InvalidWords);
    for (int index = 0; index < InvalidWords; index++) invalid.push_back(fcmd_word(3'b010, 4'd0));
    fcmd.send(invalid, 1'b1);
    i2c.reg_check_model(RegCntFcmdInvalid, "CNT_FCMD_INVALID");

    // Send crossings of 512 parity errors on every bus, 4,096 a layer each
    $display("tb: %0d crossings of parity errors on every bus", ParityCrossings);
    for (int crossing = 0; crossing < ParityCrossings; crossing++) begin
      int handle;
      handle = hm_xing_new();
      for (int lane = 0; lane < NumLanes; lane++) begin
        int bus;
        bus = lane % BusesPerLayer;
        for (int offset = 0; offset < 512; offset++) begin
          hm_xing_push(handle, lane, offset,
                       hm_hit_word(bus * 64 + offset / 8, (offset % 8) * 32 + crossing, 30, 5) ^ 32'h1);
        end
      end
      hits.run_crossing(handle, xing_defaults(640));
    end
    run_random(1);
    sb.drain();
    sb.check_reject_counters();
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");

    // Clear the counters, which then count again from zero
    $display("tb: clear the counters");
    set_control(1'b1, 1'b0, 1'b0, 1'b1);
    sb.check_reject_counters();
    i2c.reg_check_model(RegCntFcmdInvalid, "CNT_FCMD_INVALID");
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
    invalid = {fcmd_word(3'b010, 4'd0), fcmd_word(3'b100, 4'd0)};
    fcmd.send(invalid, 1'b1);
    hits.idle_cycles(100, 4);
    run_random(1);
    sb.drain();
    sb.check_reject_counters();
    i2c.reg_check_model(RegCntFcmdInvalid, "CNT_FCMD_INVALID");
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
  endtask

  task automatic run_register_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "register_map": test_register_map();
      "register_clamp": test_register_clamp();
      "counter_saturation": test_counter_saturation();
      default: found = 1'b0;
    endcase
  endtask
