// Latency with one region offset everywhere, included in module tb

  // Table word accepting every entry of one region, bend and Δt bin
  function automatic longint unsigned accept_word(input int bend, input int dt_bin);
    longint unsigned word;
    word = 0;
    for (int entry = 0; entry < 16; entry++) begin
      word |= 64'(8 | ((entry ^ (bend & 7) ^ dt_bin) & 7)) << (4 * entry);
    end
    return word;
  endfunction

  // Reset, then a table of the given bends in Δt bin 4 of every region, written over I2C
  task automatic bring_up_bends(input int bends[$]);
    int addresses[$];
    int mismatches_before;
    int shadow;
    string bend_list;

    apply_reset();
    i2c.wait_status_bit(StatusInitDone, 1'b1);

    // Write the shadow words
    for (int region = 0; region < 8; region++) begin
      foreach (bends[index]) begin
        int words[$];
        longint unsigned data;
        addresses.push_back((region << 8) | ((bends[index] & 'h1F) << 3) | 4);
        data = accept_word(bends[index], 4);
        if (region == 0) bend_list = {bend_list, $sformatf("%s%0d", index > 0 ? ", " : "", bends[index])};
        words = {addresses[$]};
        for (int half = 0; half < 4; half++) words.push_back(int'(data[16*half+:16]));
        burst_write(RegTableAddr, words);
      end
    end
    $display("tb: %0d table words written over I2C, bends %s in every region", addresses.size(), bend_list);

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

  // Even grid of 256 clusters per region and layer at a bend window of 15 and one region offset
  // everywhere, one crossing at each row tolerance, each held to the latency target on its own
  task automatic offset_latency(input string name, input int offset, input int bends[$],
                                input int tolerances[2], input int shifts[2], input int dt_mins[2],
                                input int spans[2]);
    int offsets[8];

    bring_up_bends(bends);
    i2c.reg_write(RegBendWindow, 15);
    offsets = '{default: offset};
    set_offsets(offsets);
    hm_require_exact(1);
    for (int index = 0; index < 2; index++) begin
      int handle;
      i2c.reg_write(RegRowTolerance, tolerances[index]);
      hm_latency_clear();
      handle = hm_xing_new();
      hm_gen_clear();
      void'(hm_gen_even_grid(4, shifts[index], 40, dt_mins[index], spans[index]));
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 500));
      $display("tb: crossing %0d: 256 clusters per region and layer, region offset %0d, tops %0d rows off, row tolerance %0d",
               index, offset, shifts[index], tolerances[index]);
      hits.run_crossing(handle, xing_defaults(1200));
      sb.drain();
      check_latency(700);
    end

    report_checks(name);
    $display("tb: most stubs passed in one crossing: %0d", hm_passed_max());
    if (hm_passed_max() > 512) fail($sformatf("%0d stubs passed, over the 512 of the target", hm_passed_max()));
  endtask

  // Every region at -16: bend 0 lies eight columns left, so each lane reads its left neighbour's tail band
  task automatic test_even_regions_offset_low_latency();
    offset_latency("even_regions_offset_low_latency", -16, {-2, 0, 2}, '{8, 511}, '{40, 1}, '{-3, -5},
                   '{4, 16});
  endtask

  // Every region at 15: bends -1 and 1 lie seven and eight columns right, and bend -3 catches the last
  // bottoms of region 7
  task automatic test_even_regions_offset_high_latency();
    offset_latency("even_regions_offset_high_latency", 15, {-3, -1}, '{8, 511}, '{29, 1}, '{-3, -7},
                   '{4, 16});
  endtask

  task automatic run_offset_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "even_regions_offset_low_latency": test_even_regions_offset_low_latency();
      "even_regions_offset_high_latency": test_even_regions_offset_high_latency();
      default: found = 1'b0;
    endcase
  endtask
