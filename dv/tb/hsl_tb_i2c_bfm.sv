// I2C controller and register access

`timescale 1ns / 1ps

interface hsl_tb_i2c_bfm #(
  parameter logic [6:0] Address = 7'h48
) (
  input  logic clk_i,
  input  logic sda_i,
  output logic scl_o,
  output logic sda_drive_low_o
);

  import hsl_tb_pkg::*;

  // Half period of SCL in clock cycles
  int     half = 12;
  // Start the next transfer without the bus-free time
  bit     start_now = 1'b0;
  // Cycle in which the last read's first data bit began
  longint data_cycle = 0;

  // Release both lines
  function automatic void bus_idle();
    scl_o = 1'b1;
    sda_drive_low_o = 1'b0;
  endfunction

  task automatic release_bus();
    scl_o <= 1'b1;
    sda_drive_low_o <= 1'b0;
  endtask

  // Bus conditions and bits

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic start(input bit immediate = 1'b0);
    sda_drive_low_o <= 1'b0;
    scl_o <= 1'b1;
    if (!immediate && !start_now) wait_cycles(half);
    start_now = 1'b0;
    sda_drive_low_o <= 1'b1;
    wait_cycles(half);
    scl_o <= 1'b0;
    wait_cycles(half / 2);
  endtask

  task automatic repeated_start();
    sda_drive_low_o <= 1'b0;
    wait_cycles(half / 2);
    scl_o <= 1'b1;
    wait_cycles(half);
    sda_drive_low_o <= 1'b1;
    wait_cycles(half);
    scl_o <= 1'b0;
    wait_cycles(half / 2);
  endtask

  task automatic stop();
    sda_drive_low_o <= 1'b1;
    wait_cycles(half / 2);
    scl_o <= 1'b1;
    wait_cycles(half);
    sda_drive_low_o <= 1'b0;
    wait_cycles(half);
  endtask

  // One bit: SDA changes in the middle of SCL low
  task automatic transfer_bit(input bit value, output bit seen);
    sda_drive_low_o <= !value;
    wait_cycles(half / 2);
    scl_o <= 1'b1;
    wait_cycles(half / 2);
    seen = sda_i;
    wait_cycles(half - half / 2);
    scl_o <= 1'b0;
    wait_cycles(half / 2);
  endtask

  // Keep a register write away from crossing starts so its crossing is known
  task automatic guard();
    int margin;
    margin = 3 * half + 48;
    while (next_start_cycle >= 0 && next_start_cycle > cycle &&
           next_start_cycle - cycle < longint'(margin)) begin
      @(posedge clk_i);
    end
    while (last_start_cycle >= 0 && cycle >= last_start_cycle && cycle - last_start_cycle < 48) begin
      @(posedge clk_i);
    end
  endtask

  task automatic byte_out(input logic [7:0] value, output bit ack, input bit guarded = 1'b0);
    bit seen;
    for (int index = 7; index >= 0; index--) begin
      if (index == 0 && guarded) guard();
      transfer_bit(value[index], seen);
    end
    transfer_bit(1'b1, seen);
    ack = !seen;
  endtask

  task automatic byte_in(output logic [7:0] value, input bit last);
    bit seen;
    for (int index = 7; index >= 0; index--) begin
      transfer_bit(1'b1, seen);
      value[index] = seen;
    end
    transfer_bit(last, seen);
  endtask

  // Register writes that the model follows

  function automatic void model_write(input int addr, input int data);
    if (addr == RegControl) begin
      control_value = data & 3;
      model_running = (data & 1) != 0;
    end
    hm_reg_write(addr, data);
  endfunction

  // Transfers

  // Write words from a register address on; acked is 0 when the target did not acknowledge
  task automatic do_write(input int addr, input int data[$], output bit acked, input bit model);
    bit ack;
    acked = 1'b0;
    start();
    byte_out({Address, 1'b0}, ack);
    if (ack) begin
      acked = 1'b1;
      byte_out(8'(addr >> 8), ack);
      byte_out(8'(addr), ack);
      foreach (data[index]) begin
        byte_out(8'(data[index] >> 8), ack);
        if (!ack) fail($sformatf("I2C NACK on data to 0x%04h", addr + index));
        byte_out(8'(data[index]), ack, 1'b1);
        if (!ack) fail($sformatf("I2C NACK on data to 0x%04h", addr + index));
        if (model) model_write(addr + index, data[index]);
      end
    end
    stop();
    kick();
  endtask

  task automatic do_read(input int addr, input int count, output int data[$], output bit acked);
    bit ack;
    logic [7:0] high, low;
    data = {};
    acked = 1'b0;
    start();
    byte_out({Address, 1'b0}, ack);
    if (ack) begin
      byte_out(8'(addr >> 8), ack);
      byte_out(8'(addr), ack);
      repeated_start();
      byte_out({Address, 1'b1}, ack);
      if (!ack) fail("I2C NACK on read address");
      acked = ack;
      data_cycle = cycle;
      for (int index = 0; index < count; index++) begin
        byte_in(high, 1'b0);
        byte_in(low, index == count - 1);
        data.push_back(int'({high, low}));
      end
    end
    stop();
    kick();
  endtask

  // One process runs every transfer, so the bit-level code exists once
  bit       pending = 1'b0;
  bit       is_read;
  int       request_addr;
  int       request_count;
  int       request_data[$];
  bit       request_model;
  bit       request_acked;
  semaphore lock = new(1);

  initial begin : server
    forever begin
      wait (pending);
      if (is_read) do_read(request_addr, request_count, request_data, request_acked);
      else do_write(request_addr, request_data, request_acked, request_model);
      pending = 1'b0;
    end
  end

  task automatic write(input int addr, input int data[$], output bit acked, input bit model = 1'b1);
    lock.get();
    is_read = 1'b0;
    request_addr = addr;
    request_data = data;
    request_model = model;
    pending = 1'b1;
    wait (!pending);
    acked = request_acked;
    lock.put();
  endtask

  task automatic read(input int addr, input int count, output int data[$], output bit acked);
    lock.get();
    is_read = 1'b1;
    request_addr = addr;
    request_count = count;
    pending = 1'b1;
    wait (!pending);
    data = request_data;
    acked = request_acked;
    lock.put();
  endtask

  // Single registers

  task automatic reg_write(input int addr, input int data);
    int words[$];
    bit acked;
    words = {data};
    write(addr, words, acked);
    if (!acked) fail($sformatf("I2C write to 0x%04h not acknowledged", addr));
  endtask

  task automatic reg_read(input int addr, output int value);
    int words[$];
    bit acked;
    read(addr, 1, words, acked);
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

  // Compare a register with the model's mirror, or with its range where the count is left open
  task automatic reg_check_model(input int addr, input string name);
    int expected;
    int slack;
    int value;
    expected = hm_reg_expect(addr);
    slack = hm_reg_expect_slack(addr);
    if (expected < 0) begin
      fail($sformatf("model has no value for 0x%04h", addr));
    end else if (slack == 0) begin
      reg_check(addr, expected, name);
    end else begin
      reg_read(addr, value);
      if (value < expected || value > expected + slack) begin
        fail($sformatf("%s (0x%04h) reads %0d, expected %0d to %0d", name, addr, value, expected,
                       expected + slack));
      end else begin
        $display("tb: %s = %0d, within %0d to %0d", name, value, expected, expected + slack);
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

endinterface
