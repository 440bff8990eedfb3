// Slow control test over I2C

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam logic [6:0] Device = 7'h48;
  localparam logic [6:0] ReducedDevice = 7'h49;
  localparam int unsigned MaskBusyCycles = 20;
  localparam logic [7:0] ReducedTcData = 8'h5A;

  // Register map as the specification gives it
  localparam logic [15:0] ChipId = 16'h0000;
  localparam logic [15:0] Version = 16'h0001;
  localparam logic [15:0] Control = 16'h0002;
  localparam logic [15:0] Status = 16'h0003;
  localparam logic [15:0] Options = 16'h0004;
  localparam logic [15:0] WindowLength = 16'h0010;
  localparam logic [15:0] HitCap = 16'h0012;
  localparam logic [15:0] StubLimit = 16'h0039;
  localparam logic [15:0] Timewalk0 = 16'h0100;
  localparam logic [15:0] Timewalk1 = 16'h0120;
  localparam logic [15:0] Offset0 = 16'h0200;
  localparam logic [15:0] Offset1 = 16'h0240;
  localparam logic [15:0] MaskAddr = 16'h0300;
  localparam logic [15:0] MaskData = 16'h0301;
  localparam logic [15:0] MaskCmd = 16'h0302;
  localparam logic [15:0] TableAddr = 16'h0400;
  localparam logic [15:0] TableData0 = 16'h0401;

  logic ext_rst_n;
  logic [2:0] rst_tmr_n;
  logic rst_n;

  hsl_reset_sync u_reset_sync (
      .clk_i     (clk),
      .rst_ni    (ext_rst_n),
      .rst_tmr_no(rst_tmr_n),
      .rst_no    (rst_n)
  );

  // I2C bus: open drain, with glitches added on the wire
  logic ctrl_scl = 1'b1;
  logic ctrl_sda = 1'b1;
  logic scl_glitch = 1'b0;
  logic sda_glitch = 1'b0;
  logic dut_sda_oe;
  logic reduced_sda_oe;
  logic scl_line;
  logic sda_line;

  assign scl_line = ctrl_scl ^ scl_glitch;
  assign sda_line = (ctrl_sda && !dut_sda_oe && !reduced_sda_oe) ^ sda_glitch;

  // Inputs from the rest of the chip
  logic                                  init_done = 1'b0;
  logic                                  swap_pending = 1'b0;
  logic                                  bank_select = 1'b0;
  logic            [NumLayers-1:0]       mask_busy;
  logic            [NumLayers-1:0][15:0] mask_rdata;
  logic            [NumLayers-1:0][ 7:0] tc_rdata;
  table_status_t                         table_status = '0;
  counter_events_t                       events = '0;

  // Outputs of the default build
  cfg_front_t                            cfg_front;
  cfg_back_t                             cfg_back;
  watchdog_cfg_t                         watchdog_cfg;
  logic                                  run_enable;
  logic                                  swap_request;
  mask_access_t                          mask_access;
  tc_access_t                            tc_access;
  table_access_t                         table_access;
  logic                                  seu;

  hsl_slow_ctrl #(
      .I2cAddress(Device)
  ) u_dut (
      .clk_i            (clk),
      .rst_tmr_ni       (rst_tmr_n),
      .rst_ni           (rst_n),
      .i2c_scl_i        (scl_line),
      .i2c_sda_i        (sda_line),
      .i2c_sda_oe_o     (dut_sda_oe),
      .cfg_front_o      (cfg_front),
      .cfg_back_o       (cfg_back),
      .watchdog_cfg_o   (watchdog_cfg),
      .run_enable_o     (run_enable),
      .swap_request_o   (swap_request),
      .init_done_i      (init_done),
      .swap_pending_i   (swap_pending),
      .bank_select_i    (bank_select),
      .mask_access_o    (mask_access),
      .mask_busy_i      (mask_busy),
      .mask_rdata_i     (mask_rdata),
      .tc_access_o      (tc_access),
      .tc_rdata_i       (tc_rdata),
      .table_access_o   (table_access),
      .table_status_i   (table_status),
      .events_i         (events),
      .automask_access_o(),
      .automask_status_i('0),
      .automask_events_i('0),
      .seu_o            (seu),
      .spy_cfg_o        (),
      .spy_status_i     ('0),
      .spy_events_i     ('0),
      .hist_cfg_o       (),
      .hist_status_i    ('0),
      .hist_rdata_i     ('0),
      .trigger_cfg_o    (),
      .trigger_status_i ('0),
      .trigger_events_i ('0)
  );

  // Reduced build on the same bus at the next address
  tc_access_t reduced_tc_access;

  hsl_slow_ctrl #(
      .SpyEnable      (1'b0),
      .TimeWalkEnable (1'b0),
      .HistogramEnable(1'b0),
      .TriggerEnable  (1'b0),
      .I2cAddress     (ReducedDevice)
  ) u_reduced (
      .clk_i            (clk),
      .rst_tmr_ni       (rst_tmr_n),
      .rst_ni           (rst_n),
      .i2c_scl_i        (scl_line),
      .i2c_sda_i        (sda_line),
      .i2c_sda_oe_o     (reduced_sda_oe),
      .cfg_front_o      (),
      .cfg_back_o       (),
      .watchdog_cfg_o   (),
      .run_enable_o     (),
      .swap_request_o   (),
      .init_done_i      (1'b0),
      .swap_pending_i   (1'b0),
      .bank_select_i    (1'b0),
      .mask_access_o    (),
      .mask_busy_i      ('0),
      .mask_rdata_i     ('0),
      .tc_access_o      (reduced_tc_access),
      .tc_rdata_i       ({NumLayers{ReducedTcData}}),
      .table_access_o   (),
      .table_status_i   ('0),
      .events_i         ('0),
      .automask_access_o(),
      .automask_status_i('0),
      .automask_events_i('0),
      .seu_o            (),
      .spy_cfg_o        (),
      .spy_status_i     ('0),
      .spy_events_i     ('0),
      .hist_cfg_o       (),
      .hist_status_i    ('0),
      .hist_rdata_i     ('0),
      .trigger_cfg_o    (),
      .trigger_status_i ('0),
      .trigger_events_i ('0)
  );

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Time-correction tables behind the default build, read one cycle after the index
  logic [7:0] timewalk_mem[NumLayers][32];
  logic [7:0] offset_mem[NumLayers][64];
  tc_access_t tc_log[$];

  initial begin
    foreach (timewalk_mem[layer, index]) timewalk_mem[layer][index] = 8'h00;
    foreach (offset_mem[layer, index]) offset_mem[layer][index] = 8'h00;
  end

  always @(posedge clk) begin
    if (tc_access.we) begin
      tc_log.push_back(tc_access);
      if (tc_access.is_offset) begin
        offset_mem[tc_access.layer][tc_access.index] <= tc_access.wdata;
      end else begin
        timewalk_mem[tc_access.layer][tc_access.index[4:0]] <= tc_access.wdata;
      end
    end
    for (int layer = 0; layer < NumLayers; layer++) begin
      tc_rdata[layer] <= tc_access.is_offset ? offset_mem[layer][tc_access.index] :
                                               timewalk_mem[layer][tc_access.index[4:0]];
    end
  end

  // Lane mask registers: busy while a request is being applied
  logic         [         15:0] mask_mem            [int];
  mask_access_t                 mask_log            [        $];
  mask_access_t                 mask_pending        [NumLayers];
  int                           mask_busy_left      [NumLayers];
  logic         [NumLayers-1:0] mask_hold_busy = '0;

  initial begin
    mask_rdata = '0;
    foreach (mask_busy_left[layer]) mask_busy_left[layer] = 0;
  end

  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_mask
    assign mask_busy[layer] = (mask_busy_left[layer] != 0) || mask_hold_busy[layer];
  end

  function automatic int mask_key(mask_access_t access);
    return {access.layer, access.bus, access.addr};
  endfunction

  always @(posedge clk) begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (mask_access.req && (mask_access.layer == layer)) begin
        mask_log.push_back(mask_access);
        mask_pending[layer]   <= mask_access;
        mask_busy_left[layer] <= MaskBusyCycles;
      end else if (mask_busy_left[layer] == 1) begin
        mask_busy_left[layer] <= 0;
        if (mask_pending[layer].we) begin
          mask_mem[mask_key(mask_pending[layer])] = mask_pending[layer].wdata;
        end else if (mask_mem.exists(mask_key(mask_pending[layer]))) begin
          mask_rdata[layer] <= mask_mem[mask_key(mask_pending[layer])];
        end else begin
          mask_rdata[layer] <= '0;
        end
      end else if (mask_busy_left[layer] > 1) begin
        mask_busy_left[layer] <= mask_busy_left[layer] - 1;
      end
    end
  end

  // Pulse monitors
  typedef struct {
    logic [10:0] addr;
    logic [63:0] wdata;
  } table_write_t;

  table_write_t table_log                   [$];
  int           swap_pulses = 0;
  int           readback_pulses = 0;
  int           reduced_timewalk_writes = 0;
  int           reduced_offset_writes = 0;
  int           seu_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (swap_request) swap_pulses++;
      if (table_access.readback_start) readback_pulses++;
      if (table_access.write) table_log.push_back('{table_access.addr, table_access.wdata});
      if (reduced_tc_access.we && !reduced_tc_access.is_offset) reduced_timewalk_writes++;
      if (reduced_tc_access.we && reduced_tc_access.is_offset) reduced_offset_writes++;
      if (seu) seu_cycles++;
    end
  end

  // I2C controller
  int quarter = 10;
  bit hold_zero = 1'b0;
  bit glitches = 1'b0;
  int glitch_count = 0;

  task automatic pulse_glitch(bit on_scl);
    int width = random_range(StreamTiming, 1, 3);
    if (on_scl) scl_glitch = 1'b1;
    else sda_glitch = 1'b1;
    cycles(width);
    scl_glitch = 1'b0;
    sda_glitch = 1'b0;
    glitch_count++;
    cycles(4 - width);
  endtask

  // Wait a quarter period, with a glitch in the middle when enabled
  task automatic quarter_wait(bit on_scl);
    if (glitches && quarter >= 10) begin
      cycles(quarter / 2 - 2);
      pulse_glitch(on_scl);
      cycles(quarter - quarter / 2 - 2);
    end else begin
      cycles(quarter);
    end
  endtask

  // SCL is low on entry and falls again on exit
  task automatic send_bit(bit value);
    if (hold_zero) ctrl_sda = value;
    quarter_wait(1'b1);
    ctrl_sda = value;
    quarter_wait(1'b1);
    ctrl_scl = 1'b1;
    quarter_wait(1'b1);
    quarter_wait(1'b0);
    ctrl_scl = 1'b0;
  endtask

  task automatic receive_bit(output bit value);
    ctrl_sda = 1'b1;
    quarter_wait(1'b1);
    quarter_wait(1'b0);
    ctrl_scl = 1'b1;
    cycles(quarter);
    value = sda_line;
    quarter_wait(1'b0);
    ctrl_scl = 1'b0;
  endtask

  task automatic bus_start();
    if (!ctrl_scl) begin
      if (hold_zero) ctrl_sda = 1'b1;
      cycles(quarter);
      ctrl_sda = 1'b1;
      cycles(quarter);
      ctrl_scl = 1'b1;
      cycles(quarter);
    end
    ctrl_sda = 1'b0;
    cycles(quarter);
    ctrl_scl = 1'b0;
  endtask

  task automatic bus_stop();
    if (hold_zero) ctrl_sda = 1'b0;
    cycles(quarter);
    ctrl_sda = 1'b0;
    cycles(quarter);
    ctrl_scl = 1'b1;
    cycles(quarter);
    ctrl_sda = 1'b1;
    cycles(2 * quarter);
  endtask

  task automatic bus_send_byte(logic [7:0] value, output bit ack);
    bit line;
    for (int index = 7; index >= 0; index--) send_bit(value[index]);
    receive_bit(line);
    ack = !line;
  endtask

  task automatic bus_receive_byte(output logic [7:0] value, input bit ack);
    bit line;
    for (int index = 7; index >= 0; index--) begin
      receive_bit(line);
      value[index] = line;
    end
    send_bit(!ack);
  endtask

  // Bus engine
  // The bus tasks hand each START, STOP and byte to this one process. Verilator
  // expands a task at every call, and the bit-level tasks expanded into every
  // register access made the bench too large to verilate.
  typedef enum logic [1:0] {
    BusStart,
    BusStop,
    BusSend,
    BusReceive
  } bus_op_e;

  bus_op_e       bus_op;
  logic    [7:0] bus_byte;
  bit            bus_ack;
  bit            bus_busy = 1'b0;

  initial begin
    forever begin
      wait (bus_busy);
      begin : bus_operation
        case (bus_op)
          BusStart: bus_start();
          BusStop:  bus_stop();
          BusSend:  bus_send_byte(bus_byte, bus_ack);
          default:  bus_receive_byte(bus_byte, bus_ack);
        endcase
      end
      bus_busy = 1'b0;
    end
  end

  task automatic bus_request(bus_op_e op);
    bus_op   = op;
    bus_busy = 1'b1;
    wait (!bus_busy);
  endtask

  // Stop the engine when the task that called it is disabled
  task automatic bus_abort();
    disable bus_operation;
  endtask

  task automatic start_condition();
    bus_request(BusStart);
  endtask

  task automatic stop_condition();
    bus_request(BusStop);
  endtask

  task automatic send_byte(logic [7:0] value, output bit ack);
    bus_byte = value;
    bus_request(BusSend);
    ack = bus_ack;
  endtask

  task automatic receive_byte(output logic [7:0] value, input bit ack);
    bus_ack = ack;
    bus_request(BusReceive);
    value = bus_byte;
  endtask

  task automatic expect_ack(bit ack, string what);
    if (!ack) fail($sformatf("no ACK for %s", what));
  endtask

  // Send START, the device address for a write and the register address
  task automatic send_address(logic [6:0] device, logic [15:0] addr);
    bit ack;
    start_condition();
    send_byte({device, 1'b0}, ack);
    expect_ack(ack, "device address");
    send_byte(addr[15:8], ack);
    expect_ack(ack, "register address high byte");
    send_byte(addr[7:0], ack);
    expect_ack(ack, "register address low byte");
  endtask

  task automatic write_words(logic [6:0] device, logic [15:0] addr, logic [15:0] words[$]);
    bit ack;
    send_address(device, addr);
    foreach (words[index]) begin
      send_byte(words[index][15:8], ack);
      expect_ack(ack, "data high byte");
      send_byte(words[index][7:0], ack);
      expect_ack(ack, "data low byte");
    end
    stop_condition();
  endtask

  task automatic write_reg(logic [15:0] addr, logic [15:0] value);
    write_words(Device, addr, '{value});
  endtask

  // Read count words from the current register address; the last byte gets a NACK
  task automatic read_current(logic [6:0] device, int count, output logic [15:0] words[$]);
    bit ack;
    logic [7:0] high;
    logic [7:0] low;
    words = {};
    start_condition();
    send_byte({device, 1'b1}, ack);
    expect_ack(ack, "device address for read");
    for (int index = 0; index < count; index++) begin
      receive_byte(high, 1'b1);
      receive_byte(low, index != count - 1);
      words.push_back({high, low});
    end
    stop_condition();
  endtask

  // Set the address, then read after a repeated START
  task automatic read_words(logic [6:0] device, logic [15:0] addr, int count,
                            output logic [15:0] words[$]);
    send_address(device, addr);
    read_current(device, count, words);
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [15:0] value);
    logic [15:0] words[$];
    read_words(Device, addr, 1, words);
    value = words[0];
  endtask

  task automatic check_reg(logic [15:0] addr, logic [15:0] expected, string what);
    logic [15:0] value;
    read_reg(addr, value);
    if (value !== expected) begin
      fail($sformatf("%s: 0x%04h reads 0x%04h, expected 0x%04h", what, addr, value, expected));
    end
  endtask

  // Expected register contents
  logic [15:0] rw_mask[int];
  logic [15:0] rw_reset[int];
  logic [15:0] model[int];

  task automatic add_rw(int addr, logic [15:0] mask, logic [15:0] reset_value);
    rw_mask[addr]  = mask;
    rw_reset[addr] = reset_value;
  endtask

  initial begin
    add_rw('h0010, 16'h03FF, 16'd512);
    add_rw('h0011, 16'h00FF, 16'd0);
    add_rw('h0012, 16'h03FF, 16'd512);
    add_rw('h0013, 16'h00FF, 16'd4);
    add_rw('h0014, 16'hFFFF, 16'd960);
    add_rw('h0015, 16'h00FF, 16'd16);
    add_rw('h0016, 16'h00FF, 16'd32);
    add_rw('h0020, 16'h000F, 16'd8);
    add_rw('h0021, 16'h01FF, 16'd4);
    add_rw('h0022, 16'h01FF, 16'h01FC);
    add_rw('h0023, 16'h0003, 16'd0);
    for (int edge_index = 0; edge_index < 5; edge_index++) begin
      add_rw('h0024 + edge_index, 16'h00FF, 16'(32 * edge_index));
    end
    for (int region = 0; region < 8; region++) add_rw('h0030 + region, 16'h001F, 16'd0);
    add_rw('h0038, 16'h000F, 16'd0);
    add_rw('h0039, 16'h07FF, 16'd600);
    add_rw('h0300, 16'h3FFF, 16'd0);
    add_rw('h0400, 16'h07FF, 16'd0);
    for (int word = 0; word < 4; word++) add_rw('h0401 + word, 16'hFFFF, 16'd0);
  end

  function automatic void model_reset();
    model.delete();
    foreach (rw_reset[addr]) model[addr] = rw_reset[addr];
    model[Control] = 16'h0000;
  endfunction

  function automatic logic [15:0] clamp(logic [15:0] value, logic [15:0] low, logic [15:0] high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Compare the configuration outputs with the expected registers
  task automatic check_config(string what);
    int errors_before = errors;
    if (cfg_front.window_length !== 10'(clamp(model['h0010], 1, 512))) fail("window_length");
    if (cfg_front.idle_close !== 8'(model['h0011])) fail("idle_close");
    if (cfg_front.hit_cap !== 10'(clamp(model['h0012], 0, 512))) fail("hit_cap");
    if (cfg_back.toa_window !== 8'(model['h0013])) fail("toa_window");
    if (watchdog_cfg.period !== model['h0014]) fail("wd period");
    if (watchdog_cfg.tolerance !== 8'(model['h0015])) fail("wd tolerance");
    if (watchdog_cfg.guard !== 8'(model['h0016])) fail("wd guard");
    if (watchdog_cfg.enable !== model[Control][1]) fail("watchdog enable");
    if (run_enable !== model[Control][0]) fail("run_enable");
    if (cfg_back.bend_window !== 4'(model['h0020])) fail("bend_window");
    if (cfg_back.row_tolerance !== 9'(model['h0021])) fail("row_tolerance");
    if (cfg_back.dt_min !== 9'(model['h0022])) fail("dt_min");
    if (cfg_back.dt_shift !== 2'(model['h0023])) fail("dt_shift");
    for (int edge_index = 0; edge_index < 5; edge_index++) begin
      if (cfg_back.rt_edge[edge_index] !== 8'(model['h0024+edge_index])) fail("rt_edge");
    end
    for (int region = 0; region < 8; region++) begin
      if (cfg_back.region_offset[region] !== 5'(model['h0030+region])) fail("region_offset");
    end
    if (cfg_back.default_decision !== 4'(model['h0038])) fail("default_decision");
    if (cfg_back.stub_limit !== 11'(clamp(model['h0039], 0, 1024))) fail("stub_limit");
    if (errors != errors_before) $display("tb: configuration outputs differ %s", what);
  endtask

  // Read every register the model knows, in bursts over contiguous ranges
  task automatic check_all_rw(string what);
    logic [15:0] words[$];
    int errors_before = errors;
    int ranges[][2] = '{'{'h0010, 7}, '{'h0020, 9}, '{'h0030, 10}, '{'h0300, 1}, '{'h0400, 5}};
    foreach (ranges[index]) begin
      read_words(Device, 16'(ranges[index][0]), ranges[index][1], words);
      foreach (words[word]) begin
        int addr = ranges[index][0] + word;
        if (words[word] !== model[addr]) begin
          fail($sformatf(
               "%s: 0x%04h reads 0x%04h, expected 0x%04h", what, addr, words[word], model[addr]));
        end
      end
    end
    check_reg(Control, model[Control], what);
    check_config(what);
    $display("tb: %s: registers %s", what, errors == errors_before ? "match" : "DIFFER");
  endtask

  // Write random values over the contiguous ranges, with bits outside the fields set too
  task automatic write_all_rw_random(bit bursts);
    int ranges[][2] = '{'{'h0010, 7}, '{'h0020, 9}, '{'h0030, 10}, '{'h0300, 1}, '{'h0400, 5}};
    foreach (ranges[index]) begin
      logic [15:0] words[$];
      for (int word = 0; word < ranges[index][1]; word++) begin
        int addr = ranges[index][0] + word;
        logic [15:0] value = 16'(random_word(StreamMain));
        if (addr == 'h0010 || addr == 'h0012 || addr == 'h0039) begin
          // Stay near the clamp limits half of the time
          if (random_range(StreamMain, 1)) value = 16'(random_range(StreamMain, 0, 1100)) | (value & 16'hF800);
        end
        words.push_back(value);
        model[addr] = value & rw_mask[addr];
      end
      if (bursts) begin
        write_words(Device, 16'(ranges[index][0]), words);
      end else begin
        foreach (words[word]) write_reg(16'(ranges[index][0] + word), words[word]);
      end
    end
    // A write of TABLE_DATA3 stores a word and advances TABLE_ADDR
    model['h0400] = (model['h0400] + 1) & 16'h07FF;
  endtask

  task automatic apply_reset(int low_cycles);
    ext_rst_n = 1'b0;
    cycles(low_cycles);
    ext_rst_n = 1'b1;
    model_reset();
  endtask

  // Flip one bit of one copy of a triplicated register for one clock edge
  int upset_bit;
  logic [511:0] upset_value;
  bit injecting = 1'b0;

  `define UPSET(path) \
    begin \
      upset_bit = random_range(StreamUpset, $bits(path) - 1); \
      upset_value = 512'(path); \
      upset_value[upset_bit] = ~upset_value[upset_bit]; \
      force path = upset_value; \
      @(negedge clk); \
      release path; \
    end

  // Outputs that no write touches during the upset test must hold still
  cfg_front_t           held_front;
  watchdog_cfg_t        held_watchdog;
  logic          [ 3:0] held_decision;
  logic          [10:0] held_stub_limit;
  logic                 held_run_enable;

  always @(posedge clk) begin
    if (!injecting) begin
      held_front <= cfg_front;
      held_watchdog <= watchdog_cfg;
      held_decision <= cfg_back.default_decision;
      held_stub_limit <= cfg_back.stub_limit;
      held_run_enable <= run_enable;
    end else if (cfg_front !== held_front || watchdog_cfg !== held_watchdog ||
                 cfg_back.default_decision !== held_decision ||
                 cfg_back.stub_limit !== held_stub_limit || run_enable !== held_run_enable) begin
      fail("configuration output changed under upsets");
    end
  end

  // Tests
  logic [15:0] unlisted[$] = '{
      16'h0005,
      16'h000F,
      16'h0017,
      16'h002F,
      16'h003A,
      16'h0040,
      16'h0140,
      16'h0280,
      16'h0303,
      16'h0405,
      16'h0806,
      16'h0818,
      16'h082D,
      16'hFFFF
  };
  logic [15:0] no_words[$];

  task automatic test_reset_values();
    logic [15:0] words[$];
    $display("tb: reset values");
    check_reg(ChipId, 16'h4842, "CHIP_ID");
    check_reg(Version, 16'h0100, "VERSION");
    check_reg(Status, 16'h0000, "STATUS after reset");
    check_reg(Options, 16'h000F, "OPTIONS default build");
    check_all_rw("reset values");
    read_words(Device, Timewalk0, 2, words);
    if (words[0] !== 0 || words[1] !== 0) fail("TIMEWALK0 not zero after reset");
    foreach (unlisted[index]) check_reg(unlisted[index], 16'h0000, "unlisted address");
    read_words(Device, 16'h0800, 6, words);
    foreach (words[index]) if (words[index] !== 0) fail("counter not zero after reset");
  endtask

  task automatic test_read_write();
    $display("tb: write and read every RW register, word by word");
    write_all_rw_random(1'b0);
    write_reg(Control, 16'h0002);
    model[Control] = 16'h0002;
    check_all_rw("single writes");
    $display("tb: write every RW register in bursts");
    write_all_rw_random(1'b1);
    write_reg(Control, 16'h0003);
    model[Control] = 16'h0003;
    check_all_rw("burst writes");
    write_reg(Control, 16'h0000);
    model[Control] = 16'h0000;
  endtask

  task automatic test_clamps();
    logic [15:0] values[] = '{0, 1, 511, 512, 513, 1023, 1024, 1025, 2047};
    $display("tb: clamped configuration values");
    foreach (values[index]) begin
      write_words(Device, WindowLength, '{values[index], 16'h00AA, values[index]});
      model['h0010] = values[index] & 16'h03FF;
      model['h0011] = 16'h00AA;
      model['h0012] = values[index] & 16'h03FF;
      write_reg(StubLimit, values[index]);
      model['h0039] = values[index] & 16'h07FF;
      check_config($sformatf("with value %0d", values[index]));
      check_reg(WindowLength, model['h0010], "WINDOW_LENGTH read-back");
      check_reg(StubLimit, model['h0039], "STUB_LIMIT read-back");
    end
  endtask

  task automatic test_addressing();
    logic [15:0] words[$];
    bit ack;
    $display("tb: read auto-increment, NACK and current-address read");
    read_words(Device, 16'h0024, 3, words);
    foreach (words[index]) begin
      if (words[index] !== model['h0024+index]) fail("burst read");
    end
    // Three words were read, so the next read continues at 0x0027
    read_current(Device, 2, words);
    if (words[0] !== model['h0027] || words[1] !== model['h0028]) begin
      fail($sformatf("current-address read gave 0x%04h 0x%04h", words[0], words[1]));
    end

    $display("tb: STOP and repeated START in mid-word");
    start_condition();
    send_byte({Device, 1'b0}, ack);
    send_byte(8'h00, ack);
    send_byte(8'h13, ack);
    send_byte(8'h00, ack);
    stop_condition();
    check_reg(16'h0013, model['h0013], "half-written word after STOP");
    start_condition();
    send_byte({Device, 1'b0}, ack);
    send_byte(8'h00, ack);
    send_byte(8'h13, ack);
    send_byte(8'h00, ack);
    send_byte(8'h77, ack);
    send_byte(8'h12, ack);
    start_condition();
    send_byte({Device, 1'b1}, ack);
    expect_ack(ack, "read after a repeated START in mid-word");
    receive_byte(words[0][15:8], 1'b1);
    receive_byte(words[0][7:0], 1'b0);
    stop_condition();
    model['h0013] = 16'h0077;
    if (words[0] !== model['h0014]) fail("read after the repeated START");
    check_reg(16'h0013, model['h0013], "word before the repeated START");

    $display("tb: address only, then a read in a new transfer");
    write_words(Device, 16'h0021, no_words);
    read_current(Device, 1, words);
    if (words[0] !== model['h0021]) fail("read after an address-only write");

    $display("tb: other device addresses get no ACK");
    start_condition();
    send_byte({7'h22, 1'b0}, ack);
    if (ack) fail("ACK for a foreign device address");
    send_byte(8'h00, ack);
    if (ack) fail("ACK after a foreign device address");
    stop_condition();
    check_all_rw("after a foreign transfer");
  endtask

  task automatic test_reduced_build();
    logic [15:0] words[$];
    $display("tb: reduced build at the next device address");
    read_words(ReducedDevice, Options, 1, words);
    if (words[0] !== 16'h0000) fail($sformatf("reduced OPTIONS reads 0x%04h", words[0]));
    write_words(ReducedDevice, Timewalk1, '{16'h0011, 16'h0022});
    read_words(ReducedDevice, Timewalk1, 2, words);
    if (words[0] !== 0 || words[1] !== 0) fail("reduced TIMEWALK1 does not read zero");
    if (reduced_timewalk_writes != 0) fail("reduced build wrote a time-walk entry");
    write_words(ReducedDevice, Offset1 + 3, '{16'h0033});
    read_words(ReducedDevice, Offset1 + 3, 1, words);
    if (words[0] !== 16'(ReducedTcData)) fail("reduced OFFSET1 read");
    if (reduced_offset_writes != 1) fail("reduced build offset write count");
    read_words(ReducedDevice, WindowLength, 1, words);
    if (words[0] !== 16'd512) fail("reduced WINDOW_LENGTH reset value");
  endtask

  task automatic test_time_correction();
    logic [15:0] words[$];
    logic [15:0] values[$];
    int first_log;
    $display("tb: time-correction tables");
    first_log = tc_log.size();
    for (int index = 0; index < 32; index++) values.push_back(16'(random_word(StreamMain)));
    write_words(Device, Timewalk1, values);
    read_words(Device, Timewalk1, 32, words);
    foreach (values[index]) begin
      if (timewalk_mem[1][index] !== values[index][7:0]) fail("TIMEWALK1 entry not written");
      if (words[index] !== {8'h00, values[index][7:0]}) fail("TIMEWALK1 read-back");
    end
    values = {};
    for (int index = 0; index < 4; index++) values.push_back(16'(random_word(StreamMain)));
    write_words(Device, Offset0 + 62, values);
    if (offset_mem[0][62] !== values[0][7:0] || offset_mem[0][63] !== values[1][7:0] ||
        offset_mem[1][0] !== values[2][7:0] || offset_mem[1][1] !== values[3][7:0]) begin
      fail("offset writes across the layer boundary");
    end
    read_words(Device, Offset0 + 62, 4, words);
    foreach (values[index]) begin
      if (words[index] !== {8'h00, values[index][7:0]}) fail("OFFSET read-back");
    end
    read_words(Device, Timewalk0, 1, words);
    if (words[0] !== 16'h0000) fail("TIMEWALK0 changed");
    if (tc_log.size() - first_log != 36) begin
      fail($sformatf("%0d time-correction writes, expected 36", tc_log.size() - first_log));
    end
  endtask

  task automatic test_mask();
    logic [15:0] words[$];
    logic [15:0] values[$];
    mask_access_t access;
    int first_log = mask_log.size();
    $display("tb: mask writes, refusal and fetch");
    // Layer 1, bus 5, word 1022
    write_reg(MaskAddr, {2'b00, 1'b1, 3'd5, 10'd1022});
    model['h0300] = {2'b00, 1'b1, 3'd5, 10'd1022};
    for (int index = 0; index < 3; index++) values.push_back(16'(random_word(StreamMain)));
    // The register address advances after each word, so every MASK_DATA write is a transfer
    foreach (values[index]) write_reg(MaskData, values[index]);
    if (mask_log.size() - first_log != 3) fail("mask write requests");
    foreach (values[index]) begin
      logic [13:0] target;
      access = mask_log[first_log+index];
      target = 14'({1'b1, 3'd5, 10'd1022} + index);
      if (!access.we || {access.layer, access.bus, access.addr} !== target ||
          access.wdata !== values[index]) begin
        fail($sformatf("mask request %0d: %p", index, access));
      end
    end
    model['h0300] = model['h0300] + 3;
    check_reg(MaskAddr, model['h0300], "MASK_ADDR after three writes");

    // A busy lane of the other layer does not refuse
    mask_hold_busy = 2'b01;
    write_reg(MaskData, 16'h1234);
    mask_hold_busy = 2'b00;
    model['h0300]  = model['h0300] + 1;
    check_reg(MaskAddr, model['h0300], "MASK_ADDR after a write beside a busy layer");
    check_reg(Status, 16'h0000, "STATUS without refusal");

    // A busy target lane refuses writes and fetches
    mask_hold_busy = 2'b10;
    first_log = mask_log.size();
    write_reg(MaskData, 16'hBEEF);
    check_reg(Status, 16'h0090, "STATUS with refusal and busy");
    check_reg(MaskAddr, model['h0300], "MASK_ADDR after a refused write");
    write_reg(Status, 16'h0080);
    check_reg(Status, 16'h0010, "STATUS after clearing mask_refused");
    write_reg(MaskCmd, 16'h0001);
    check_reg(Status, 16'h0090, "STATUS after a refused fetch");
    if (mask_log.size() != first_log) fail("a refused mask request was issued");
    mask_hold_busy = 2'b00;
    write_reg(Status, 16'h00FF);
    check_reg(Status, 16'h0000, "STATUS after W1C");

    // Fetch a written word
    write_reg(MaskAddr, {2'b00, 1'b1, 3'd5, 10'd1023});
    write_reg(MaskCmd, 16'h0001);
    access = mask_log[$];
    if (access.we || !access.req) fail("mask fetch request");
    check_reg(MaskData, values[1], "MASK_DATA after a fetch");
    write_reg(MaskCmd, 16'h0000);
    if (mask_log.size() != first_log + 1) fail("MASK_CMD without bit 0 issued a request");
    model['h0300] = {2'b00, 1'b1, 3'd5, 10'd1023};
  endtask

  task automatic test_table_and_control();
    logic [15:0] values[$];
    int first_log = table_log.size();
    int swaps = swap_pulses;
    int readbacks = readback_pulses;
    $display("tb: table staging, swap and readback requests");
    write_reg(TableAddr, 16'h07FE);
    for (int word = 0; word < 3; word++) begin
      values = {};
      for (int index = 0; index < 4; index++) values.push_back(16'(random_word(StreamMain)));
      write_words(Device, TableData0, values);
      if (table_log.size() != first_log + word + 1) begin
        fail("table write count");
      end else if (table_log[$].addr !== 11'(16'h07FE + word) ||
                   table_log[$].wdata !== {values[3], values[2], values[1], values[0]}) begin
        fail(
            $sformatf(
            "table write %0d: addr 0x%03h data 0x%016h", word, table_log[$].addr, table_log[$].wdata
            ));
      end
    end
    model['h0400] = 16'h0001;
    for (int index = 0; index < 4; index++) model['h0401+index] = values[index];
    check_all_rw("after table writes");
    write_reg(Control, 16'h0004);
    write_reg(Control, 16'h0010);
    write_reg(Control, 16'h0014);
    if (swap_pulses - swaps != 2) fail("swap_request pulses");
    if (readback_pulses - readbacks != 2) fail("readback_start pulses");
    check_reg(Control, 16'h0000, "CONTROL reads the W1 bits as zero");
  endtask

  task automatic test_status();
    $display("tb: status inputs and sticky flags");
    init_done = 1'b1;
    check_reg(Status, 16'h0001, "STATUS init_done");
    write_reg(Control, 16'h0001);
    model[Control] = 16'h0001;
    check_reg(Status, 16'h0003, "STATUS running");
    swap_pending = 1'b1;
    bank_select = 1'b1;
    table_status.readback_busy = 1'b1;
    mask_hold_busy = 2'b01;
    check_reg(Status, 16'h003F, "STATUS from every input");
    swap_pending = 1'b0;
    bank_select = 1'b0;
    table_status.readback_busy = 1'b0;
    mask_hold_busy = 2'b00;
    table_status.write_refused = 1'b1;
    cycles(1);
    table_status.write_refused = 1'b0;
    check_reg(Status, 16'h0043, "STATUS shadow_refused");
    write_reg(Status, 16'h0040);
    check_reg(Status, 16'h0003, "STATUS after clearing shadow_refused");
    write_reg(Control, 16'h0000);
    model[Control] = 16'h0000;
    init_done = 1'b0;
  endtask

  task automatic test_counters();
    logic [15:0] words[$];
    int start_count;
    int sent_count;
    $display("tb: counters over I2C");
    events.rejects[1][3] = 4'd5;
    events.frame_sent = 1'b1;
    cycles(10);
    events = '0;
    read_words(Device, 16'h080B, 1, words);
    if (words[0] !== 16'd50) fail($sformatf("CNT_REJ duplicate layer 1 reads %0d", words[0]));
    read_words(Device, 16'h0817, 1, words);
    if (words[0] !== 16'd10) fail($sformatf("CNT_FRAMES reads %0d", words[0]));
    write_reg(Control, 16'h0008);
    read_words(Device, 16'h080B, 1, words);
    if (words[0] !== 16'd0) fail("counter after clear");

    // A counter that runs during the read is sampled once per word
    fork
      begin : count_up
        forever begin
          events.table_single = 5'd1;
          cycles(1);
        end
      end
      begin
        write_words(Device, 16'h0824, no_words);
        start_condition();
        start_count = counter_value_now();
        begin
          bit ack;
          logic [7:0] high;
          logic [7:0] low;
          send_byte({Device, 1'b1}, ack);
          sent_count = counter_value_now();
          receive_byte(high, 1'b1);
          receive_byte(low, 1'b0);
          words[0] = {high, low};
        end
        stop_condition();
      end
    join_any
    disable count_up;
    events = '0;
    if (words[0] < start_count || words[0] > sent_count) begin
      fail($sformatf(
           "running counter read 0x%04h outside [%0d, %0d]", words[0], start_count, sent_count));
    end
    write_reg(Control, 16'h0008);
  endtask

  function automatic int counter_value_now();
    return u_dut.u_counter_bank.count_q[24];
  endfunction

  task automatic test_glitches_and_timing();
    $display("tb: glitches on both lines");
    glitches = 1'b1;
    write_all_rw_random(1'b1);
    check_all_rw("with glitches");
    glitches = 1'b0;
    $display("tb: %0d glitches of 1 to 3 cycles injected", glitch_count);

    $display("tb: data changing at the SCL falling edge");
    hold_zero = 1'b1;
    write_all_rw_random(1'b1);
    check_all_rw("with zero hold time");
    $display("tb: glitches with data changing at the SCL falling edge");
    glitches = 1'b1;
    write_all_rw_random(1'b1);
    check_all_rw("with glitches and zero hold time");
    glitches  = 1'b0;
    hold_zero = 1'b0;

    $display("tb: fast-mode and standard-mode clocks");
    quarter = 60;
    write_words(Device, 16'h0024, '{16'h0011, 16'h0022});
    model['h0024] = 16'h0011;
    model['h0025] = 16'h0022;
    check_reg(16'h0025, 16'h0022, "fast mode");
    quarter = 240;
    write_reg(16'h0026, 16'h0033);
    model['h0026] = 16'h0033;
    check_reg(16'h0024, 16'h0011, "standard mode");
    quarter = 10;
  endtask

  task automatic test_upsets();
    logic [15:0] words[$];
    cfg_front_t front_before;
    cfg_back_t back_before;
    int seu_before = seu_cycles;
    int pulses_before;
    $display("tb: upsets in triplicated registers during transfers");
    front_before = cfg_front;
    back_before = cfg_back;
    pulses_before = swap_pulses + readback_pulses + table_log.size() + mask_log.size() +
                    tc_log.size();
    injecting = 1'b1;
    fork
      while (injecting) begin
        cycles(random_range(StreamUpset, 20, 60));
        case (random_range(StreamUpset,
            5
        ))
          0: `UPSET(u_dut.u_regbank.u_regs.copy0_q)
          1: `UPSET(u_dut.u_regbank.u_regs.copy2_q)
          2: `UPSET(u_dut.u_regbank.u_requests.copy1_q)
          3: `UPSET(u_dut.u_i2c_target.u_state.copy0_q)
          4: `UPSET(u_dut.u_i2c_target.u_scl_filter.u_state.copy1_q)
          default: `UPSET(u_dut.u_read_pipe.copy2_q)
        endcase
      end
      begin
        read_words(Device, 16'h0010, 7, words);
        foreach (words[index]) begin
          if (words[index] !== model['h0010+index]) fail("read under upsets");
        end
        write_words(Device, 16'h0030, '{16'h0001, 16'h0002});
        model['h0030] = 16'h0001;
        model['h0031] = 16'h0002;
        read_words(Device, 16'h0030, 2, words);
        if (words[0] !== 16'h0001 || words[1] !== 16'h0002) fail("write under upsets");
        injecting = 1'b0;
      end
    join
    cycles(2);
    if (seu_cycles == seu_before) fail("no upset was seen by the voters");
    if (seu !== 1'b0) fail("mismatch persists after the upsets");
    if (swap_pulses + readback_pulses + table_log.size() + mask_log.size() + tc_log.size() !=
        pulses_before) begin
      fail("a request was issued under upsets");
    end
    check_all_rw("after upsets");
    $display("tb: %0d cycles with a voter mismatch", seu_cycles - seu_before);
  endtask

  task automatic test_resets();
    logic [15:0] words[$];
    bit ack;
    $display("tb: no ACK while in reset");
    ext_rst_n = 1'b0;
    cycles(2);
    start_condition();
    send_byte({Device, 1'b0}, ack);
    if (ack) fail("ACK while in reset");
    stop_condition();
    ext_rst_n = 1'b1;
    model_reset();
    cycles(4);
    check_reg(ChipId, 16'h4842, "after reset");

    $display("tb: reset in the middle of a write");
    write_reg(16'h0013, 16'h0055);
    model['h0013] = 16'h0055;
    fork
      begin : transfer
        write_words(Device, 16'h0011, '{16'h00AB, 16'h00CD, 16'h00EF});
      end
      begin
        cycles(quarter * 4 * 9 * 4 + 7);
        ext_rst_n = 1'b0;
      end
    join_any
    disable transfer;
    bus_abort();
    cycles(3);
    ctrl_scl = 1'b1;
    ctrl_sda = 1'b1;
    cycles(3);
    if (dut_sda_oe) fail("SDA driven in reset");

    $display("tb: an access in the first cycle after reset release");
    ext_rst_n = 1'b1;
    model_reset();
    @(posedge rst_n);
    @(negedge clk);
    ctrl_sda = 1'b0;
    cycles(quarter);
    ctrl_scl = 1'b0;
    begin
      send_byte({Device, 1'b0}, ack);
      expect_ack(ack, "device address in the first cycle after reset");
      send_byte(8'h00, ack);
      send_byte(8'h11, ack);
      send_byte(8'h00, ack);
      send_byte(8'h66, ack);
      stop_condition();
    end
    model['h0011] = 16'h0066;
    check_all_rw("after reset in mid-traffic");
  endtask

  initial begin
    $display("tb: slow control, I2C device 0x%02h, reduced build at 0x%02h", Device, ReducedDevice);
    model_reset();

    // Start with a falling reset edge, so that the reset takes hold before the first clock edge
    ext_rst_n = 1'b1;
    #1 ext_rst_n = 1'b0;
    cycles(5);
    ext_rst_n = 1'b1;
    cycles(5);

    test_reset_values();
    test_read_write();
    test_clamps();
    test_addressing();
    test_reduced_build();
    test_time_correction();
    test_mask();
    test_table_and_control();
    test_status();
    test_counters();
    test_glitches_and_timing();
    test_upsets();
    test_resets();

    finish_test(errors);
  end

  initial begin
    #(50_000_000);
    time_out();
  end

endmodule
