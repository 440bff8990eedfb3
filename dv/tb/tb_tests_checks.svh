// Histogram, readback and SECDED counting cases, included in module tb

  import "DPI-C" function void hm_stub_buffer_error_every(input int kind);
  import "DPI-C" function void hm_readback_running(input int on);
  import "DPI-C" function void hm_frag_error(input int layer, input int boundary, input int side,
                                             input int row, input int kind);

  localparam int HistLayer0First = 96;
  localparam int HistLayer1First = 512 + 352;
  localparam int HistColumns = 64;

  // Clean hits in columns 96 to 159 of layer 0 and 352 to 415 of layer 1, a few pairs elsewhere
  function automatic int hist_column_crossing(input int variant, input int spread = 300);
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int col = 0; col < HistColumns; col++) begin
      for (int hit = 0; hit <= (col + variant) % 3; hit++) begin
        hm_gen_pixel(0, 96 + col, (col * 5 + hit * 83 + variant * 7) % 256, 150, 5);
        hm_gen_pixel(1, 352 + col, (col * 11 + hit * 71 + variant * 3) % 256, 150, 5);
      end
    end
    hm_gen_pairs(8, 200, 300, 0);
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, spread));
    return handle;
  endfunction

  task automatic hist_read_columns(input string label);
    hist_read_bins(HistLayer0First, HistColumns, {label, ", layer 0"});
    hist_read_bins(HistLayer1First, HistColumns, {label, ", layer 1"});
  endtask

  // Wait for the frames and for the last counted crossing to reach the bins
  task automatic hist_settle();
    sb.drain();
    hist_wait_idle();
  endtask

  task automatic hist_check_state(input string label);
    i2c.reg_check_model(RegHistCount, {"HIST_COUNT ", label});
    i2c.reg_check_model(RegHistStatus, {"HIST_STATUS ", label});
  endtask

  // Reset in mid-crossing clears the bins and HIST_COUNT, and counting then starts from zero
  task automatic test_hist_reset();
    int handle;
    xing_opts_t opts;

    options_to_model();
    bring_up();
    i2c.reg_write(RegHistCrossings, 5);
    i2c.reg_write(RegHistControl, HistControlEnable);
    for (int index = 0; index < 2; index++) hits.run_crossing(hist_column_crossing(index), xing_defaults(640));
    hist_settle();
    hist_check_state("after two counted crossings");
    hist_read_columns("before reset");

    // The hits end before the reset, because hits after its release count as out of window
    $display("tb: reset inside the window of a counted crossing");
    handle = hist_column_crossing(2, 200);
    opts = xing_defaults(640);
    opts.model = 1'b0;
    fork
      hits.run_crossing(handle, opts);
      begin
        repeat (230) @(posedge clk);
        #(2.1ns) rst_n = 1'b0;
        $display("tb: reset asserted at cycle %0d", cycle);
        model_running = 1'b0;
        hm_model_reset(int'(TimeWalkEnable));
        repeat (12) @(posedge clk);
        #(3.3ns) rst_n = 1'b1;
        @(posedge clk);
        reset_release_cycle = cycle;
        i2c.start_now = 1'b1;
        i2c.reg_check(RegHistCount, 0, "HIST_COUNT in the first cycle after reset");
      end
    join
    hm_xing_discard(handle, 0);
    i2c.reg_check_model(RegHistControl, "HIST_CONTROL after reset");
    i2c.reg_check_model(RegHistCrossings, "HIST_CROSSINGS after reset");
    hist_check_state("after reset");
    hist_read_columns("after reset");

    $display("tb: counting after reset starts from zero");
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    load_table(table_bends);
    set_control(1'b0, 1'b0, 1'b1);
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    i2c.reg_write(RegHistControl, HistControlEnable);
    hits.run_crossing(hist_column_crossing(3), xing_defaults(640));
    hist_freeze();
    hist_read_columns("one crossing after reset");
    sb.check_reject_counters();
  endtask

  // CONTROL.clear_counters, between crossings and inside a counted one, leaves bins and HIST_COUNT
  task automatic test_hist_clear_counters();
    int handle;

    options_to_model();
    bring_up();
    i2c.reg_write(RegHistControl, HistControlEnable);
    for (int index = 0; index < 2; index++) hits.run_crossing(hist_column_crossing(index), xing_defaults(640));
    hist_settle();
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES before the clear");

    $display("tb: counter clear between crossings");
    set_control(1'b1, 1'b0, 1'b0, 1'b1);
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES after the clear");
    hist_check_state("after the counter clear");
    hist_read_columns("after the counter clear");

    // The crossing has no reject, so the clear takes nothing from the counters the model keeps.
    // The write's last byte ends about 1,100 cycles after it begins, inside the window.
    $display("tb: counter clear while a counted crossing is being received");
    handle = hist_column_crossing(2, 500);
    fork
      begin
        set_control(1'b1, 1'b0, 1'b0, 1'b1);
        $display("tb: counters cleared at cycle %0d, crossing started at cycle %0d", cycle,
                 last_start_cycle);
      end
      begin
        hits.idle_cycles(700);
        hits.run_crossing(handle, xing_defaults(640));
      end
    join
    hist_settle();
    hist_check_state("after a clear inside a counted crossing");
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
    hist_read_columns("after a clear inside a counted crossing");
    sb.check_reject_counters();
  endtask

  // HIST_STATUS.done follows HIST_COUNT and HIST_CROSSINGS as a level
  task automatic test_hist_done_level();
    options_to_model();
    bring_up();
    i2c.reg_write(RegHistCrossings, 2);
    i2c.reg_write(RegHistControl, HistControlEnable);
    hist_check_state("before counting");
    for (int index = 0; index < 3; index++) hits.run_crossing(hist_column_crossing(index), xing_defaults(640));
    hist_settle();
    hist_check_state("with the limit of 2 reached after 3 crossings");

    $display("tb: limit lowered below the count, done stays set");
    i2c.reg_write(RegHistCrossings, 1);
    hist_check_state("with the limit lowered to 1");

    $display("tb: limit raised above the count, done clears and counting resumes");
    i2c.reg_write(RegHistCrossings, 4);
    hist_check_state("with the limit raised to 4");
    hits.run_crossing(hist_column_crossing(3), xing_defaults(640));
    hist_settle();
    hist_check_state("after one more crossing");
    for (int index = 0; index < 2; index++) hits.run_crossing(hist_column_crossing(4 + index), xing_defaults(640));
    hist_settle();
    hist_check_state("with the limit of 4 reached");
    hist_read_columns("limit of 4");

    $display("tb: no limit, done clears");
    i2c.reg_write(RegHistCrossings, 0);
    hist_check_state("without a limit");
    hits.run_crossing(hist_column_crossing(6), xing_defaults(640));
    hist_settle();
    hist_check_state("one crossing without a limit");

    $display("tb: done does not depend on the enable");
    i2c.reg_write(RegHistCrossings, 3);
    hist_freeze();
    i2c.reg_write(RegHistControl, HistControlClear);
    hist_check_state("after a histogram clear with a limit of 3");
    hist_read_columns("after a histogram clear");
    sb.check_reject_counters();
  endtask

  // Readback

  // Table words live in eight region macros of TableMacroWords words, and the 64 data bits fill RAM bits 63:0
  function automatic string table_macro(input int copy, input int bank, input int word);
    return $sformatf("u_table.,g_lane[%0d].,g_copy[%0d].,g_bank[%0d].", word / TableMacroWords, copy, bank);
  endfunction

  // CRC-16 of one bank with the data bits of one word flipped, as a readback reads them
  function automatic logic [15:0] table_crc_flipped(input int bank, input int flipped_word,
                                                    input logic [63:0] flips);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int word = 0; word < 2048; word++) begin
      logic [63:0] value;
      value = hm_table_word(bank, word);
      if (word == flipped_word) value ^= flips;
      for (int index = 63; index >= 0; index--) begin
        logic feedback;
        feedback = crc[15] ^ value[index];
        crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
      end
    end
    return crc;
  endfunction

  task automatic readback_run(input logic [15:0] crc0, input logic [15:0] crc1, input int single_expected,
                              input int double_expected, input string label);
    int status;
    longint started;
    i2c.reg_write(RegControl, control_value | (1 << ControlReadbackStart));
    started = cycle;
    i2c.wait_status_bit(StatusReadbackBusy, 1'b0);
    $display("tb: %s: readback_busy seen clear %0d cycles after the start", label, cycle - started);
    i2c.reg_check(RegReadbackCrc0, int'(crc0), {"READBACK_CRC0 ", label});
    i2c.reg_check(RegReadbackCrc1, int'(crc1), {"READBACK_CRC1 ", label});
    i2c.reg_read(RegStatus, status);
    if (((status >> StatusReadbackSingle) & 1) != single_expected ||
        ((status >> StatusReadbackDouble) & 1) != double_expected) begin
      fail($sformatf("%s: STATUS 0x%04h, expected readback_single %0d readback_double %0d", label, status,
                     single_expected, double_expected));
    end
  endtask

  // A double error enters the readback CRC with its data bits as read, and nothing is written back
  task automatic test_readback_uncorrectable();
    int shadow;
    int words[2];
    logic [63:0] flips;
    logic [15:0] clean;
    logic [15:0] flipped;
    int addrs[$];
    string names[$];

    addrs = {RegCntTableSingle, RegCntTableDouble, RegCntScrubSingle, RegCntScrubDouble};
    names = {"CNT_TABLE_SINGLE", "CNT_TABLE_DOUBLE", "CNT_SCRUB_SINGLE", "CNT_SCRUB_DOUBLE"};
    bring_up();
    i2c.reg_check(RegReadbackCrc0, 'hFFFF, "READBACK_CRC0 before any readback");
    i2c.reg_check(RegReadbackCrc1, 'hFFFF, "READBACK_CRC1 before any readback");
    shadow = hm_bank_select() ^ 1;
    load_table(0);
    clean = table_crc(shadow);
    readback_run(clean, clean, 0, 0, "clean shadow bank");

    // Two data bits of a word in copy 0, two check bits of another word in copy 1
    words = '{(2 << 8) | 17, (6 << 8) | 33};
    flips = (64'd1 << 3) | (64'd1 << 40);
    $display("tb: double error in data bits 3 and 40 of copy 0 word %0d, in check bits of copy 1 word %0d",
             words[0], words[1]);
    ram_error(table_macro(0, shadow, words[0]), 256, 72, words[0] % TableMacroWords, 512'(flips));
    if (ram_applied != 1) fail($sformatf("%0d RAMs changed for copy 0, expected 1", ram_applied));
    ram_error(table_macro(1, shadow, words[1]), 256, 72, words[1] % TableMacroWords,
              (512'd1 << 65) | (512'd1 << 70));
    if (ram_applied != 1) fail($sformatf("%0d RAMs changed for copy 1, expected 1", ram_applied));
    flipped = table_crc_flipped(shadow, words[0], flips);
    readback_run(flipped, clean, 0, 1, "with two double errors");
    readback_run(flipped, clean, 0, 1, "again, as nothing was written back");
    check_counters(addrs, names);

    $display("tb: rewrite the two words, then a clean pass");
    for (int index = 0; index < 2; index++) begin
      int data[$];
      data = {words[index]};
      for (int half = 0; half < 4; half++) data.push_back(int'(hm_table_word(shadow, words[index]) >> (16 * half)) & 'hFFFF);
      burst_write(RegTableAddr, data);
    end
    readback_run(clean, clean, 0, 0, "after the rewrite");
    run_random(2);
    sb.drain();
    check_counters(addrs, names);
  endtask

  // A shadow write during a readback is refused and leaves the pass alone
  task automatic test_readback_write_refused();
    int shadow;
    int status;
    int staged[$];
    logic [15:0] clean;
    longint started;

    bring_up();
    shadow = hm_bank_select() ^ 1;
    load_table(0);
    clean = table_crc(shadow);

    // Stage three halves first, so that one short transfer completes the word during the pass
    staged = {5, 'h1111, 'h2222, 'h3333};
    burst_write(RegTableAddr, staged);
    i2c.reg_write(RegControl, control_value | (1 << ControlReadbackStart));
    started = cycle;
    hm_readback_running(1);
    i2c.reg_write(RegTableData0 + 3, 'h4444);
    $display("tb: shadow word completed %0d cycles after the readback start", cycle - started);
    i2c.reg_read(RegStatus, status);
    $display("tb: STATUS 0x%04h %0d cycles after the readback start", status, cycle - started);
    i2c.wait_status_bit(StatusReadbackBusy, 1'b0);
    hm_readback_running(0);
    $display("tb: readback_busy seen clear %0d cycles after the start", cycle - started);
    i2c.reg_check(RegReadbackCrc0, int'(clean), "READBACK_CRC0 after a refused write");
    i2c.reg_check(RegReadbackCrc1, int'(clean), "READBACK_CRC1 after a refused write");
    i2c.reg_check(RegStatus, 3 | (int'(shadow == 0) << StatusBankSelect) | (1 << StatusShadowRefused),
              "STATUS after a write refused during the readback");
    i2c.reg_check_model(RegCntShadowRefused, "CNT_SHADOW_REFUSED");
    i2c.reg_check_model(RegTableAddr, "TABLE_ADDR after the refused write");

    $display("tb: the same word written after the pass is taken");
    i2c.reg_write(RegStatus, 1 << StatusShadowRefused);
    staged = {5, 'h1111, 'h2222, 'h3333, 'h4444};
    burst_write(RegTableAddr, staged);
    readback_run(table_crc(shadow), table_crc(shadow), 0, 0, "after the accepted write");
    i2c.reg_check(RegStatus, 3 | (int'(shadow == 0) << StatusBankSelect), "STATUS at the end");
    i2c.reg_check_model(RegCntShadowRefused, "CNT_SHADOW_REFUSED at the end");
  endtask

  // SECDED counters

  // A top at the right edge of region 3 with bottoms in region 3, region 4 or both, optionally a bottom in
  // region 2 too far away to pair with it, and two pairs elsewhere
  function automatic int store_count_crossing(input bit bottom3, input bit bottom4, input bit bottom2 = 1'b0);
    int handle;
    handle = hm_xing_new();
    push_hit(handle, 1, 5, 255, 100, 20, 6);
    if (bottom3) push_hit(handle, 0, 5, 255, 100, 20, 6);
    if (bottom4) push_hit(handle, 0, 5, 256, 103, 20, 6);
    if (bottom2) push_hit(handle, 0, 5, 150, 100, 20, 6);
    push_pair(handle, 7, 20, 60);
    push_pair(handle, 7, 400, 180);
    return handle;
  endfunction

  // Every lane that reads a top store word counts its error. The lanes of regions 3 and 4 must read the
  // top, since it lies in the bend window of their bottoms, and the lane of region 2 may read it, so the
  // counts of the last two steps are ranges.
  task automatic test_store_error_counting();
    int addrs[$];
    string names[$];
    bit bottoms[6][3];
    int kinds[6];

    addrs = {RegCntStoreSingle, RegCntStoreDouble};
    names = {"CNT_STORE_SINGLE", "CNT_STORE_DOUBLE"};
    bottoms = '{'{1'b1, 1'b1, 1'b0}, '{1'b1, 1'b1, 1'b0}, '{1'b0, 1'b1, 1'b0}, '{1'b0, 1'b1, 1'b0},
                '{1'b0, 1'b1, 1'b1}, '{1'b1, 1'b1, 1'b1}};
    kinds = '{1, 2, 1, 2, 1, 2};
    bring_up();
    i2c.reg_write(RegRowTolerance, 8);
    hits.run_crossing(store_count_crossing(1'b1, 1'b1), xing_defaults(640));
    sb.drain();
    for (int step = 0; step < 6; step++) begin
      $display("tb: %s error in the top word of region 3, bottoms in region 3 %0d, region 4 %0d and region 2 %0d",
               kinds[step] == 1 ? "single" : "double", bottoms[step][0], bottoms[step][1], bottoms[step][2]);
      ram_error("g_store[1].,g_region[3].", 256, 48, -1,
                kinds[step] == 1 ? 512'(1) << 17 : (512'(1) << 6) | (512'(1) << 33), RamFlipAfterWrite, 1);
      hm_store_error(1, 510, 200, kinds[step]);
      hits.run_crossing(store_count_crossing(bottoms[step][0], bottoms[step][1], bottoms[step][2]),
                        xing_defaults(640));
      sb.drain();
      if (ram_applied != 1) fail("the store error was not planted");
      check_counters(addrs, names);
    end
    run_random(1);
    sb.drain();
    check_counters(addrs, names);
    sb.check_reject_counters();
  endtask

  // Each stub has its own code: an error in the word of a lone stub counts one stub
  task automatic test_stub_buffer_error_counting();
    int addrs[$];
    string names[$];

    addrs = {RegCntStubBufferSingle, RegCntStubBufferDouble};
    names = {"CNT_STUB_BUFFER_SINGLE", "CNT_STUB_BUFFER_DOUBLE"};
    bring_up();
    for (int step = 0; step < 4; step++) begin
      int handle;
      int kind;
      logic [511:0] mask;
      kind = step % 2 + 1;
      mask = '0;
      for (int quarter = 0; quarter < 4; quarter++) begin
        mask[39 * quarter + 2 * step] = 1'b1;
        if (kind == 2) mask[39 * quarter + 2 * step + 1] = 1'b1;
      end
      $display("tb: %s error in every stub code of the first buffer word read, one stub in the crossing",
               kind == 1 ? "single" : "double");
      ram_error("u_packer.", 0, 0, -1, mask, RamFlipBeforeRead, 1);
      hm_stub_buffer_error_every(kind);
      handle = hm_xing_new();
      push_pair(handle, 9, 64 * (step + 2) + 30, 40 + 30 * step);
      hits.run_crossing(handle, xing_defaults(640));
      sb.drain();
      if (ram_applied != 1) fail("the stub buffer error was not planted");
      check_counters(addrs, names);
    end
    run_random(1);
    sb.drain();
    check_counters(addrs, names);
  endtask

  // Fragment stores

  localparam int FragBoundary = 3;
  localparam int FragCount = 16;
  localparam int FragStoreSlotWords = 64;
  localparam int FragStoreDepth = 4 * FragStoreSlotWords;

  function automatic int frag_row(input int index);
    return 10 + 14 * index;
  endfunction

  // Sixteen one-pixel fragment pairs across boundary 3 in both layers. The right fragments close one by
  // one from offset 30 to 405 and their partners arrive from offset 450. The first five right runs are
  // fetched as they are written, and the sixth to twelfth only once the walk has started, from the store.
  function automatic int frag_crossing();
    int handle;
    int left_col;
    handle = hm_xing_new();
    left_col = FragBoundary * 64 - 1;
    for (int layer = 0; layer < 2; layer++) begin
      for (int index = 0; index < FragCount; index++) begin
        push_hit(handle, layer, index, left_col + 1, frag_row(index), 20, 6);
      end
      for (int index = 0; index < FragCount; index++) begin
        push_hit(handle, layer, 30 + 25 * index, left_col + 2, frag_row(index) + 2, 20, 6);
      end
      for (int index = 0; index < FragCount; index++) begin
        push_hit(handle, layer, 450 + 2 * index, left_col, frag_row(index), 20, 6);
      end
      push_hit(handle, layer, 40, 20, 60, 20, 6);
      push_hit(handle, layer, 40, 400, 180, 20, 6);
    end
    return handle;
  endfunction

  // Flip the given bits in the store word of the nth fragment written at the boundary of layer 1,
  // counting the earlier store writes with an empty mask
  task automatic frag_plant(input int target, input logic [511:0] mask, output bit planted);
    string path;
    path = $sformatf("g_layer[1].,g_merger[%0d].,u_merger.,_store", FragBoundary);
    planted = 1'b0;
    for (int write = 0; write <= target; write++) begin
      int waited;
      ram_error(path, FragStoreDepth, 0, -1, write == target ? mask : '0, RamFlipAfterWrite, 1);
      waited = 0;
      while (ram_applied == 0 && waited < 400) begin
        @(posedge clk);
        waited++;
      end
      if (ram_applied == 0) begin
        fail($sformatf("store write %0d of merger %0d not seen within %0d cycles", write, FragBoundary,
                       waited));
        ram_cancel();
        return;
      end
      $display("tb: fragment store write %0d seen at cycle %0d, address %0d of %s", write, cycle, ram_last_index,
               ram_last_path);
      // Each right fragment here is one hit, numbered in row order, and they close in that order
      if (!contains(ram_last_path, "u_right_store") || ram_last_index % FragStoreSlotWords != write) begin
        fail($sformatf("store write %0d of merger %0d is not right fragment %0d", write, FragBoundary, write));
      end
    end
    planted = 1'b1;
  endtask

  // Single and double errors in fragment store words while fragments merge across a bus boundary
  task automatic test_fragment_store_errors();
    int targets[4];
    int kinds[4];
    int addrs[$];
    string names[$];

    addrs = {RegCntFragSingle, RegCntFragDouble};
    names = {"CNT_FRAG_SINGLE", "CNT_FRAG_DOUBLE"};
    targets = '{5, 7, 10, 6};
    kinds = '{1, 2, 2, 1};
    bring_up();
    hits.run_crossing(frag_crossing(), xing_defaults(640));
    sb.drain();
    check_counters(addrs, names);
    for (int step = 0; step < 4; step++) begin
      bit planted;
      $display("tb: %s error in right fragment %0d of boundary %0d, layer 1",
               kinds[step] == 1 ? "single" : "double", targets[step], FragBoundary);
      hm_frag_error(1, FragBoundary, 1, frag_row(targets[step]), kinds[step]);
      fork
        hits.run_crossing(frag_crossing(), xing_defaults(640));
        frag_plant(targets[step], kinds[step] == 1 ? 512'(1) << (7 + 9 * step) :
                                  (512'(1) << (2 + step)) | (512'(1) << (40 + step)), planted);
      join
      sb.drain();
      check_counters(addrs, names);
    end
    run_random(2);
    sb.drain();
    check_counters(addrs, names);
    sb.check_reject_counters();
  endtask

  // Histogram clear during a counted crossing

  typedef struct {
    int layer;
    int col;
    int hits;
    int offset;
  } hist_column_t;

  // Columns of one bus each: a bus adds a column's words when it moves to another column or the
  // window closes, so a column is in the bins after the clear when that happens after the clear
  task automatic test_hist_clear_counted();
    hist_column_t columns[$];
    int           expected[int];
    int           handle;
    int           reads[4][2] = '{'{0, 16}, '{128, 16}, '{512 + 256, 16}, '{512 + 296, 8}};
    longint       started;
    longint       write_begin;
    longint       write_end;
    int           write_cycles;
    int           value;
    int           mismatches;

    // Before the clear: bus 0 (columns 5, 6, 7), bus 2 (130, 131, 132) and layer 1 bus 4 (260, 261).
    // After it: bus 2 moves on to column 140, layer 1 bus 4 to column 300.
    columns = '{'{0, 5, 3, 10}, '{0, 6, 2, 30}, '{0, 7, 4, 50}, '{0, 130, 2, 10}, '{0, 131, 3, 30},
                '{0, 132, 2, 50}, '{0, 140, 3, 450}, '{1, 260, 2, 10}, '{1, 261, 3, 30},
                '{1, 300, 2, 450}};
    foreach (columns[index]) begin
      int bin;
      bin = columns[index].layer * 512 + columns[index].col;
      expected[bin] = 0;
    end
    foreach (columns[index]) begin
      int bin;
      int late;
      bin = columns[index].layer * 512 + columns[index].col;
      late = columns[index].col == 7 || columns[index].col == 132 || columns[index].col == 140 ||
             columns[index].col == 261 || columns[index].col == 300;
      if (late) expected[bin] = columns[index].hits;
    end

    options_to_model();
    bring_up();
    i2c.reg_write(RegHistControl, HistControlEnable);
    hits.run_crossing(hist_column_crossing(0), xing_defaults(640));
    hist_settle();

    // Time one write, so that the clear can be placed in the crossing's quiet middle
    write_begin = cycle;
    i2c.reg_write(RegHistControl, HistControlEnable);
    write_cycles = int'(cycle - write_begin);
    $display("tb: a register write takes %0d cycles", write_cycles);

    handle = hm_xing_new();
    foreach (columns[index]) begin
      for (int hit = 0; hit < columns[index].hits; hit++) begin
        int lane;
        lane = columns[index].layer * 8 + columns[index].col / 64;
        hm_xing_push(handle, lane, columns[index].offset + 4 * hit,
                     hm_hit_word(columns[index].col, 20 + 40 * hit, 60, 5));
      end
    end
    write_begin = cycle;
    fork
      begin
        i2c.reg_write(RegHistControl, HistControlEnable | HistControlClear);
        write_end = cycle;
      end
      begin
        hits.idle_cycles(write_cycles - 250);
        started = cycle + 2;
        hits.run_crossing(handle, xing_defaults(640));
      end
    join
    $display("tb: histogram clear ended %0d cycles after the start of the counted crossing",
             write_end - started);
    if (write_end - started < 150 || write_end - started > 400) begin
      fail("the histogram clear did not fall between the early and the late columns");
    end
    sb.drain();
    hist_wait_idle();

    // HIST_COUNT stays zero for the crossing, and the bins hold the words added after the clear
    i2c.reg_check(RegHistCount, 0, "HIST_COUNT after a clear inside a counted crossing");
    mismatches = 0;
    foreach (reads[group]) begin
      int words[$];
      bit acked;
      i2c.reg_write(RegHistAddr, reads[group][0]);
      i2c.read(RegHistData, reads[group][1], words, acked);
      if (!acked || words.size() != reads[group][1]) fail("histogram read not acknowledged");
      foreach (words[index]) begin
        int bin;
        int want;
        bin = reads[group][0] + index;
        want = expected.exists(bin) ? expected[bin] : 0;
        if (words[index] != want) begin
          mismatches++;
          fail($sformatf("bin %0d (layer %0d column %0d) reads %0d, expected %0d", bin, bin >> 9, bin & 511,
                         words[index], want));
        end
      end
    end
    $display("tb: %0d bins read after the clear, %0d mismatches", 56, mismatches);

    // The next counted crossing is the first one counted
    hits.run_crossing(light_crossing(), xing_defaults(640));
    sb.drain();
    hist_wait_idle();
    i2c.reg_check(RegHistCount, 1, "HIST_COUNT after the next counted crossing");
    i2c.reg_read(RegHistStatus, value);
    if (value != 0) fail($sformatf("HIST_STATUS = 0x%04h, expected 0", value));
    sb.check_reject_counters();
  endtask

  task automatic run_checks_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "hist_reset": test_hist_reset();
      "hist_clear_counters": test_hist_clear_counters();
      "hist_done_level": test_hist_done_level();
      "readback_uncorrectable": test_readback_uncorrectable();
      "readback_write_refused": test_readback_write_refused();
      "store_error_counting": test_store_error_counting();
      "stub_buffer_error_counting": test_stub_buffer_error_counting();
      "fragment_store_errors": test_fragment_store_errors();
      "hist_clear_counted": test_hist_clear_counted();
      default: found = 1'b0;
    endcase
  endtask
