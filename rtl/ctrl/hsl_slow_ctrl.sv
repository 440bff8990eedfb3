// Slow control

module hsl_slow_ctrl
  import hsl_pkg::*;
#(
    parameter bit SpyEnable = 1'b1,
    parameter bit TimeWalkEnable = 1'b1,
    parameter bit HistogramEnable = 1'b1,
    parameter bit TriggerEnable = 1'b1,
    parameter logic [6:0] I2cAddress = 7'h48
) (
    input  logic                                                 clk_i,
    input  logic             [          2:0]                     rst_tmr_ni,
    input  logic                                                 rst_ni,
    input  logic                                                 i2c_scl_i,
    input  logic                                                 i2c_sda_i,
    output logic                                                 i2c_sda_oe_o,
    output cfg_front_t                                           cfg_front_o,
    output cfg_back_t                                            cfg_back_o,
    output watchdog_cfg_t                                        watchdog_cfg_o,
    output logic                                                 run_enable_o,
    output logic                                                 swap_request_o,
    input  logic                                                 init_done_i,
    input  logic                                                 swap_pending_i,
    input  logic                                                 bank_select_i,
    output mask_access_t                                         mask_access_o,
    input  logic             [NumLayers-1:0]                     mask_busy_i,
    input  logic             [NumLayers-1:0][MaskWordPixels-1:0] mask_rdata_i,
    output tc_access_t                                           tc_access_o,
    input  logic             [NumLayers-1:0][               7:0] tc_rdata_i,
    output table_access_t                                        table_access_o,
    input  table_status_t                                        table_status_i,
    input  counter_events_t                                      events_i,
    output automask_access_t                                     automask_access_o,
    input  automask_status_t [NumLayers-1:0]                     automask_status_i,
    input  automask_events_t [NumLayers-1:0]                     automask_events_i,
    output logic                                                 seu_o,
    output spy_cfg_t                                             spy_cfg_o,
    input  spy_status_t                                          spy_status_i,
    input  spy_events_t                                          spy_events_i,
    output hist_cfg_t                                            hist_cfg_o,
    input  hist_status_t                                         hist_status_i,
    input  logic             [NumLayers-1:0][  HistBinWidth-1:0] hist_rdata_i,
    output trigger_cfg_t                                         trigger_cfg_o,
    input  trigger_status_t                                      trigger_status_i,
    input  trigger_events_t                                      trigger_events_i
);

  `include "hsl_assert.svh"

  // Read pipeline: the registers are sampled ReadSample cycles after the read starts, so that the
  // time-correction and mask read data have settled behind their registered index
  localparam int unsigned ReadSample = 4;
  localparam int unsigned ReadStages = ReadSample + 1;

  logic [RegAddrWidth-1:0] bus_addr;
  logic                    bus_write;
  logic [RegDataWidth-1:0] bus_wdata;
  logic                    bus_read;
  logic [RegDataWidth-1:0] regbank_rdata;
  logic [RegDataWidth-1:0] counter_rdata;
  logic                    clear_counters;
  logic [  ReadStages-1:0] read_pipe_q;
  logic [  ReadStages-1:0] read_pipe_d;
  logic [RegDataWidth-1:0] regbank_sample_q;
  logic [RegDataWidth-1:0] counter_sample_q;
  logic [RegDataWidth-1:0] read_data_q;
  logic [             2:0] seu;

  // I2C target
  hsl_i2c_target #(
      .I2cAddress(I2cAddress)
  ) u_i2c_target (
      .clk_i       (clk_i),
      .rst_tmr_ni  (rst_tmr_ni),
      .rst_ni      (rst_ni),
      .i2c_scl_i   (i2c_scl_i),
      .i2c_sda_i   (i2c_sda_i),
      .i2c_sda_oe_o(i2c_sda_oe_o),
      .addr_o      (bus_addr),
      .write_o     (bus_write),
      .wdata_o     (bus_wdata),
      .read_o      (bus_read),
      .rdata_i     (read_data_q),
      .seu_o       (seu[0])
  );

  // Registers
  hsl_regbank #(
      .SpyEnable      (SpyEnable),
      .TimeWalkEnable (TimeWalkEnable),
      .HistogramEnable(HistogramEnable),
      .TriggerEnable  (TriggerEnable)
  ) u_regbank (
      .clk_i            (clk_i),
      .rst_tmr_ni       (rst_tmr_ni),
      .rst_ni           (rst_ni),
      .addr_i           (bus_addr),
      .write_i          (bus_write),
      .wdata_i          (bus_wdata),
      .rdata_o          (regbank_rdata),
      .cfg_front_o      (cfg_front_o),
      .cfg_back_o       (cfg_back_o),
      .watchdog_cfg_o   (watchdog_cfg_o),
      .run_enable_o     (run_enable_o),
      .swap_request_o   (swap_request_o),
      .clear_counters_o (clear_counters),
      .init_done_i      (init_done_i),
      .swap_pending_i   (swap_pending_i),
      .bank_select_i    (bank_select_i),
      .mask_access_o    (mask_access_o),
      .mask_busy_i      (mask_busy_i),
      .mask_rdata_i     (mask_rdata_i),
      .tc_access_o      (tc_access_o),
      .tc_rdata_i       (tc_rdata_i),
      .table_access_o   (table_access_o),
      .table_status_i   (table_status_i),
      .automask_access_o(automask_access_o),
      .automask_status_i(automask_status_i),
      .seu_o            (seu[1]),
      .read_sample_i    (read_pipe_q[ReadSample-1]),
      .spy_cfg_o        (spy_cfg_o),
      .spy_status_i     (spy_status_i),
      .hist_cfg_o       (hist_cfg_o),
      .hist_status_i    (hist_status_i),
      .hist_rdata_i     (hist_rdata_i),
      .trigger_cfg_o    (trigger_cfg_o),
      .trigger_status_i (trigger_status_i)
  );

  // Counters
  hsl_counter_bank #(
      .TriggerEnable(TriggerEnable)
  ) u_counter_bank (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_counters),
      .events_i         (events_i),
      .automask_events_i(automask_events_i),
      .spy_events_i     (spy_events_i),
      .trigger_events_i (trigger_events_i),
      .addr_i           (bus_addr),
      .rdata_o          (counter_rdata)
  );

  // Time the read sampling
  assign read_pipe_d = {read_pipe_q[ReadStages-2:0], bus_read};

  hsl_tmr_reg #(
      .Width(ReadStages)
  ) u_read_pipe (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (read_pipe_d),
      .q_o       (read_pipe_q),
      .mismatch_o(seu[2])
  );

  // Sample both banks, then merge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regbank_sample_q <= '0;
      counter_sample_q <= '0;
    end else if (read_pipe_q[ReadSample-1]) begin
      regbank_sample_q <= regbank_rdata;
      counter_sample_q <= counter_rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else if (read_pipe_q[ReadSample]) begin
      read_data_q <= regbank_sample_q | counter_sample_q;
    end
  end

  // Register the voter mismatch flag
  // The shortest path from a copy flop to the port is too short for hold at the fast corner and the
  // longest too long for the output budget, so the flag leaves from a flop. CNT_SEU then counts
  // the mismatch one cycle later.
  logic seu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= |seu;
    end
  end

  assign seu_o = seu_q;

  `HSL_ASSERT(AddressStableWhileReading, |read_pipe_q |-> $stable(bus_addr), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(OneBankPerAddress, (|regbank_rdata) && (|counter_rdata), clk_i, rst_ni)

endmodule
