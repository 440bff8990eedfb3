// SRAM error, readback and start-up cases, included in module tb

  // Bring-up without a table: the all-zero active bank rejects every stub
  task automatic bring_up_bare();
    apply_reset();
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
  endtask

  // One bottom and one top hit with the same pixel and time, a stub of bend 0
  function automatic void push_pair(input int handle, input int offset, input int col, input int row,
                                    input int toa = 20);
    push_hit(handle, 0, offset, col, row, toa, 6);
    push_hit(handle, 1, offset, col, row, toa, 6);
  endfunction

  // Pairs in every region, and exactly one pair in the given region
  function automatic int pair_crossing(input int lone_region, input int rows = 6);
    int handle;
    handle = hm_xing_new();
    for (int region = 0; region < 8; region++) begin
      int count;
      count = region == lone_region ? 1 : rows;
      for (int index = 0; index < count; index++) push_pair(handle, 5 + index, 64 * region + 20, 100 + 20 * index);
    end
    return handle;
  endfunction

  task automatic check_counters(input int addrs[$], input string names[$]);
    foreach (addrs[index]) i2c.reg_check_model(addrs[index], names[index]);
  endtask

  // CRC-16 of one bank as the readback computes it, from the model's words
  function automatic logic [15:0] table_crc(input int bank);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int word = 0; word < 2048; word++) begin
      logic [63:0] value;
      value = hm_table_word(bank, word);
      for (int index = 63; index >= 0; index--) begin
        logic feedback;
        feedback = crc[15] ^ value[index];
        crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
      end
    end
    return crc;
  endfunction

  // Start a readback, wait for its end and check both CRCs and the two result bits
  task automatic readback_check(input int single_expected, input int double_expected,
                                input bit check_crc1 = 1'b1);
    int status;
    logic [15:0] expected;
    expected = table_crc(hm_bank_select() ^ 1);
    i2c.reg_write(RegControl, control_value | (1 << ControlReadbackStart));
    i2c.wait_status_bit(StatusReadbackBusy, 1'b0);
    i2c.reg_check(RegReadbackCrc0, int'(expected), "READBACK_CRC0");
    if (check_crc1) i2c.reg_check(RegReadbackCrc1, int'(expected), "READBACK_CRC1");
    i2c.reg_read(RegStatus, status);
    if (((status >> StatusReadbackSingle) & 1) != single_expected ||
        ((status >> StatusReadbackDouble) & 1) != double_expected) begin
      fail($sformatf("STATUS 0x%04h after readback, expected readback_single %0d readback_double %0d",
                     status, single_expected, double_expected));
    end
  endtask

  // STATUS.init_done cannot be set before every mask word has been written
  task automatic test_init_order();
    int status;
    longint sampled;

    apply_reset();
    i2c.start_now = 1'b1;
    i2c.reg_read(RegStatus, status);
    sampled = i2c.data_cycle - reset_release_cycle;
    $display("tb: STATUS = 0x%04h sampled about %0d cycles after reset release", status, sampled);
    if (sampled >= 1000) fail($sformatf("the first STATUS read came %0d cycles after release, too late", sampled));
    if ((status & 1) != 0) begin
      fail($sformatf("STATUS.init_done set %0d cycles after reset release, before 1,024 mask words can be written",
                     sampled));
    end
    hits.idle_cycles(20, 3);
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    $display("tb: init done seen %0d cycles after reset release", i2c.data_cycle - reset_release_cycle);
    sb.check_reject_counters();
  endtask

  // Open-cluster table overflow on both layers, then on the top layer alone
  task automatic test_cluster_table_full();
    bring_up_bare();
    for (int index = 0; index < 3; index++) begin
      int handle;
      handle = hm_xing_new();
      hm_gen_clear();
      for (int row = 0; row < 256; row += 2) begin
        if (index != 1) hm_gen_pixel(0, 140, row, 30, 5);
        hm_gen_pixel(1, 330 + index, row, 30, 5);
      end
      void'(gen_keep(handle, 20, 5, 5, 2, 40, 0, 300));
      hits.run_crossing(handle, xing_defaults(640));
    end
    sb.drain();
    i2c.reg_check_model(RegCntClusterTableFull, "CNT_CLUSTER_TABLE_FULL");
    sb.check_reject_counters();
  endtask

  // Clusters that reach the last column of a bus from the column before it, where the close
  // position depends on the largest row of both columns
  task automatic test_cluster_last_column();
    int cols[$];
    int rows[$];
    bring_up_bare();
    // Column offsets from the last column and rows, one group of hits each
    cols = {1, 0, 0,  1, 1, 0, 0,  1, 1, 0, 0,  1, 0, 0, 0,  1, 1, 1, 0, 0};
    rows = {10, 11, 12,  39, 40, 38, 41,  60, 62, 61, 63,  80, 79, 81, 82,  100, 101, 103, 99, 104};
    for (int index = 0; index < 2; index++) begin
      int handle;
      handle = hm_xing_new();
      hm_gen_clear();
      for (int bus = 0; bus < 8; bus++) begin
        for (int layer = 0; layer < 2; layer++) begin
          foreach (cols[hit]) begin
            hm_gen_pixel(layer, 64 * bus + 63 - cols[hit], rows[hit] + 3 * index + bus, 30 + (hit % 2), 5);
            hm_gen_pixel(layer, 64 * bus + 30 - cols[hit], rows[hit] + 3 * index + bus, 30, 5);
          end
        end
      end
      void'(gen_keep(handle, 10, 5, 5, 2, 30, 0, 300));
      hits.run_crossing(handle, xing_defaults(640));
    end
    sb.drain();
    sb.check_reject_counters();
  endtask

  // Single and double errors in mask words of both layers, seen by hits and by a fetch
  task automatic test_mask_errors();
    string  paths[2];
    int     words[2];
    int     buses[2];
    int     data[2];
    int     addrs[$];
    string  names[$];

    paths = '{"g_layer[0].,g_lane[2].,u_mask.", "g_layer[1].,g_lane[5].,u_mask."};
    buses = '{2, 5};
    words = '{34, 77};
    data = '{'h00FF, 'h0F0F};
    addrs = {RegCntMaskSingle, RegCntMaskDouble};
    names = {"CNT_MASK_SINGLE", "CNT_MASK_DOUBLE"};

    bring_up_bare();
    for (int layer = 0; layer < 2; layer++) mask_write(layer, buses[layer], words[layer], data[layer]);
    i2c.wait_status_bit(StatusMaskBusy, 1'b0);

    for (int step = 0; step < 4; step++) begin
      int handle;
      case (step)
        1: begin
          $display("tb: single errors in mask word %0d of layer 0 and word %0d of layer 1", words[0], words[1]);
          for (int layer = 0; layer < 2; layer++) begin
            ram_error(paths[layer], 1024, 22, words[layer], 512'(1) << (3 + 14 * layer));
            if (ram_applied != 1) fail($sformatf("%0d mask RAMs of layer %0d changed, expected 1", ram_applied, layer));
            hm_mask_error(layer, buses[layer], words[layer], 1);
          end
          mask_check(0, buses[0], words[0], data[0]);
        end
        2: begin
          $display("tb: a second error in each of the two words");
          for (int layer = 0; layer < 2; layer++) begin
            ram_error(paths[layer], 1024, 22, words[layer], 512'(1) << (9 + 11 * layer));
            hm_mask_error(layer, buses[layer], words[layer], 2);
          end
          i2c.reg_write(RegMaskAddr, (1 << 13) | (buses[1] << 10) | words[1]);
          i2c.reg_write(RegMaskCmd, 1);
          i2c.wait_status_bit(StatusMaskBusy, 1'b0);
        end
        3: begin
          $display("tb: rewrite the two words");
          for (int layer = 0; layer < 2; layer++) mask_write(layer, buses[layer], words[layer], data[layer]);
          i2c.wait_status_bit(StatusMaskBusy, 1'b0);
        end
        default: ;
      endcase
      handle = hm_xing_new();
      hm_gen_clear();
      for (int row = 0; row < 16; row++) begin
        hm_gen_pixel(0, 130, 32 + row, 40, 5);
        hm_gen_pixel(1, 324, 208 + row, 40, 5);
      end
      void'(gen_keep(handle, 20, 5, 5, 2, 60, 0, 300));
      hits.run_crossing(handle, xing_defaults(640));
      sb.drain();
      check_counters(addrs, names);
    end
    sb.check_reject_counters();
  endtask

  // Single and double errors in cluster store words and in stub buffer words
  task automatic test_sram_errors();
    int addrs[$];
    string names[$];

    addrs = {RegCntStoreSingle, RegCntStoreDouble};
    names = {"CNT_STORE_SINGLE", "CNT_STORE_DOUBLE"};
    bring_up();
    hits.run_crossing(pair_crossing(3), xing_defaults(640));
    sb.drain();

    // The lone cluster of region 3 is the first word written into that region's store
    for (int layer = 0; layer < 2; layer++) begin
      for (int kind = 1; kind <= 2; kind++) begin
        $display("tb: %s error in the store word of the lone %s cluster of region 3",
                 kind == 1 ? "single" : "double", layer == 0 ? "bottom" : "top");
        ram_error($sformatf("g_store[%0d].,g_region[3].", layer), 256, 48, -1,
                  kind == 1 ? 512'(1) << 11 : (512'(1) << 4) | (512'(1) << 30), RamFlipAfterWrite, 1);
        hm_store_error(layer, 2 * 212, 2 * 100, kind);
        hits.run_crossing(pair_crossing(3), xing_defaults(640));
        sb.drain();
        if (ram_applied != 1) fail("the store error was not planted");
        check_counters(addrs, names);
      end
    end

    // Two bits in each quarter of a buffer word hit the code word of every stub in it, whether the
    // word is laid out stub by stub or data first
    for (int kind = 1; kind <= 2; kind++) begin
      logic [511:0] mask;
      int value;
      mask = '0;
      for (int quarter = 0; quarter < 4; quarter++) begin
        mask[39 * quarter] = 1'b1;
        if (kind == 2) mask[39 * quarter + 1] = 1'b1;
      end
      $display("tb: %s errors in the first stub buffer word read", kind == 1 ? "single" : "double");
      ram_error("u_packer.", 0, 0, -1, mask, RamFlipBeforeRead, 1);
      hm_stub_buffer_error(kind);
      hits.run_crossing(pair_crossing(-1), xing_defaults(640));
      sb.drain();
      if (ram_applied != 1) fail("the stub buffer error was not planted");
      check_counters(addrs, names);
      i2c.reg_read(kind == 1 ? RegCntStubBufferSingle : RegCntStubBufferDouble, value);
      $display("tb: CNT_STUB_BUFFER_%s = %0d, %0d stubs dropped", kind == 1 ? "SINGLE" : "DOUBLE", value,
               hm_buffer_double_dropped());
      if (value < 1) fail("the stub buffer error was not counted");
    end
    run_random(1);
    sb.drain();
    sb.check_reject_counters();
  endtask

  // Scrubber, double error on the word it is correcting, readback CRC and its status bits
  task automatic test_table_scrub();
    int    active;
    string active_path;
    int    value;

    bring_up();
    active = hm_bank_select();
    active_path = $sformatf("u_table.,g_bank[%0d].", active);

    // Words 120 to 135 of a region macro hold bends of 15 and -16, which a bend window of 8 never reads
    $display("tb: single error in word 124 of every active macro, a second error after the scrubber reads it");
    ram_error(active_path, 256, 72, 124, 512'(1) << 5);
    if (ram_applied != 16) fail($sformatf("%0d active table RAMs changed, expected 16", ram_applied));
    ram_error(active_path, 256, 72, 124, 512'(1) << 40, RamFlipAfterRead);
    run_random(16);
    sb.drain();
    if (ram_applied != 16) fail($sformatf("the scrubber read %0d of the 16 words with a planted error", ram_applied));
    ram_cancel();
    i2c.reg_read(RegCntScrubSingle, value);
    if (value != 16) fail($sformatf("CNT_SCRUB_SINGLE = %0d, expected one repair in each of the 16 macros", value));
    i2c.reg_check(RegCntScrubDouble, 0, "CNT_SCRUB_DOUBLE after the repairs");
    i2c.reg_check(RegCntTableSingle, 0, "CNT_TABLE_SINGLE");
    i2c.reg_check_model(RegCntTableDouble, "CNT_TABLE_DOUBLE");

    $display("tb: readback of the all-zero shadow bank");
    readback_check(0, 0);

    $display("tb: readback of a new shadow table with a single error, then a double error");
    load_table(0);
    readback_check(0, 0);
    ram_error($sformatf("u_table.,g_lane[2].,g_copy[0].,g_bank[%0d].", active ^ 1), 256, 72, 7,
              512'(1) << 50);
    readback_check(1, 0);
    ram_error($sformatf("u_table.,g_lane[5].,g_copy[1].,g_bank[%0d].", active ^ 1), 256, 72, 9,
              (512'(1) << 1) | (512'(1) << 2));
    readback_check(1, 1, 1'b0);

    // Errors in every word keep a repair pending in every macro when the swap comes
    $display("tb: single errors in every word of every active macro, then a swap during a readback");
    ram_verbose = 1'b0;
    for (int word = 0; word < 256; word++) ram_error(active_path, 256, 72, word, 512'(1) << (word % 72));
    ram_verbose = 1'b1;
    $display("tb: a swap during the readback restarts it on the new shadow bank");
    hm_table_set_double(active ^ 1, (5 << 8) | 9, 1);
    begin
      logic [7:0] swap_command[$];
      swap_command = {fcmd_word(FcmdSwap, 0)};
      i2c.reg_write(RegControl, control_value | (1 << ControlReadbackStart));
      fcmd.send(swap_command, 1'b0);
      hm_swap_request(1);
      hits.run_crossing(gen_crossing(60, 10, 10, 2, 50), xing_defaults(640));
    end
    i2c.wait_status_bit(StatusReadbackBusy, 1'b0);
    i2c.reg_check(RegReadbackCrc0, int'(table_crc(hm_bank_select() ^ 1)), "READBACK_CRC0 after the restart");
    i2c.reg_check(RegReadbackCrc1, int'(table_crc(hm_bank_select() ^ 1)), "READBACK_CRC1 after the restart");
    i2c.reg_read(RegStatus, value);
    if (((value >> StatusReadbackSingle) & 3) != 1) begin
      fail($sformatf("STATUS 0x%04h after the restart, expected readback_single alone for the unrepaired words",
                     value));
    end
    $display("tb: double error in word 125 of every active macro, never written back");
    active = hm_bank_select();
    ram_error($sformatf("u_table.,g_bank[%0d].", active), 256, 72, 125, (512'(1) << 3) | (512'(1) << 40));
    if (ram_applied != 16) fail($sformatf("%0d active table RAMs changed, expected 16", ram_applied));
    run_random(8);
    sb.drain();
    i2c.reg_read(RegCntScrubDouble, value);
    $display("tb: CNT_SCRUB_DOUBLE = %0d", value);
    if (value < 16) fail($sformatf("CNT_SCRUB_DOUBLE = %0d, expected at least one per macro", value));
    i2c.reg_read(RegCntScrubSingle, value);
    $display("tb: CNT_SCRUB_SINGLE = %0d", value);
    if (value < 17) fail($sformatf("CNT_SCRUB_SINGLE = %0d, expected the 16 repairs, word 7 of region 2 and more",
                                   value));

    i2c.reg_check_model(RegCntTableDouble, "CNT_TABLE_DOUBLE");
  endtask

  // A full stub buffer truncates across crossings; every frame still balances
  task automatic test_stub_buffer_full();
    int frames;
    bring_up();
    i2c.reg_write(RegStubLimit, 1024);
    i2c.reg_write(RegBendWindow, 1);
    hm_set_buffer_loose(1);
    for (int index = 0; index < 4; index++) begin
      int handle;
      handle = hm_xing_new();
      hm_gen_clear();
      for (int col = 2; col < 510; col++) begin
        for (int pair = 0; pair < 2; pair++) begin
          int row;
          row = (col * 7 + index * 3) % 120 + 128 * pair;
          hm_gen_pixel(0, col, row, 20, 6);
          hm_gen_pixel(1, col, row, 20, 6);
        end
      end
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 400));
      hits.run_crossing(handle, xing_defaults(640));
    end
    sb.drain();
    hm_set_buffer_loose(0);
    frames = hm_buffer_truncated_frames();
    $display("tb: %0d frames truncated by a full stub buffer", frames);
    if (frames == 0) fail("no crossing was truncated by a full stub buffer");
    i2c.reg_write(RegStubLimit, 600);
    i2c.reg_write(RegBendWindow, 8);
    run_random(1);
    sb.drain();
    sb.check_reject_counters();
  endtask

  task automatic run_error_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "init_order": test_init_order();
      "cluster_table_full": test_cluster_table_full();
      "cluster_last_column": test_cluster_last_column();
      "mask_errors": test_mask_errors();
      "sram_errors": test_sram_errors();
      "table_scrub": test_table_scrub();
      "stub_buffer_full": test_stub_buffer_full();
      default: found = 1'b0;
    endcase
  endtask
