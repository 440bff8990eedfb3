// Top-level testbench

`timescale 1ns / 1ps

module tb #(
  parameter bit SpyEnable = 1'b1,
  parameter bit TimeWalkEnable = 1'b1,
  parameter bit HistogramEnable = 1'b1,
  parameter bit TriggerEnable = 1'b1
);

  import hsl_tb_pkg::*;
  import hsl_tb_random_pkg::*;

  localparam int unsigned NumLayers = 2;
  localparam int unsigned BusesPerLayer = 8;
  localparam int unsigned NumLanes = NumLayers * BusesPerLayer;
  localparam logic [6:0] I2cAddress = 7'h48;
  localparam logic [31:0] IdleWord = 32'hBCBC_BCBC;
  localparam realtime HalfPeriod = 5.2ns;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n;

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
    .TriggerEnable  (TriggerEnable),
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

  // Bus-functional models, scoreboard and monitor
  hsl_tb_fcmd_bfm fcmd (
    .clk_i     (clk),
    .fast_cmd_o(fast_cmd)
  );

  hsl_tb_hit_bfm #(
    .NumLayers    (NumLayers),
    .BusesPerLayer(BusesPerLayer)
  ) hits (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .fcmd       (fcmd),
    .hit_valid_o(hit_valid),
    .hit_data_o (hit_data)
  );

  hsl_tb_i2c_bfm #(
    .Address(I2cAddress)
  ) i2c (
    .clk_i          (clk),
    .sda_i          (sda),
    .scl_o          (scl),
    .sda_drive_low_o(sda_drive_low)
  );

  hsl_tb_scoreboard sb (
    .clk_i(clk),
    .hits (hits),
    .fcmd (fcmd),
    .i2c  (i2c)
  );

  hsl_tb_out_monitor #(
    .IdleWord(IdleWord)
  ) monitor (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .out_data_i(out_data),
    .out_ctrl_i(out_ctrl),
    .sda_oe_i  (sda_oe),
    .sb        (sb)
  );

  // Test state
  string  test_name;
  int     watchdog_limit = 200000;
  int     table_bends = 2;
  bit     table_over_i2c = 1'b0;
  int     seed_value;
  longint reset_release_cycle = 0;

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle - progress_cycle > longint'(watchdog_limit)) begin
      $display("TEST FAILED: no progress for %0d cycles at cycle %0d", watchdog_limit, cycle);
      $fatal(1, "tb: watchdog");
    end
  end

  `include "tb_tests.svh"

  // Test selection
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("i2c_half=%d", i2c.half));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("table_bends=%d", table_bends));
    table_over_i2c = $test$plusargs("table_i2c");
    // Seed the crossing generator and the random streams from the case file, never from the
    // simulator's own generator, so that every simulator drives the same stimulus
    if (!$value$plusargs("gen_seed=%d", seed_value) && !$value$plusargs("seed=%d", seed_value)) begin
      $fatal(1, "tb: neither +gen_seed nor +seed is given");
    end
    hm_gen_seed(seed_value);
    hm_trig_build(int'(TriggerEnable));
    random_seed(seed_value);
    $display("tb: test %s, build spy %0d time walk %0d histograms %0d trigger %0d, generator seed %0d",
             test_name, SpyEnable, TimeWalkEnable, HistogramEnable, TriggerEnable, seed_value);
    hits.idle();
    fcmd.idle();
    i2c.bus_idle();
    rst_n = 1'b1;
    #1ns rst_n = 1'b0;
    if ($test$plusargs("ram_list")) begin
      #2ns;
      foreach (ram_paths[index]) $display("tb: RAM %s", ram_paths[index]);
    end
    run_test(test_name);
    sb.finish(test_name);
  end

endmodule
