// Configuration and status registers

module hsl_regbank
  import hsl_pkg::*;
#(
    parameter bit SpyEnable = 1'b1,
    parameter bit TimeWalkEnable = 1'b1,
    parameter bit HistogramEnable = 1'b1,
    parameter bit TriggerEnable = 1'b1
) (
    input  logic                                                    clk_i,
    input  logic             [             2:0]                     rst_tmr_ni,
    input  logic                                                    rst_ni,
    input  logic             [RegAddrWidth-1:0]                     addr_i,
    input  logic                                                    write_i,
    input  logic             [RegDataWidth-1:0]                     wdata_i,
    output logic             [RegDataWidth-1:0]                     rdata_o,
    output cfg_front_t                                              cfg_front_o,
    output cfg_back_t                                               cfg_back_o,
    output watchdog_cfg_t                                           watchdog_cfg_o,
    output logic                                                    run_enable_o,
    output logic                                                    swap_request_o,
    output logic                                                    clear_counters_o,
    input  logic                                                    init_done_i,
    input  logic                                                    swap_pending_i,
    input  logic                                                    bank_select_i,
    output mask_access_t                                            mask_access_o,
    input  logic             [   NumLayers-1:0]                     mask_busy_i,
    input  logic             [   NumLayers-1:0][MaskWordPixels-1:0] mask_rdata_i,
    output tc_access_t                                              tc_access_o,
    input  logic             [   NumLayers-1:0][               7:0] tc_rdata_i,
    output table_access_t                                           table_access_o,
    input  table_status_t                                           table_status_i,
    output automask_access_t                                        automask_access_o,
    input  automask_status_t [   NumLayers-1:0]                     automask_status_i,
    output logic                                                    seu_o,
    input  logic                                                    read_sample_i,
    output spy_cfg_t                                                spy_cfg_o,
    input  spy_status_t                                             spy_status_i,
    output hist_cfg_t                                               hist_cfg_o,
    input  hist_status_t                                            hist_status_i,
    input  logic             [   NumLayers-1:0][  HistBinWidth-1:0] hist_rdata_i,
    output trigger_cfg_t                                            trigger_cfg_o,
    input  trigger_status_t                                         trigger_status_i
);

  `include "hsl_assert.svh"

  // Register addresses
  localparam logic [15:0] AddrChipId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0001;
  localparam logic [15:0] AddrControl = 16'h0002;
  localparam logic [15:0] AddrStatus = 16'h0003;
  localparam logic [15:0] AddrOptions = 16'h0004;
  localparam logic [15:0] AddrWindowLength = 16'h0010;
  localparam logic [15:0] AddrIdleClose = 16'h0011;
  localparam logic [15:0] AddrHitCap = 16'h0012;
  localparam logic [15:0] AddrToaWindow = 16'h0013;
  localparam logic [15:0] AddrWdPeriod = 16'h0014;
  localparam logic [15:0] AddrWdTolerance = 16'h0015;
  localparam logic [15:0] AddrWdGuard = 16'h0016;
  localparam logic [15:0] AddrBendWindow = 16'h0020;
  localparam logic [15:0] AddrRowTolerance = 16'h0021;
  localparam logic [15:0] AddrDtMin = 16'h0022;
  localparam logic [15:0] AddrDtShift = 16'h0023;
  localparam logic [15:0] AddrRtEdge0 = 16'h0024;
  localparam logic [15:0] AddrRegionOffset0 = 16'h0030;
  localparam logic [15:0] AddrDefaultDecision = 16'h0038;
  localparam logic [15:0] AddrStubLimit = 16'h0039;
  localparam logic [15:0] AddrMaskAddr = 16'h0300;
  localparam logic [15:0] AddrMaskData = 16'h0301;
  localparam logic [15:0] AddrMaskCmd = 16'h0302;
  localparam logic [15:0] AddrTableAddr = 16'h0400;
  localparam logic [15:0] AddrTableData0 = 16'h0401;
  localparam logic [15:0] AddrReadbackCrc0 = 16'h0405;
  localparam logic [15:0] AddrReadbackCrc1 = 16'h0406;
  localparam logic [15:0] AddrAutomaskControl = 16'h0500;
  localparam logic [15:0] AddrAutomaskStatus = 16'h0501;
  localparam logic [15:0] AddrAutomaskCrossings = 16'h0502;
  localparam logic [15:0] AddrAutomaskThreshold = 16'h0503;
  localparam logic [15:0] AddrAutomaskUsed0 = 16'h0504;
  localparam logic [15:0] AddrAutomaskCandidates0 = 16'h0506;
  localparam logic [15:0] AddrAutomaskEntry0 = 16'h0580;

  localparam logic [15:0] ChipId = 16'h4842;
  localparam logic [15:0] Version = 16'h0100;
  localparam int unsigned NumRtEdges = 5;
  localparam int unsigned TableDataWords = 4;
  localparam int unsigned MaskAddrRegWidth = 1 + LaneWidth + MaskAddrWidth;
  localparam int unsigned StubLimitWidth = ColHalfWidth + 1;

  // CONTROL and STATUS bits
  localparam int unsigned CtrlRunEnable = 0;
  localparam int unsigned CtrlWatchdogEnable = 1;
  localparam int unsigned CtrlSwapRequest = 2;
  localparam int unsigned CtrlClearCounters = 3;
  localparam int unsigned CtrlReadbackStart = 4;
  localparam int unsigned StatusShadowRefused = 6;
  localparam int unsigned StatusMaskRefused = 7;
  localparam int unsigned AutomaskCtrlEnable = 0;
  localparam int unsigned AutomaskCtrlClear = 1;
  localparam int unsigned AutomaskDefaultCrossings = 1000;
  localparam int unsigned AutomaskDefaultThreshold = 500;

  typedef struct packed {
    logic                                 run_enable;
    logic                                 watchdog_enable;
    logic [WindowLenWidth-1:0]            window_length;
    logic [7:0]                           idle_close;
    logic [WindowLenWidth-1:0]            hit_cap;
    logic [TimeWidth-1:0]                 toa_window;
    logic [15:0]                          wd_period;
    logic [7:0]                           wd_tolerance;
    logic [7:0]                           wd_guard;
    logic [3:0]                           bend_window;
    logic [RowHalfWidth-1:0]              row_tolerance;
    logic [TimeWidth:0]                   dt_min;
    logic [1:0]                           dt_shift;
    logic [NumRtEdges-1:0][TimeWidth-1:0] rt_edge;
    logic [NumRegions-1:0][BendWidth-1:0] region_offset;
    logic [3:0]                           default_decision;
    logic [StubLimitWidth-1:0]            stub_limit;
    logic [MaskAddrRegWidth-1:0]          mask_addr;
    logic [TableWordAddrWidth-1:0]        table_addr;
    logic [TableDataWords-1:0][15:0]      table_data;
    logic                                 shadow_refused;
    logic                                 mask_refused;
    logic                                 automask_enable;
    logic [AutomaskCountWidth-1:0]        automask_crossings;
    logic [AutomaskCountWidth-1:0]        automask_threshold;
  } reg_file_t;

  localparam reg_file_t RegReset = '{
      window_length: WindowLenWidth'(512),
      hit_cap: WindowLenWidth'(512),
      toa_window: TimeWidth'(4),
      wd_period: 16'd960,
      wd_tolerance: 8'd16,
      wd_guard: 8'd32,
      bend_window: 4'd8,
      row_tolerance: RowHalfWidth'(4),
      dt_min: 9'h1FC,
      rt_edge: {8'd128, 8'd96, 8'd64, 8'd32, 8'd0},
      stub_limit: StubLimitWidth'(600),
      automask_crossings: AutomaskCountWidth'(AutomaskDefaultCrossings),
      automask_threshold: AutomaskCountWidth'(AutomaskDefaultThreshold),
      default: '0
  };

  // One-cycle requests to the rest of the chip
  typedef struct packed {
    logic             swap_request;
    logic             clear_counters;
    logic             readback_start;
    logic             table_write;
    mask_access_t     mask_access;
    tc_access_t       tc_access;
    automask_access_t automask_access;
  } request_t;

  reg_file_t        regs_q;
  reg_file_t        regs_d;
  request_t         req_q;
  request_t         req_d;
  logic      [ 3:0] seu;

  logic             mask_layer;
  logic             mask_busy;
  logic             tc_timewalk;
  logic             tc_offset;
  logic             tc_layer;
  logic      [15:0] status;

  // Decode the slow-control targets of the current address
  assign mask_layer  = regs_q.mask_addr[MaskAddrRegWidth-1];
  assign mask_busy   = mask_busy_i[mask_layer];
  assign tc_timewalk = (addr_i[15:6] == 10'(16'h0100 >> 6)) && TimeWalkEnable;
  assign tc_offset   = addr_i[15:7] == 9'(16'h0200 >> 7);
  assign tc_layer    = addr_i[9] ? addr_i[6] : addr_i[5];

  // Auto-mask entries occupy the upper half of their page
  logic                 automask_entry_read;
  logic [NumLayers-1:0] automask_clear_pending;

  assign automask_entry_read = addr_i[15:7] == 9'(AddrAutomaskEntry0 >> 7);

  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      automask_clear_pending[layer] = automask_status_i[layer].clear_pending;
    end
  end

  // Update registers and requests
  always_comb begin
    regs_d                      = regs_q;
    req_d                       = '0;

    // Present the time-correction index of the current address
    req_d.tc_access.layer       = tc_layer;
    req_d.tc_access.is_offset   = addr_i[9];
    req_d.tc_access.index       = addr_i[9] ? addr_i[5:0] : {1'b0, addr_i[4:0]};
    req_d.tc_access.wdata       = wdata_i[7:0];
    req_d.tc_access.we          = write_i && (tc_timewalk || tc_offset);

    // Present the auto-mask entry of the current address
    req_d.automask_access.layer = addr_i[6];
    req_d.automask_access.index = addr_i[AutomaskRegIndexWidth-1:0];

    // Hold the mask target of the next request
    req_d.mask_access.layer     = mask_layer;
    req_d.mask_access.bus       = regs_q.mask_addr[MaskAddrWidth+:LaneWidth];
    req_d.mask_access.addr      = regs_q.mask_addr[MaskAddrWidth-1:0];
    req_d.mask_access.wdata     = wdata_i;

    // Advance the staging addresses the cycle after their request
    if (req_q.table_write) begin
      regs_d.table_addr = regs_q.table_addr + 1'b1;
    end
    if (req_q.mask_access.req && req_q.mask_access.we) begin
      regs_d.mask_addr = regs_q.mask_addr + 1'b1;
    end

    // Set sticky flags
    if (table_status_i.write_refused) begin
      regs_d.shadow_refused = 1'b1;
    end

    if (write_i) begin
      case (addr_i)
        AddrControl: begin
          regs_d.run_enable      = wdata_i[CtrlRunEnable];
          regs_d.watchdog_enable = wdata_i[CtrlWatchdogEnable];
          req_d.swap_request     = wdata_i[CtrlSwapRequest];
          req_d.clear_counters   = wdata_i[CtrlClearCounters];
          req_d.readback_start   = wdata_i[CtrlReadbackStart];
        end
        // A flag raised in the same cycle as its clear stays set
        AddrStatus: begin
          if (wdata_i[StatusShadowRefused] && !table_status_i.write_refused) begin
            regs_d.shadow_refused = 1'b0;
          end
          if (wdata_i[StatusMaskRefused]) begin
            regs_d.mask_refused = 1'b0;
          end
        end
        AddrWindowLength: regs_d.window_length = wdata_i[WindowLenWidth-1:0];
        AddrIdleClose: regs_d.idle_close = wdata_i[7:0];
        AddrHitCap: regs_d.hit_cap = wdata_i[WindowLenWidth-1:0];
        AddrToaWindow: regs_d.toa_window = wdata_i[TimeWidth-1:0];
        AddrWdPeriod: regs_d.wd_period = wdata_i;
        AddrWdTolerance: regs_d.wd_tolerance = wdata_i[7:0];
        AddrWdGuard: regs_d.wd_guard = wdata_i[7:0];
        AddrBendWindow: regs_d.bend_window = wdata_i[3:0];
        AddrRowTolerance: regs_d.row_tolerance = wdata_i[RowHalfWidth-1:0];
        AddrDtMin: regs_d.dt_min = wdata_i[TimeWidth:0];
        AddrDtShift: regs_d.dt_shift = wdata_i[1:0];
        AddrDefaultDecision: regs_d.default_decision = wdata_i[3:0];
        AddrStubLimit: regs_d.stub_limit = wdata_i[StubLimitWidth-1:0];
        AddrMaskAddr: regs_d.mask_addr = wdata_i[MaskAddrRegWidth-1:0];
        AddrMaskData: begin
          if (mask_busy) begin
            regs_d.mask_refused = 1'b1;
          end else begin
            req_d.mask_access.req = 1'b1;
            req_d.mask_access.we  = 1'b1;
          end
        end
        AddrMaskCmd: begin
          if (wdata_i[0] && mask_busy) begin
            regs_d.mask_refused = 1'b1;
          end else if (wdata_i[0]) begin
            req_d.mask_access.req = 1'b1;
          end
        end
        AddrTableAddr: regs_d.table_addr = wdata_i[TableWordAddrWidth-1:0];
        AddrAutomaskControl: begin
          regs_d.automask_enable = wdata_i[AutomaskCtrlEnable];
          req_d.automask_access.clear = wdata_i[AutomaskCtrlClear];
        end
        AddrAutomaskCrossings: regs_d.automask_crossings = wdata_i[AutomaskCountWidth-1:0];
        AddrAutomaskThreshold: regs_d.automask_threshold = wdata_i[AutomaskCountWidth-1:0];
        default: begin
          for (int edge_index = 0; edge_index < NumRtEdges; edge_index++) begin
            if (addr_i == AddrRtEdge0 + 16'(edge_index)) begin
              regs_d.rt_edge[edge_index] = wdata_i[TimeWidth-1:0];
            end
          end
          for (int region = 0; region < NumRegions; region++) begin
            if (addr_i == AddrRegionOffset0 + 16'(region)) begin
              regs_d.region_offset[region] = wdata_i[BendWidth-1:0];
            end
          end
          for (int word = 0; word < TableDataWords; word++) begin
            if (addr_i == AddrTableData0 + 16'(word)) begin
              regs_d.table_data[word] = wdata_i;
            end
          end
          req_d.table_write = addr_i == AddrTableData0 + 16'(TableDataWords - 1);
        end
      endcase
    end
  end

  hsl_tmr_reg #(
      .Width     ($bits(reg_file_t)),
      .ResetValue(RegReset)
  ) u_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (regs_d),
      .q_o       (regs_q),
      .mismatch_o(seu[0])
  );

  hsl_tmr_reg #(
      .Width     ($bits(request_t)),
      .ResetValue('0)
  ) u_requests (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (req_d),
      .q_o       (req_q),
      .mismatch_o(seu[1])
  );

  assign seu_o = |seu;

  // Spy and histogram registers
  localparam logic [15:0] AddrHistControl = 16'h0600;
  localparam logic [15:0] AddrHistCrossings = 16'h0601;
  localparam logic [15:0] AddrHistCount = 16'h0602;
  localparam logic [15:0] AddrHistStatus = 16'h0603;
  localparam logic [15:0] AddrHistAddr = 16'h0604;
  localparam logic [8:0] PageHistData = 9'(16'h0680 >> 7);
  localparam logic [15:0] AddrSpyControl = 16'h0700;
  localparam logic [15:0] AddrSpySelect = 16'h0701;
  localparam logic [15:0] AddrSpyRatio = 16'h0702;
  localparam logic [15:0] AddrSpyStatus = 16'h0703;

  typedef struct packed {
    spy_cfg_t                 spy;
    logic                     hist_enable;
    logic [CountWidth-1:0]    hist_crossings;
    logic [HistAddrWidth-1:0] hist_addr;
    logic                     hist_clear;
  } option_regs_t;

  option_regs_t        options_q;
  option_regs_t        options_d;
  logic                hist_data_read;
  logic         [15:0] option_rdata;

  assign hist_data_read = addr_i[15:7] == PageHistData;

  always_comb begin
    options_d = options_q;
    options_d.hist_clear = 1'b0;

    // Step the bin address once the read has been sampled
    if (HistogramEnable && read_sample_i && hist_data_read) begin
      options_d.hist_addr = options_q.hist_addr + 1'b1;
    end

    if (write_i) begin
      case (addr_i)
        AddrHistControl: begin
          options_d.hist_enable = HistogramEnable && wdata_i[0];
          options_d.hist_clear  = HistogramEnable && wdata_i[1];
        end
        AddrHistCrossings: options_d.hist_crossings = HistogramEnable ? wdata_i : '0;
        AddrHistAddr: options_d.hist_addr = HistogramEnable ? wdata_i[HistAddrWidth-1:0] : '0;
        AddrSpyControl: options_d.spy.enable = SpyEnable && wdata_i[0];
        AddrSpySelect: begin
          options_d.spy.layer = SpyEnable && wdata_i[LaneWidth];
          options_d.spy.bus   = SpyEnable ? wdata_i[LaneWidth-1:0] : '0;
        end
        AddrSpyRatio: options_d.spy.ratio = SpyEnable ? wdata_i[SpyRatioWidth-1:0] : '0;
        default: ;
      endcase
    end
  end

  hsl_tmr_reg #(
      .Width($bits(option_regs_t))
  ) u_options (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (options_d),
      .q_o       (options_q),
      .mismatch_o(seu[2])
  );

  assign spy_cfg_o = options_q.spy;
  assign hist_cfg_o = '{
          enable: options_q.hist_enable,
          clear: options_q.hist_clear,
          crossings: options_q.hist_crossings,
          addr: options_q.hist_addr
      };

  // Trigger registers
  localparam logic [15:0] AddrTriggerControl = 16'h0710;
  localparam logic [15:0] AddrTriggerLatency = 16'h0711;
  localparam logic [15:0] AddrTriggerStatus = 16'h0712;
  localparam trigger_cfg_t TriggerReset = '{
      enable: 1'b0,
      latency: TriggerLatencyWidth'(TriggerEnable)
  };

  trigger_cfg_t trigger_q;
  trigger_cfg_t trigger_d;

  always_comb begin
    trigger_d = trigger_q;
    if (write_i && TriggerEnable) begin
      case (addr_i)
        AddrTriggerControl: trigger_d.enable = wdata_i[0];
        AddrTriggerLatency: trigger_d.latency = wdata_i[TriggerLatencyWidth-1:0];
        default: ;
      endcase
    end
  end

  hsl_tmr_reg #(
      .Width     ($bits(trigger_cfg_t)),
      .ResetValue(TriggerReset)
  ) u_trigger (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (trigger_d),
      .q_o       (trigger_q),
      .mismatch_o(seu[3])
  );

  // Latency 0 is taken as 1
  always_comb begin
    trigger_cfg_o = trigger_q;
    if (trigger_q.latency == '0) begin
      trigger_cfg_o.latency = TriggerLatencyWidth'(1);
    end
  end

  // Read the option registers; other addresses read zero here
  always_comb begin
    option_rdata = '0;
    if (HistogramEnable) begin
      case (addr_i)
        AddrHistControl: option_rdata[0] = options_q.hist_enable;
        AddrHistCrossings: option_rdata = options_q.hist_crossings;
        AddrHistCount: option_rdata = hist_status_i.count;
        AddrHistStatus: option_rdata[1:0] = {hist_status_i.done, hist_status_i.busy};
        AddrHistAddr: option_rdata = 16'(options_q.hist_addr);
        default: begin
          if (hist_data_read) begin
            option_rdata = hist_rdata_i[options_q.hist_addr[HistAddrWidth-1]];
          end
        end
      endcase
    end
    if (SpyEnable) begin
      case (addr_i)
        AddrSpyControl: option_rdata[0] = options_q.spy.enable;
        AddrSpySelect: option_rdata[LaneWidth:0] = {options_q.spy.layer, options_q.spy.bus};
        AddrSpyRatio: option_rdata[SpyRatioWidth-1:0] = options_q.spy.ratio;
        AddrSpyStatus: option_rdata[1:0] = spy_status_i.held;
        default: ;
      endcase
    end
    if (TriggerEnable) begin
      case (addr_i)
        AddrTriggerControl: option_rdata[0] = trigger_q.enable;
        AddrTriggerLatency: option_rdata[TriggerLatencyWidth-1:0] = trigger_q.latency;
        AddrTriggerStatus: option_rdata[2:0] = {trigger_status_i.sending, trigger_status_i.held};
        default: ;
      endcase
    end
  end

  // Drive the configuration, clamped to the supported ranges
  always_comb begin
    cfg_front_o = '0;
    cfg_front_o.window_length = regs_q.window_length;
    if (regs_q.window_length == '0) begin
      cfg_front_o.window_length = WindowLenWidth'(1);
    end else if (regs_q.window_length > WindowLenWidth'(MaxWindowLength)) begin
      cfg_front_o.window_length = WindowLenWidth'(MaxWindowLength);
    end
    cfg_front_o.idle_close = regs_q.idle_close;
    cfg_front_o.automask.enable = regs_q.automask_enable;
    cfg_front_o.automask.crossings = regs_q.automask_crossings;
    cfg_front_o.automask.threshold = regs_q.automask_threshold;
    if (regs_q.automask_crossings == '0) begin
      cfg_front_o.automask.crossings = AutomaskCountWidth'(1);
    end
    if ((regs_q.automask_crossings == '0) || (regs_q.automask_threshold == '0)) begin
      cfg_front_o.automask.threshold = AutomaskCountWidth'(1);
    end else if (regs_q.automask_threshold > regs_q.automask_crossings) begin
      cfg_front_o.automask.threshold = regs_q.automask_crossings;
    end
    cfg_front_o.hit_cap = regs_q.hit_cap;
    if (regs_q.hit_cap > WindowLenWidth'(MaxHitCap)) begin
      cfg_front_o.hit_cap = WindowLenWidth'(MaxHitCap);
    end
  end

  always_comb begin
    cfg_back_o = '0;
    cfg_back_o.toa_window = regs_q.toa_window;
    cfg_back_o.bend_window = regs_q.bend_window;
    cfg_back_o.row_tolerance = regs_q.row_tolerance;
    cfg_back_o.dt_min = regs_q.dt_min;
    cfg_back_o.dt_shift = regs_q.dt_shift;
    cfg_back_o.rt_edge = regs_q.rt_edge;
    cfg_back_o.region_offset = regs_q.region_offset;
    cfg_back_o.default_decision = regs_q.default_decision;
    cfg_back_o.stub_limit = regs_q.stub_limit;
    if (regs_q.stub_limit > StubLimitWidth'(MaxStubLimit)) begin
      cfg_back_o.stub_limit = StubLimitWidth'(MaxStubLimit);
    end
  end

  assign watchdog_cfg_o = '{
          enable: regs_q.watchdog_enable,
          period: regs_q.wd_period,
          tolerance: regs_q.wd_tolerance,
          guard: regs_q.wd_guard
      };

  assign run_enable_o = regs_q.run_enable;
  assign swap_request_o = req_q.swap_request;
  assign clear_counters_o = req_q.clear_counters;
  assign mask_access_o = req_q.mask_access;
  assign tc_access_o = req_q.tc_access;
  assign automask_access_o = req_q.automask_access;
  assign table_access_o = '{
          write: req_q.table_write,
          addr: regs_q.table_addr,
          wdata: regs_q.table_data,
          readback_start: req_q.readback_start
      };

  // Read the current address
  assign status = {
    6'h00,
    table_status_i.readback_double,
    table_status_i.readback_single,
    regs_q.mask_refused,
    regs_q.shadow_refused,
    table_status_i.readback_busy,
    |mask_busy_i,
    bank_select_i,
    swap_pending_i,
    regs_q.run_enable && init_done_i,
    init_done_i
  };

  always_comb begin
    rdata_o = '0;
    case (addr_i)
      AddrChipId: rdata_o = ChipId;
      AddrVersion: rdata_o = Version;
      AddrControl: begin
        rdata_o[CtrlRunEnable] = regs_q.run_enable;
        rdata_o[CtrlWatchdogEnable] = regs_q.watchdog_enable;
      end
      AddrStatus: rdata_o = status;
      AddrOptions: rdata_o[3:0] = {TriggerEnable, HistogramEnable, TimeWalkEnable, SpyEnable};
      AddrWindowLength: rdata_o = 16'(regs_q.window_length);
      AddrIdleClose: rdata_o = 16'(regs_q.idle_close);
      AddrHitCap: rdata_o = 16'(regs_q.hit_cap);
      AddrToaWindow: rdata_o = 16'(regs_q.toa_window);
      AddrWdPeriod: rdata_o = regs_q.wd_period;
      AddrWdTolerance: rdata_o = 16'(regs_q.wd_tolerance);
      AddrWdGuard: rdata_o = 16'(regs_q.wd_guard);
      AddrBendWindow: rdata_o = 16'(regs_q.bend_window);
      AddrRowTolerance: rdata_o = 16'(regs_q.row_tolerance);
      AddrDtMin: rdata_o = 16'(regs_q.dt_min);
      AddrDtShift: rdata_o = 16'(regs_q.dt_shift);
      AddrDefaultDecision: rdata_o = 16'(regs_q.default_decision);
      AddrStubLimit: rdata_o = 16'(regs_q.stub_limit);
      AddrMaskAddr: rdata_o = 16'(regs_q.mask_addr);
      AddrMaskData: rdata_o = mask_rdata_i[mask_layer];
      AddrTableAddr: rdata_o = 16'(regs_q.table_addr);
      AddrReadbackCrc0: rdata_o = table_status_i.readback_crc[0];
      AddrReadbackCrc1: rdata_o = table_status_i.readback_crc[1];
      AddrAutomaskControl: rdata_o[AutomaskCtrlEnable] = regs_q.automask_enable;
      AddrAutomaskStatus: rdata_o[0] = |automask_clear_pending;
      AddrAutomaskCrossings: rdata_o = 16'(regs_q.automask_crossings);
      AddrAutomaskThreshold: rdata_o = 16'(regs_q.automask_threshold);
      default: begin
        for (int edge_index = 0; edge_index < NumRtEdges; edge_index++) begin
          if (addr_i == AddrRtEdge0 + 16'(edge_index)) begin
            rdata_o = 16'(regs_q.rt_edge[edge_index]);
          end
        end
        for (int region = 0; region < NumRegions; region++) begin
          if (addr_i == AddrRegionOffset0 + 16'(region)) begin
            rdata_o = 16'(regs_q.region_offset[region]);
          end
        end
        for (int word = 0; word < TableDataWords; word++) begin
          if (addr_i == AddrTableData0 + 16'(word)) begin
            rdata_o = regs_q.table_data[word];
          end
        end
        if (tc_timewalk || tc_offset) begin
          rdata_o = 16'(tc_rdata_i[tc_layer]);
        end
        for (int layer = 0; layer < NumLayers; layer++) begin
          if (addr_i == AddrAutomaskUsed0 + 16'(layer)) begin
            rdata_o = 16'(automask_status_i[layer].used);
          end
          if (addr_i == AddrAutomaskCandidates0 + 16'(layer)) begin
            rdata_o = 16'(automask_status_i[layer].candidates);
          end
        end
        if (automask_entry_read) begin
          rdata_o = {
            automask_status_i[addr_i[6]].entry.valid,
            automask_status_i[addr_i[6]].entry.active,
            automask_status_i[addr_i[6]].entry.pixel
          };
        end
      end
    endcase
    rdata_o = rdata_o | option_rdata;
  end

  // Keep the table status fields that the registers do not show
  logic unused_status;
  assign unused_status = table_status_i.init_done;

  `HSL_ASSERT(SwapRequestPulse, swap_request_o |=> !swap_request_o, clk_i, rst_ni)
  `HSL_ASSERT(ClearPulse, clear_counters_o |=> !clear_counters_o, clk_i, rst_ni)
  `HSL_ASSERT(HistClearPulse, hist_cfg_o.clear |=> !hist_cfg_o.clear, clk_i, rst_ni)
  `HSL_ASSERT(TableWritePulse, table_access_o.write |=> !table_access_o.write, clk_i, rst_ni)
  `HSL_ASSERT(MaskRequestPulse, mask_access_o.req |=> !mask_access_o.req, clk_i, rst_ni)
  `HSL_ASSERT(TcWritePulse, tc_access_o.we |=> !tc_access_o.we, clk_i, rst_ni)
  `HSL_ASSERT(AutomaskClearPulse, automask_access_o.clear |=> !automask_access_o.clear, clk_i,
              rst_ni)
  `HSL_ASSERT(
      AutomaskThresholdInRange,
      (cfg_front_o.automask.threshold != '0) && (cfg_front_o.automask.threshold <= cfg_front_o.automask.crossings),
      clk_i, rst_ni)
  `HSL_ASSERT(NoMaskRequestWhileBusy, mask_access_o.req |-> !$past(mask_busy), clk_i, rst_ni)
  `HSL_ASSERT(
      WindowLengthInRange,
      (cfg_front_o.window_length != '0) && (cfg_front_o.window_length <= WindowLenWidth'(MaxWindowLength)),
      clk_i, rst_ni)
  `HSL_ASSERT(HitCapInRange, cfg_front_o.hit_cap <= WindowLenWidth'(MaxHitCap), clk_i, rst_ni)
  `HSL_ASSERT(StubLimitInRange, cfg_back_o.stub_limit <= StubLimitWidth'(MaxStubLimit), clk_i,
              rst_ni)
  `HSL_ASSERT(TableAddrAdvances, table_access_o.write |=> table_access_o.addr == $past
                                 (table_access_o.addr) + 1'b1, clk_i, rst_ni)

endmodule
