// Reset, start-up and traffic sequences, included in module tb

  // Reset and idle inputs

  task automatic apply_reset(input int cycles = 20);
    rst_n <= 1'b0;
    hits.idle();
    fcmd.idle();
    i2c.release_bus();
    model_running = 1'b0;
    control_value = 0;
    next_start_cycle = -1;
    repeat (cycles) @(posedge clk);
    hm_model_reset(int'(TimeWalkEnable));
    rst_n <= 1'b1;
    @(posedge clk);
    reset_release_cycle = cycle;
    kick();
  endtask

  // Plant an error in RAMs through the bound probes: at once, or after the next matching
  // write or read. The path is a comma-separated list of parts that the instance path holds.
  task automatic ram_error(input string path, input int depth, input int width, input int word,
                           input logic [511:0] mask, input ram_mode_e mode = RamFlipNow,
                           input int limit = 0);
    ram_generation++;
    ram_target_path = path;
    ram_target_depth = depth;
    ram_target_width = width;
    ram_target_word = word;
    ram_target_mask = mask;
    ram_mode = mode;
    ram_limit = limit;
    ram_applied = 0;
    ->ram_fire;
    if (mode == RamFlipNow) repeat (2) @(posedge clk);
  endtask

  // Withdraw a request that waits for an access
  task automatic ram_cancel();
    ram_generation++;
    @(negedge clk);
  endtask

  // Acceptance table words in the RAMs

  localparam int TableWords = 2048;
  localparam int TableMacroWords = 256;
  localparam int TableRamWidth = 72;

  // Code word of one table word as the shadow write stores it, check bits above the data
  function automatic logic [511:0] table_code_word(input longint unsigned data);
    return 512'({8'(hm_secded_encode(data, 64)), data});
  endfunction

  // Set or compare one word in both copies of a bank; returns the number of RAMs reached
  task automatic table_ram_access(input int bank, input int address, input ram_mode_e mode);
    string         saved_path;
    int            saved_depth;
    int            saved_width;
    int            saved_word;
    logic [511:0]  saved_mask;
    saved_path = ram_target_path;
    saved_depth = ram_target_depth;
    saved_width = ram_target_width;
    saved_word = ram_target_word;
    saved_mask = ram_target_mask;
    ram_error($sformatf("u_table.,g_lane[%0d].,g_bank[%0d].", address / TableMacroWords, bank),
              TableMacroWords, TableRamWidth, address % TableMacroWords,
              table_code_word(hm_table_word(bank, address)), mode);
    // The probes act on the next falling edge
    @(negedge clk);
    @(posedge clk);
    if (ram_applied != 2) begin
      fail($sformatf("table word %0d of bank %0d reached %0d RAMs, expected 2", address, bank,
                     ram_applied));
    end

    // Leave the request as it was for tests that fire the probes directly
    ram_generation++;
    ram_mode = RamFlipNow;
    ram_target_path = saved_path;
    ram_target_depth = saved_depth;
    ram_target_width = saved_width;
    ram_target_word = saved_word;
    ram_target_mask = saved_mask;
    ram_applied = 0;
  endtask

  // Compare the shadow bank's words of the generated table with the model's words, encoded
  task automatic check_shadow_words(input int count);
    int mismatches_before;
    int shadow;
    shadow = hm_bank_select() ^ 1;
    mismatches_before = ram_mismatches;
    for (int index = 0; index < count; index++) begin
      table_ram_access(shadow, hm_gen_table_address(index), RamCheckNow);
    end
    if (ram_mismatches != mismatches_before) begin
      fail($sformatf("%0d shadow RAM words differ from the model's table after the load",
                     ram_mismatches - mismatches_before));
    end else begin
      $display("tb: %0d table words found in both copies of shadow bank %0d", count, shadow);
    end
  endtask

  // Start-up: reset, table load, swap, run

  task automatic write_table_word(input int index);
    int words[$];
    bit acked;
    words = {hm_gen_table_address(index)};
    for (int half = 0; half < 4; half++) words.push_back(int'(hm_gen_table_half(index, half)));
    i2c.write(RegTableAddr, words, acked);
    if (!acked) fail("table write not acknowledged");
  endtask

  // Every generated word over I2C, then a check of the shadow RAMs
  task automatic load_words(input int count);
    for (int index = 0; index < count; index++) write_table_word(index);
    check_shadow_words(count);
  endtask

  // Write every generated word but the last straight into the shadow RAMs and the model, then
  // the last word over I2C, which leaves TABLE_ADDR and the data registers as a full load would
  task automatic preload_words(input int count);
    int shadow;
    shadow = hm_bank_select() ^ 1;
    for (int index = 0; index < count - 1; index++) begin
      i2c.model_write(RegTableAddr, hm_gen_table_address(index));
      for (int half = 0; half < 4; half++) begin
        i2c.model_write(RegTableData0 + half, int'(hm_gen_table_half(index, half)));
      end
      table_ram_access(shadow, hm_gen_table_address(index), RamWriteNow);
    end
    if (count > 0) write_table_word(count - 1);
  endtask

  task automatic load_table(input int bends);
    int count;
    count = hm_gen_table(bends);
    $display("tb: loading %0d table words into the shadow bank", count);
    load_words(count);
  endtask

  task automatic preload_table(input int bends);
    int count;
    count = hm_gen_table(bends);
    $display("tb: preloading %0d table words into the shadow bank, the last one over I2C", count);
    preload_words(count);
  endtask

  task automatic set_control(input bit run, input bit watchdog, input bit swap = 1'b0,
                             input bit clear = 1'b0);
    int value;
    value = int'(run) | (int'(watchdog) << ControlWatchdogEnable) |
            (int'(swap) << ControlSwapRequest) | (int'(clear) << ControlClearCounters);
    i2c.reg_write(RegControl, value);
  endtask

  task automatic bring_up(input bit run = 1'b1);
    apply_reset();
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    $display("tb: init done %0d cycles after reset", cycle - reset_release_cycle);
    if (table_over_i2c) load_table(table_bends);
    else preload_table(table_bends);
    set_control(1'b0, 1'b0, 1'b1);
    if (run) begin
      set_control(1'b1, 1'b0);
      i2c.wait_status_bit(StatusRunning, 1'b1);
    end
    $display("tb: bring-up took %0d cycles", cycle - reset_release_cycle);
  endtask

  // Random traffic

  // Random crossing of the given mix
  function automatic int gen_crossing(input int signals, input int out_of_time, input int steep,
                                      input int wide, input int noise, input int fill = 0,
                                      input int spread = 500);
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    void'(hm_gen_crossing(handle, signals, out_of_time, steep, wide, noise, fill, spread));
    return handle;
  endfunction

  task automatic run_random(input int crossings, input int spacing = 640, input int signals = 60);
    for (int index = 0; index < crossings; index++) begin
      int handle;
      handle = gen_crossing(signals, 20, 20, 6, 150);
      hits.run_crossing(handle, xing_defaults(spacing));
    end
  endtask
