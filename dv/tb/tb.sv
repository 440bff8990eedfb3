// Top-level testbench

`timescale 1ns / 1ps

module tb #(
  parameter bit SpyEnable = 1'b1,
  parameter bit TimeWalkEnable = 1'b1,
  parameter bit HistogramEnable = 1'b1
);

  import hsl_tb_pkg::*;

  localparam int unsigned NumLayers = 2;
  localparam int unsigned BusesPerLayer = 8;
  localparam int unsigned NumLanes = NumLayers * BusesPerLayer;
  localparam logic [6:0] I2cAddress = 7'h48;
  localparam logic [31:0] IdleWord = 32'hBCBC_BCBC;
  localparam realtime HalfPeriod = 5.2ns;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design ports
  logic [NumLayers-1:0][BusesPerLayer-1:0]       hit_valid;
  logic [NumLayers-1:0][BusesPerLayer-1:0][31:0] hit_data;
  logic [7:0]                                    fast_cmd;
  logic [31:0]                                   out_data;
  logic                                          out_ctrl;
  logic                                          scl;
  logic                                          sda_drive_low;
  logic                                          sda_oe;
  logic                                          sda;

  // Open-drain SDA with a pull-up
  assign sda = (sda_drive_low || sda_oe) ? 1'b0 : 1'b1;

  hsl_top #(
    .SpyEnable      (SpyEnable),
    .TimeWalkEnable (TimeWalkEnable),
    .HistogramEnable(HistogramEnable),
    .I2cAddress     (I2cAddress)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .hit_valid_i (hit_valid),
    .hit_data_i  (hit_data),
    .fast_cmd_i  (fast_cmd),
    .out_data_o  (out_data),
    .out_ctrl_o  (out_ctrl),
    .i2c_scl_i   (scl),
    .i2c_sda_i   (sda),
    .i2c_sda_oe_o(sda_oe)
  );

  // Test state
  string    test_name;
  int       errors = 0;
  int       i2c_half = 12;
  int       watchdog_limit = 200000;
  longint   progress_cycle = 0;
  bit       model_running = 1'b0;
  bit       check_output = 1'b1;
  int       control_value = 0;
  longint   next_start_cycle = -1;
  longint   last_start_cycle = -1;
  int       table_bends = 2;
  int       seed_value;
  bit       i2c_start_now = 1'b0;
  event     xing_started;

  // Per-cycle figures
  longint   reset_release_cycle = 0;
  longint   i2c_data_cycle = 0;

  task automatic fail(input string text);
    errors++;
    $error("tb: %s", text);
  endtask

  task automatic kick();
    progress_cycle = cycle;
  endtask

  // Output monitor: every word goes to the model's frame checker
  always @(negedge clk) begin
    if (!rst_n) begin
      if (cycle > 2 && (out_ctrl !== 1'b1 || out_data !== IdleWord)) begin
        fail($sformatf("output 0x%08h ctrl %b during reset, expected idle", out_data, out_ctrl));
      end
    end else if (check_output) begin
      if ($isunknown({out_ctrl, out_data, sda_oe})) begin
        fail($sformatf("unknown output: data %h ctrl %b sda_oe %b", out_data, out_ctrl, sda_oe));
      end else if (hm_out_word(cycle, out_data, int'(out_ctrl)) != 0) begin
        errors++;
        $error("tb: frame check failed at cycle %0d", cycle);
      end
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle - progress_cycle > longint'(watchdog_limit)) begin
      $display("TEST FAILED: no progress for %0d cycles at cycle %0d", watchdog_limit, cycle);
      $fatal(1, "tb: watchdog");
    end
  end

  // Reset and idle inputs

  task automatic idle_inputs();
    hit_valid <= '0;
    hit_data <= '0;
    fast_cmd <= '0;
  endtask

  task automatic apply_reset(input int cycles = 20);
    rst_n <= 1'b0;
    idle_inputs();
    scl <= 1'b1;
    sda_drive_low <= 1'b0;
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

  // I2C controller

  task automatic i2c_wait(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic i2c_start(input bit immediate = 1'b0);
    sda_drive_low <= 1'b0;
    scl <= 1'b1;
    if (!immediate && !i2c_start_now) i2c_wait(i2c_half);
    i2c_start_now = 1'b0;
    sda_drive_low <= 1'b1;
    i2c_wait(i2c_half);
    scl <= 1'b0;
    i2c_wait(i2c_half / 2);
  endtask

  task automatic i2c_repeated_start();
    sda_drive_low <= 1'b0;
    i2c_wait(i2c_half / 2);
    scl <= 1'b1;
    i2c_wait(i2c_half);
    sda_drive_low <= 1'b1;
    i2c_wait(i2c_half);
    scl <= 1'b0;
    i2c_wait(i2c_half / 2);
  endtask

  task automatic i2c_stop();
    sda_drive_low <= 1'b1;
    i2c_wait(i2c_half / 2);
    scl <= 1'b1;
    i2c_wait(i2c_half);
    sda_drive_low <= 1'b0;
    i2c_wait(i2c_half);
  endtask

  // One bit: SDA changes in the middle of SCL low
  task automatic i2c_bit(input bit value, output bit seen);
    sda_drive_low <= !value;
    i2c_wait(i2c_half / 2);
    scl <= 1'b1;
    i2c_wait(i2c_half / 2);
    seen = sda;
    i2c_wait(i2c_half - i2c_half / 2);
    scl <= 1'b0;
    i2c_wait(i2c_half / 2);
  endtask

  // Keep a register write away from crossing starts so its crossing is known
  task automatic i2c_guard();
    int margin;
    margin = 3 * i2c_half + 48;
    while (next_start_cycle >= 0 && next_start_cycle > cycle &&
           next_start_cycle - cycle < longint'(margin)) begin
      @(posedge clk);
    end
    while (last_start_cycle >= 0 && cycle >= last_start_cycle && cycle - last_start_cycle < 48) begin
      @(posedge clk);
    end
  endtask

  task automatic i2c_byte_out(input logic [7:0] value, output bit ack, input bit guard = 1'b0);
    bit seen;
    for (int index = 7; index >= 0; index--) begin
      if (index == 0 && guard) i2c_guard();
      i2c_bit(value[index], seen);
    end
    i2c_bit(1'b1, seen);
    ack = !seen;
  endtask

  task automatic i2c_byte_in(output logic [7:0] value, input bit last);
    bit seen;
    for (int index = 7; index >= 0; index--) begin
      i2c_bit(1'b1, seen);
      value[index] = seen;
    end
    i2c_bit(last, seen);
  endtask

  // Write words from a register address on; returns 0 when the target did not acknowledge
  task automatic i2c_do_write(input int addr, input int data[$], output bit acked, input bit model);
    bit ack;
    acked = 1'b0;
    i2c_start();
    i2c_byte_out({I2cAddress, 1'b0}, ack);
    if (ack) begin
      acked = 1'b1;
      i2c_byte_out(8'(addr >> 8), ack);
      i2c_byte_out(8'(addr), ack);
      foreach (data[index]) begin
        i2c_byte_out(8'(data[index] >> 8), ack);
        if (!ack) fail($sformatf("I2C NACK on data to 0x%04h", addr + index));
        i2c_byte_out(8'(data[index]), ack, 1'b1);
        if (!ack) fail($sformatf("I2C NACK on data to 0x%04h", addr + index));
        if (model) model_write(addr + index, data[index]);
      end
    end
    i2c_stop();
    kick();
  endtask

  task automatic i2c_do_read(input int addr, input int count, output int data[$], output bit acked);
    bit ack;
    logic [7:0] high, low;
    data = {};
    acked = 1'b0;
    i2c_start();
    i2c_byte_out({I2cAddress, 1'b0}, ack);
    if (ack) begin
      i2c_byte_out(8'(addr >> 8), ack);
      i2c_byte_out(8'(addr), ack);
      i2c_repeated_start();
      i2c_byte_out({I2cAddress, 1'b1}, ack);
      if (!ack) fail("I2C NACK on read address");
      acked = ack;
      i2c_data_cycle = cycle;
      for (int index = 0; index < count; index++) begin
        i2c_byte_in(high, 1'b0);
        i2c_byte_in(low, index == count - 1);
        data.push_back(int'({high, low}));
      end
    end
    i2c_stop();
    kick();
  endtask

  // One process runs every I2C transfer, so the bit-level code exists once
  bit       i2c_pending = 1'b0;
  bit       i2c_is_read;
  int       i2c_addr;
  int       i2c_count;
  int       i2c_data[$];
  bit       i2c_model;
  bit       i2c_acked;
  semaphore i2c_lock = new(1);

  initial begin : i2c_server
    forever begin
      wait (i2c_pending);
      if (i2c_is_read) i2c_do_read(i2c_addr, i2c_count, i2c_data, i2c_acked);
      else i2c_do_write(i2c_addr, i2c_data, i2c_acked, i2c_model);
      i2c_pending = 1'b0;
    end
  end

  task automatic i2c_write(input int addr, input int data[$], output bit acked,
                           input bit model = 1'b1);
    i2c_lock.get();
    i2c_is_read = 1'b0;
    i2c_addr = addr;
    i2c_data = data;
    i2c_model = model;
    i2c_pending = 1'b1;
    wait (!i2c_pending);
    acked = i2c_acked;
    i2c_lock.put();
  endtask

  task automatic i2c_read(input int addr, input int count, output int data[$], output bit acked);
    i2c_lock.get();
    i2c_is_read = 1'b1;
    i2c_addr = addr;
    i2c_count = count;
    i2c_pending = 1'b1;
    wait (!i2c_pending);
    data = i2c_data;
    acked = i2c_acked;
    i2c_lock.put();
  endtask

  // Register access with the model kept in step

  function automatic void model_write(input int addr, input int data);
    if (addr == RegControl) begin
      control_value = data & 3;
      model_running = (data & 1) != 0;
    end
    hm_reg_write(addr, data);
  endfunction

  task automatic reg_write(input int addr, input int data);
    int words[$];
    bit acked;
    words = {data};
    i2c_write(addr, words, acked);
    if (!acked) fail($sformatf("I2C write to 0x%04h not acknowledged", addr));
  endtask

  task automatic reg_read(input int addr, output int value);
    int words[$];
    bit acked;
    i2c_read(addr, 1, words, acked);
    if (!acked) fail($sformatf("I2C read of 0x%04h not acknowledged", addr));
    value = words.size() > 0 ? words[0] : -1;
  endtask

  task automatic reg_check(input int addr, input int expected, input string name);
    int value;
    reg_read(addr, value);
    if (value != expected) begin
      fail($sformatf("%s (0x%04h) reads 0x%04h, expected 0x%04h", name, addr, value, expected));
    end else begin
      $display("tb: %s = 0x%04h", name, value);
    end
  endtask

  // Compare a register with the model's mirror
  task automatic reg_check_model(input int addr, input string name);
    int expected;
    expected = hm_reg_expect(addr);
    if (expected < 0) fail($sformatf("model has no value for 0x%04h", addr));
    else reg_check(addr, expected, name);
  endtask

  task automatic check_reject_counters();
    string causes[6] = '{"window", "parity", "range", "duplicate", "order", "cap"};
    for (int layer = 0; layer < 2; layer++) begin
      for (int cause = 0; cause < 6; cause++) begin
        reg_check((layer ? RegCntRej1 : RegCntRej0) + cause, hm_expected_rej_total(layer, cause),
                  $sformatf("CNT_REJ_%s layer %0d", causes[cause], layer));
      end
    end
  endtask

  task automatic wait_status_bit(input int bit_index, input bit value, input int max_polls = 200);
    int status;
    for (int poll = 0; poll < max_polls; poll++) begin
      reg_read(RegStatus, status);
      if (((status >> bit_index) & 1) == int'(value)) return;
    end
    fail($sformatf("STATUS bit %0d did not become %0d", bit_index, value));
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

  // Start-up: reset, table load, swap, run

  task automatic load_table(input int bends);
    int count;
    count = hm_gen_table(bends);
    $display("tb: loading %0d table words into the shadow bank", count);
    for (int index = 0; index < count; index++) begin
      int words[$];
      bit acked;
      words = {hm_gen_table_address(index)};
      for (int half = 0; half < 4; half++) words.push_back(int'(hm_gen_table_half(index, half)));
      i2c_write(RegTableAddr, words, acked);
      if (!acked) fail("table write not acknowledged");
    end
  endtask

  task automatic set_control(input bit run, input bit watchdog, input bit swap = 1'b0,
                             input bit clear = 1'b0);
    int value;
    value = int'(run) | (int'(watchdog) << ControlWatchdogEnable) |
            (int'(swap) << ControlSwapRequest) | (int'(clear) << ControlClearCounters);
    reg_write(RegControl, value);
  endtask

  task automatic bring_up(input bit run = 1'b1);
    apply_reset();
    wait_status_bit(StatusInitDone, 1'b1);
    $display("tb: init done %0d cycles after reset", cycle - reset_release_cycle);
    load_table(table_bends);
    set_control(1'b0, 1'b0, 1'b1);
    if (run) begin
      set_control(1'b1, 1'b0);
      wait_status_bit(StatusRunning, 1'b1);
    end
    $display("tb: bring-up took %0d cycles", cycle - reset_release_cycle);
  endtask

  // Crossing driver

  typedef struct {
    int cycles;
    int payload;
    bit send_start;
    bit inserted;
    int late_at;
    int late_payload;
    int resync_at;
    int swap_at;
    int swap2_at;
    int cal_at;
    int invalid_at;
    logic [7:0] invalid_word;
    bit follows;
    bit model;
  } xing_opts_t;

  function automatic xing_opts_t xing_defaults(input int cycles = 640);
    xing_opts_t opts;
    opts.cycles = cycles;
    opts.payload = -1;
    opts.send_start = 1'b1;
    opts.inserted = 1'b0;
    opts.late_at = -1;
    opts.late_payload = -1;
    opts.resync_at = -1;
    opts.swap_at = -1;
    opts.swap2_at = -1;
    opts.cal_at = -1;
    opts.invalid_at = -1;
    opts.invalid_word = 8'h00;
    opts.follows = 1'b1;
    opts.model = 1'b1;
    return opts;
  endfunction

  // Drive one crossing cycle by cycle and hand it to the model
  task automatic drive_crossing(input int handle, input xing_opts_t opts);
    int count[NumLanes];
    int index[NumLanes];
    int number;
    int payload;
    bit closed;
    logic [NumLayers-1:0][BusesPerLayer-1:0]       valid_next;
    logic [NumLayers-1:0][BusesPerLayer-1:0][31:0] data_next;
    closed = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      count[lane] = hm_xing_lane_count(handle, lane);
      index[lane] = 0;
    end
    payload = opts.payload >= 0 ? opts.payload : (opts.model ? (hm_counter() & 15) : 0);
    for (int offset = 0; offset < opts.cycles; offset++) begin
      logic [7:0] command;
      @(posedge clk);
      command = fcmd_word(FcmdNop, 4'd0);
      if (offset == 0) begin
        last_start_cycle = cycle + 2;
        next_start_cycle = opts.follows ? cycle + 2 + opts.cycles : -1;
        if (opts.send_start) command = fcmd_word(FcmdStart, 4'(payload));
        ->xing_started;
        if (opts.model && (opts.send_start || opts.inserted)) begin
          number = hm_xing_start(handle, cycle + 2, payload, int'(opts.inserted));
        end
      end
      if (offset == opts.late_at) begin
        command = fcmd_word(FcmdStart, 4'(opts.late_payload));
        if (opts.model) hm_xing_late(handle, opts.late_payload, offset);
        last_start_cycle = cycle + 2;
      end
      if (offset == opts.resync_at) begin
        command = fcmd_word(FcmdResync, 4'd0);
        if (opts.model) hm_fcmd_resync();
      end
      if (offset == opts.swap_at) begin
        command = fcmd_word(FcmdSwap, 4'd0);
        if (opts.model) hm_swap_request(1);
      end
      if (offset == opts.swap2_at) begin
        command = fcmd_word(FcmdSwap, 4'd0);
        if (opts.model) hm_swap_request(1);
      end
      if (offset == opts.cal_at) begin
        command = fcmd_word(FcmdCal, 4'd0);
        if (opts.model) hm_fcmd_calibration();
      end
      if (offset == opts.invalid_at) begin
        command = opts.invalid_word;
        if (opts.model) hm_fcmd_invalid();
      end
      fast_cmd <= command;

      // Close the model's crossing early, since its frame can leave before this loop ends
      if (opts.model && !closed && offset >= opts.late_at) begin
        hm_xing_close(handle, opts.resync_at >= 0 ? opts.resync_at : opts.cycles,
                      int'(opts.resync_at >= 0));
        closed = 1'b1;
      end

      for (int lane = 0; lane < NumLanes; lane++) begin
        if (index[lane] < count[lane] &&
            hm_xing_lane_offset(handle, lane, index[lane]) == offset) begin
          valid_next[lane/BusesPerLayer][lane%BusesPerLayer] = 1'b1;
          data_next[lane/BusesPerLayer][lane%BusesPerLayer] =
              hm_xing_lane_word(handle, lane, index[lane]);
          index[lane]++;
        end else begin
          valid_next[lane/BusesPerLayer][lane%BusesPerLayer] = 1'b0;
          data_next[lane/BusesPerLayer][lane%BusesPerLayer] = $urandom;
        end
      end
      hit_valid <= valid_next;
      hit_data <= data_next;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (index[lane] != count[lane]) fail($sformatf("lane %0d: %0d words not sent", lane,
                                                     count[lane] - index[lane]));
    end

    kick();
  endtask

  // One process drives every crossing
  bit         xing_pending = 1'b0;
  int         xing_handle;
  xing_opts_t xing_request;

  initial begin : crossing_server
    forever begin
      wait (xing_pending);
      drive_crossing(xing_handle, xing_request);
      xing_pending = 1'b0;
    end
  end

  task automatic run_crossing(input int handle, input xing_opts_t opts);
    xing_handle = handle;
    xing_request = opts;
    xing_pending = 1'b1;
    wait (!xing_pending);
  endtask

  // Idle cycles; stray hits are out of window while the block runs
  task automatic idle_cycles(input int cycles, input int stray_per_cycle = 0);
    logic [NumLayers-1:0][BusesPerLayer-1:0]       valid_next;
    logic [NumLayers-1:0][BusesPerLayer-1:0][31:0] data_next;
    next_start_cycle = -1;
    for (int offset = 0; offset < cycles; offset++) begin
      @(posedge clk);
      fast_cmd <= fcmd_word(FcmdNop, 4'd0);
      valid_next = '0;
      data_next = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        int bus;
        bus = lane % BusesPerLayer;
        if ($urandom_range(0, NumLanes - 1) < stray_per_cycle) begin
          valid_next[lane/BusesPerLayer][bus] = 1'b1;
          data_next[lane/BusesPerLayer][bus] =
              hm_hit_word(bus * 64 + $urandom_range(0, 63), $urandom_range(0, 255), 10, 5);
          if (rst_n === 1'b1) hm_rej_window(lane / BusesPerLayer);
        end
      end
      hit_valid <= valid_next;
      hit_data <= data_next;
    end
    @(posedge clk);
    hit_valid <= '0;
  endtask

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
      run_crossing(handle, xing_defaults(spacing));
    end
  endtask

  // Wait until every expected frame has been seen
  task automatic drain(input int max_cycles = 20000);
    int waited;
    @(posedge clk);
    idle_inputs();
    next_start_cycle = -1;
    waited = 0;
    while (hm_frames_pending() > 0 && waited < max_cycles) begin
      @(posedge clk);
      waited++;
    end
    if (hm_frames_pending() > 0) begin
      fail($sformatf("%0d frames missing after %0d cycles", hm_frames_pending(), max_cycles));
    end
    repeat (20) @(posedge clk);
    kick();
  endtask

  task automatic end_test();
    int total;
    drain();
    total = errors + hm_errors();
    $display("tb: %0d cycles simulated", cycle);
    $display("tb: %s: %0d frames checked, latency max %0d cycles, most stubs passed %0d, %0d idle words inside frames",
             test_name, hm_frames_checked(), hm_latency_max(), hm_passed_max(), hm_idle_fill());
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors (%0d testbench, %0d model)", total, errors, hm_errors());
    end
    $finish;
  endtask

  `include "tb_tests.svh"

  // Test selection
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("i2c_half=%d", i2c_half));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("table_bends=%d", table_bends));
    // Take the generator seed from the case file, so that every simulator drives the same crossings.
    // The draw is kept so that the later draws of this process stay as they were.
    seed_value = $urandom;
    void'($value$plusargs("gen_seed=%d", seed_value));
    hm_gen_seed(seed_value);
    $display("tb: test %s, build spy %0d time walk %0d histograms %0d, generator seed %0d",
             test_name, SpyEnable, TimeWalkEnable, HistogramEnable, seed_value);
    idle_inputs();
    scl = 1'b1;
    sda_drive_low = 1'b0;
    rst_n = 1'b1;
    #1ns rst_n = 1'b0;
    if ($test$plusargs("ram_list")) begin
      #2ns;
      foreach (ram_paths[index]) $display("tb: RAM %s", ram_paths[index]);
    end
    run_test(test_name);
    end_test();
  end

endmodule
