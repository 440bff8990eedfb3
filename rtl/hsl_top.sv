// Herschel-BIB top level

module hsl_top
  import hsl_pkg::*;
#(
    parameter bit SpyEnable = 1'b1,
    parameter bit TimeWalkEnable = 1'b1,
    parameter bit HistogramEnable = 1'b1,
    parameter bit TriggerEnable = 1'b1,
    parameter logic [6:0] I2cAddress = 7'h48
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic      [NumLayers-1:0][BusesPerLayer-1:0] hit_valid_i,
    input  hit_word_t [NumLayers-1:0][BusesPerLayer-1:0] hit_data_i,
    input  logic      [          7:0]                    fast_cmd_i,
    output logic      [         31:0]                    out_data_o,
    output logic                                         out_ctrl_o,
    input  logic                                         i2c_scl_i,
    input  logic                                         i2c_sda_i,
    output logic                                         i2c_sda_oe_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumSeuSources = 14;

  // Resets
  logic             [              2:0]                             rst_tmr_n;
  logic                                                             rst_n;

  // Configuration and control
  cfg_front_t                                                       cfg_front_live;
  cfg_back_t                                                        cfg_back_live;
  watchdog_cfg_t                                                    watchdog_cfg;
  logic                                                             run_enable;
  logic                                                             run;
  logic                                                             init_done;
  logic                                                             swap_request;

  // Crossing control
  front_slot_t                                                      front_slot;
  logic                                                             trigger_command;
  logic                                                             resync_command;
  crossing_tag_t    [     NumSlots-1:0]                             crossing_tags;
  cfg_front_t                                                       cfg_front;
  cfg_back_t        [     NumSlots-1:0]                             cfg_back;
  logic                                                             window_idle;
  logic                                                             swap_pending;
  logic                                                             bank_select;

  // Slow-control access ports
  mask_access_t                                                     mask_access;
  logic             [    NumLayers-1:0]                             mask_busy;
  logic             [    NumLayers-1:0][   MaskWordPixels-1:0]      mask_rdata;
  tc_access_t                                                       tc_access;
  logic             [    NumLayers-1:0][                  7:0]      tc_rdata;
  table_access_t                                                    table_access;
  table_status_t                                                    table_status;
  automask_access_t                                                 automask_access;
  automask_status_t [    NumLayers-1:0]                             automask_status;
  automask_events_t [    NumLayers-1:0]                             automask_events;

  // Front end to clusterers
  logic             [    NumLayers-1:0][    BusesPerLayer-1:0]      lane_valid;
  timed_hit_t       [    NumLayers-1:0][    BusesPerLayer-1:0]      lane_hit;
  logic             [    NumLayers-1:0]                             lane_last;
  logic             [    NumLayers-1:0][        SlotWidth-1:0]      lane_slot;
  front_stats_t     [    NumLayers-1:0]                             front_stats;
  logic             [    NumLayers-1:0]                             front_stats_valid;
  logic             [    NumLayers-1:0]                             front_init_done;

  // Clusterers to stores
  logic             [    NumLayers-1:0][       NumRegions-1:0]      cluster_valid;
  cluster_t         [    NumLayers-1:0][       NumRegions-1:0]      cluster;
  logic             [    NumLayers-1:0][       NumRegions-1:0]      cluster_edge;
  logic             [    NumLayers-1:0]                             cluster_done;
  logic             [    NumLayers-1:0][        SlotWidth-1:0]      cluster_done_slot;
  cluster_stats_t   [    NumLayers-1:0]                             cluster_stats;
  logic             [    NumLayers-1:0]                             cluster_stats_valid;

  // Correlation to table
  logic             [   NumRegions-1:0][                  1:0]      cand_valid;
  candidate_t       [   NumRegions-1:0][                  1:0]      cand;
  logic             [   NumRegions-1:0]                             cand_ready;
  logic             [    SlotWidth-1:0]                             cand_slot;
  logic                                                             corr_end_valid;
  back_stats_t                                                      corr_end;
  logic                                                             corr_end_ready;
  store_stats_t     [    NumLayers-1:0]                             store_stats;
  logic             [    NumLayers-1:0]                             store_stats_valid;

  // Table to packer
  logic             [   NumRegions-1:0][                  1:0]      accepted_valid;
  stub_t            [   NumRegions-1:0][                  1:0]      accepted_stub;
  logic             [   NumRegions-1:0]                             accepted_ready;
  logic                                                             table_end_valid;
  back_stats_t                                                      table_end;
  logic                                                             table_end_ready;

  // Packer to framer
  logic                                                             packed_valid;
  stub_t                                                            packed_stub;
  logic                                                             packed_ready;
  logic                                                             packed_end_valid;
  back_stats_t                                                      packed_end;
  logic                                                             packed_end_ready;

  // Events and upsets
  counter_events_t                                                  events;
  logic             [NumSeuSources-1:0]                             seu;
  logic             [    NumLayers-1:0][                  5:0][3:0] front_rejects;
  logic             [    NumLayers-1:0][                  2:0]      front_mask_single;
  logic             [    NumLayers-1:0][                  2:0]      front_mask_double;
  logic             [    NumLayers-1:0][                  3:0]      cluster_table_full;
  logic             [    NumLayers-1:0][                  3:0]      frag_single;
  logic             [    NumLayers-1:0][                  3:0]      frag_double;
  logic             [    NumLayers-1:0][                  3:0]      queue_single;
  logic             [    NumLayers-1:0][                  3:0]      queue_double;
  logic             [    NumLayers-1:0][                  3:0]      edge_single;
  logic             [    NumLayers-1:0][                  3:0]      edge_double;
  logic             [              4:0]                             store_single;
  logic             [              4:0]                             store_double;
  logic             [              4:0]                             table_single;
  logic             [              4:0]                             table_double;
  logic             [              4:0]                             scrub_single;
  logic             [              4:0]                             scrub_double;
  logic                                                             shadow_write_refused;
  logic             [              1:0]                             stub_buffer_single;
  logic             [              1:0]                             stub_buffer_double;
  logic                                                             fcmd_invalid;
  logic                                                             watchdog_inserted;
  logic                                                             late_start;
  logic                                                             id_mismatch;
  logic                                                             swap_ignored;
  logic                                                             frame_sent;

  // Spy readout, trigger readout and histograms
  spy_cfg_t                                                         spy_cfg;
  spy_status_t                                                      spy_status;
  spy_events_t                                                      spy_events;
  trigger_cfg_t                                                     trigger_cfg;
  trigger_status_t                                                  trigger_status;
  trigger_events_t                                                  trigger_events;
  hist_cfg_t                                                        hist_cfg;
  logic             [    NumLayers-1:0][    BusesPerLayer-1:0]      spy_received;
  hit_word_t        [    NumLayers-1:0][    BusesPerLayer-1:0]      spy_raw;
  hist_status_t                                                     hist_status;
  logic             [    NumLayers-1:0][     HistBinWidth-1:0]      hist_rdata;
  logic                                                             hist_count_enable;

  // Raw segment sources and sender
  logic             [   RawSources-1:0]                             raw_ready;
  raw_segment_t     [   RawSources-1:0]                             raw_segment;
  logic             [ TriggerLanes-1:0][TriggerCountWidth-1:0]      raw_counts;
  logic             [   RawSources-1:0]                             raw_start;
  logic             [   RawSources-1:0]                             raw_read;
  raw_word_t        [   RawSources-1:0]                             raw_word;
  logic             [   RawSources-1:0]                             raw_sent;
  logic                                                             raw_request;
  logic                                                             raw_grant;
  logic                                                             raw_valid;
  logic             [             31:0]                             raw_data;
  logic                                                             raw_ctrl;
  logic                                                             raw_last;

  // Synchronize reset release
  hsl_reset_sync u_reset_sync (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rst_tmr_no(rst_tmr_n),
      .rst_no    (rst_n)
  );

  // Slow control
  hsl_slow_ctrl #(
      .SpyEnable      (SpyEnable),
      .TimeWalkEnable (TimeWalkEnable),
      .HistogramEnable(HistogramEnable),
      .TriggerEnable  (TriggerEnable),
      .I2cAddress     (I2cAddress)
  ) u_slow_ctrl (
      .clk_i            (clk_i),
      .rst_tmr_ni       (rst_tmr_n),
      .rst_ni           (rst_n),
      .i2c_scl_i        (i2c_scl_i),
      .i2c_sda_i        (i2c_sda_i),
      .i2c_sda_oe_o     (i2c_sda_oe_o),
      .cfg_front_o      (cfg_front_live),
      .cfg_back_o       (cfg_back_live),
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
      .automask_access_o(automask_access),
      .automask_status_i(automask_status),
      .automask_events_i(automask_events),
      .seu_o            (seu[0]),
      .spy_cfg_o        (spy_cfg),
      .spy_status_i     (spy_status),
      .spy_events_i     (spy_events),
      .hist_cfg_o       (hist_cfg),
      .hist_status_i    (hist_status),
      .hist_rdata_i     (hist_rdata),
      .trigger_cfg_o    (trigger_cfg),
      .trigger_status_i (trigger_status),
      .trigger_events_i (trigger_events)
  );

  // Start-up flags and counter events
  hsl_top_ctrl #(
      .NumSeuSources(NumSeuSources)
  ) u_top_ctrl (
      .clk_i                 (clk_i),
      .rst_tmr_ni            (rst_tmr_n),
      .rst_ni                (rst_n),
      .run_enable_i          (run_enable),
      .front_init_done_i     (front_init_done),
      .table_init_done_i     (table_status.init_done),
      .init_done_o           (init_done),
      .run_o                 (run),
      .front_rejects_i       (front_rejects),
      .front_mask_single_i   (front_mask_single),
      .front_mask_double_i   (front_mask_double),
      .cluster_table_full_i  (cluster_table_full),
      .frag_single_i         (frag_single),
      .frag_double_i         (frag_double),
      .queue_single_i        (queue_single),
      .queue_double_i        (queue_double),
      .edge_single_i         (edge_single),
      .edge_double_i         (edge_double),
      .store_single_i        (store_single),
      .store_double_i        (store_double),
      .table_single_i        (table_single),
      .table_double_i        (table_double),
      .scrub_single_i        (scrub_single),
      .scrub_double_i        (scrub_double),
      .stub_buffer_single_i  (stub_buffer_single),
      .stub_buffer_double_i  (stub_buffer_double),
      .fcmd_invalid_i        (fcmd_invalid),
      .watchdog_inserted_i   (watchdog_inserted),
      .late_start_i          (late_start),
      .id_mismatch_i         (id_mismatch),
      .swap_ignored_i        (swap_ignored),
      .shadow_write_refused_i(shadow_write_refused),
      .frame_sent_i          (frame_sent),
      .seu_i                 (seu),
      .events_o              (events)
  );

  // Crossing control
  hsl_crossing_ctrl #(
      .TriggerEnable(TriggerEnable)
  ) u_crossing_ctrl (
      .clk_i              (clk_i),
      .rst_tmr_ni         (rst_tmr_n),
      .rst_ni             (rst_n),
      .fast_cmd_i         (fast_cmd_i),
      .hit_valid_i        (hit_valid_i),
      .run_i              (run),
      .cfg_front_i        (cfg_front_live),
      .cfg_back_i         (cfg_back_live),
      .watchdog_cfg_i     (watchdog_cfg),
      .swap_request_i     (swap_request),
      .slot_o             (front_slot),
      .trigger_o          (trigger_command),
      .resync_o           (resync_command),
      .tags_o             (crossing_tags),
      .cfg_front_o        (cfg_front),
      .cfg_back_o         (cfg_back),
      .window_idle_o      (window_idle),
      .swap_pending_o     (swap_pending),
      .bank_select_o      (bank_select),
      .fcmd_invalid_o     (fcmd_invalid),
      .watchdog_inserted_o(watchdog_inserted),
      .late_start_o       (late_start),
      .id_mismatch_o      (id_mismatch),
      .swap_ignored_o     (swap_ignored),
      .seu_o              (seu[1])
  );

  // Front end and clusterers, one per layer
  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_layer
    hsl_front_layer #(
        .Layer          (layer),
        .TimeWalkEnable (TimeWalkEnable),
        .SpyEnable      (SpyEnable || TriggerEnable),
        .HistogramEnable(HistogramEnable)
    ) u_front (
        .clk_i              (clk_i),
        .rst_tmr_ni         (rst_tmr_n),
        .rst_ni             (rst_n),
        .hit_valid_i        (hit_valid_i[layer]),
        .hit_data_i         (hit_data_i[layer]),
        .slot_i             (front_slot),
        .cfg_front_i        (cfg_front),
        .window_idle_i      (window_idle),
        .mask_access_i      (mask_access),
        .mask_busy_o        (mask_busy[layer]),
        .mask_rdata_o       (mask_rdata[layer]),
        .automask_access_i  (automask_access),
        .automask_status_o  (automask_status[layer]),
        .automask_events_o  (automask_events[layer]),
        .tc_access_i        (tc_access),
        .tc_rdata_o         (tc_rdata[layer]),
        .valid_o            (lane_valid[layer]),
        .hit_o              (lane_hit[layer]),
        .last_o             (lane_last[layer]),
        .slot_o             (lane_slot[layer]),
        .stats_o            (front_stats[layer]),
        .stats_valid_o      (front_stats_valid[layer]),
        .rejects_o          (front_rejects[layer]),
        .mask_single_o      (front_mask_single[layer]),
        .mask_double_o      (front_mask_double[layer]),
        .init_done_o        (front_init_done[layer]),
        .seu_o              (seu[2+layer]),
        .hist_cfg_i         (hist_cfg),
        .hist_count_enable_i(hist_count_enable),
        .hist_rdata_o       (hist_rdata[layer]),
        .spy_received_o     (spy_received[layer]),
        .spy_raw_o          (spy_raw[layer])
    );

    hsl_cluster_layer #(
        .Layer(layer)
    ) u_cluster (
        .clk_i          (clk_i),
        .rst_tmr_ni     (rst_tmr_n),
        .rst_ni         (rst_n),
        .valid_i        (lane_valid[layer]),
        .hit_i          (lane_hit[layer]),
        .last_i         (lane_last[layer]),
        .slot_i         (lane_slot[layer]),
        .cfg_back_i     (cfg_back),
        .cluster_valid_o(cluster_valid[layer]),
        .cluster_o      (cluster[layer]),
        .cluster_edge_o (cluster_edge[layer]),
        .done_o         (cluster_done[layer]),
        .done_slot_o    (cluster_done_slot[layer]),
        .stats_o        (cluster_stats[layer]),
        .stats_valid_o  (cluster_stats_valid[layer]),
        .table_full_o   (cluster_table_full[layer]),
        .frag_single_o  (frag_single[layer]),
        .frag_double_o  (frag_double[layer]),
        .queue_single_o (queue_single[layer]),
        .queue_double_o (queue_double[layer]),
        .edge_single_o  (edge_single[layer]),
        .edge_double_o  (edge_double[layer]),
        .seu_o          (seu[4+layer])
    );
  end

  // Cluster stores and stub correlator
  hsl_correlation u_correlation (
      .clk_i              (clk_i),
      .rst_tmr_ni         (rst_tmr_n),
      .rst_ni             (rst_n),
      .cluster_valid_i    (cluster_valid),
      .cluster_i          (cluster),
      .cluster_edge_i     (cluster_edge),
      .cluster_done_i     (cluster_done),
      .cluster_done_slot_i(cluster_done_slot),
      .cfg_back_i         (cfg_back),
      .slot_i             (front_slot),
      .cand_valid_o       (cand_valid),
      .cand_o             (cand),
      .cand_ready_i       (cand_ready),
      .cand_slot_o        (cand_slot),
      .end_valid_o        (corr_end_valid),
      .end_o              (corr_end),
      .end_ready_i        (corr_end_ready),
      .store_stats_o      (store_stats),
      .store_stats_valid_o(store_stats_valid),
      .store_single_o     (store_single),
      .store_double_o     (store_double),
      .seu_o              (seu[6])
  );

  // Acceptance table
  hsl_table u_table (
      .clk_i                 (clk_i),
      .rst_tmr_ni            (rst_tmr_n),
      .rst_ni                (rst_n),
      .run_i                 (run),
      .cand_valid_i          (cand_valid),
      .cand_i                (cand),
      .cand_ready_o          (cand_ready),
      .cand_slot_i           (cand_slot),
      .end_valid_i           (corr_end_valid),
      .end_i                 (corr_end),
      .end_ready_o           (corr_end_ready),
      .tags_i                (crossing_tags),
      .bank_select_i         (bank_select),
      .swap_pending_i        (swap_pending),
      .cfg_back_i            (cfg_back),
      .table_access_i        (table_access),
      .table_status_o        (table_status),
      .stub_valid_o          (accepted_valid),
      .stub_o                (accepted_stub),
      .stub_ready_i          (accepted_ready),
      .end_valid_o           (table_end_valid),
      .end_o                 (table_end),
      .end_ready_i           (table_end_ready),
      .table_single_o        (table_single),
      .table_double_o        (table_double),
      .scrub_single_o        (scrub_single),
      .scrub_double_o        (scrub_double),
      .shadow_write_refused_o(shadow_write_refused),
      .seu_o                 (seu[7])
  );

  // Stub packer
  hsl_packer_stage u_packer (
      .clk_i          (clk_i),
      .rst_tmr_ni     (rst_tmr_n),
      .rst_ni         (rst_n),
      .cfg_back_i     (cfg_back),
      .slot_i         (front_slot),
      .stub_valid_i   (accepted_valid),
      .stub_i         (accepted_stub),
      .stub_ready_o   (accepted_ready),
      .end_valid_i    (table_end_valid),
      .end_i          (table_end),
      .end_ready_o    (table_end_ready),
      .out_valid_o    (packed_valid),
      .out_stub_o     (packed_stub),
      .out_ready_i    (packed_ready),
      .out_end_valid_o(packed_end_valid),
      .out_end_o      (packed_end),
      .out_end_ready_i(packed_end_ready),
      .buffer_single_o(stub_buffer_single),
      .buffer_double_o(stub_buffer_double),
      .seu_o          (seu[8])
  );

  // Occupancy histogram crossing control
  if (HistogramEnable) begin : g_histogram
    hsl_histogram_ctrl u_histogram_ctrl (
        .clk_i         (clk_i),
        .rst_tmr_ni    (rst_tmr_n),
        .rst_ni        (rst_n),
        .slot_i        (front_slot),
        .cfg_i         (hist_cfg),
        .count_enable_o(hist_count_enable),
        .status_o      (hist_status),
        .seu_o         (seu[10])
    );
  end else begin : g_no_histogram
    assign hist_count_enable = 1'b0;
    assign hist_status = '0;
    assign seu[10] = 1'b0;
  end

  // Raw-hit spy readout
  if (SpyEnable) begin : g_spy
    hsl_spy u_spy (
        .clk_i     (clk_i),
        .rst_tmr_ni(rst_tmr_n),
        .rst_ni    (rst_n),
        .slot_i    (front_slot),
        .tags_i    (crossing_tags),
        .received_i(spy_received),
        .raw_i     (spy_raw),
        .cfg_i     (spy_cfg),
        .ready_o   (raw_ready[RawSourceSpy]),
        .segment_o (raw_segment[RawSourceSpy]),
        .start_i   (raw_start[RawSourceSpy]),
        .read_i    (raw_read[RawSourceSpy]),
        .word_o    (raw_word[RawSourceSpy]),
        .sent_i    (raw_sent[RawSourceSpy]),
        .status_o  (spy_status),
        .events_o  (spy_events),
        .seu_o     (seu[11])
    );
  end else begin : g_no_spy
    logic unused_spy;
    assign unused_spy = ^{spy_cfg, raw_start[RawSourceSpy], raw_read[RawSourceSpy],
                          raw_sent[RawSourceSpy]};
    assign raw_ready[RawSourceSpy] = 1'b0;
    assign raw_segment[RawSourceSpy] = '0;
    assign raw_word[RawSourceSpy] = '0;
    assign spy_status = '0;
    assign spy_events = '0;
    assign seu[11] = 1'b0;
  end

  // Triggered readout buffer
  if (TriggerEnable) begin : g_trigger
    hsl_trigger u_trigger (
        .clk_i     (clk_i),
        .rst_tmr_ni(rst_tmr_n),
        .slot_i    (front_slot),
        .tags_i    (crossing_tags),
        .received_i(spy_received),
        .raw_i     (spy_raw),
        .trigger_i (trigger_command),
        .resync_i  (resync_command),
        .cfg_i     (trigger_cfg),
        .ready_o   (raw_ready[RawSourceTrigger]),
        .segment_o (raw_segment[RawSourceTrigger]),
        .counts_o  (raw_counts),
        .start_i   (raw_start[RawSourceTrigger]),
        .read_i    (raw_read[RawSourceTrigger]),
        .word_o    (raw_word[RawSourceTrigger]),
        .sent_i    (raw_sent[RawSourceTrigger]),
        .status_o  (trigger_status),
        .events_o  (trigger_events),
        .seu_o     (seu[12])
    );
  end else begin : g_no_trigger
    logic unused_trigger;
    assign unused_trigger = ^{
      trigger_cfg,
      trigger_command,
      resync_command,
      raw_start[RawSourceTrigger],
      raw_read[RawSourceTrigger],
      raw_sent[RawSourceTrigger]
    };
    assign raw_ready[RawSourceTrigger] = 1'b0;
    assign raw_segment[RawSourceTrigger] = '0;
    assign raw_counts = '0;
    assign raw_word[RawSourceTrigger] = '0;
    assign trigger_status = '0;
    assign trigger_events = '0;
    assign seu[12] = 1'b0;
  end

  // Without either raw readout the bus taps are unused
  if (!SpyEnable && !TriggerEnable) begin : g_no_taps
    logic unused_taps;
    assign unused_taps = ^{spy_received, spy_raw};
  end

  // Raw segment sender, shared by the spy and trigger readouts
  if (SpyEnable || TriggerEnable) begin : g_raw
    hsl_raw_sender u_raw_sender (
        .clk_i       (clk_i),
        .rst_tmr_ni  (rst_tmr_n),
        .rst_ni      (rst_n),
        .ready_i     (raw_ready),
        .segment_i   (raw_segment),
        .counts_i    (raw_counts),
        .start_o     (raw_start),
        .read_o      (raw_read),
        .word_i      (raw_word),
        .sent_o      (raw_sent),
        .request_o   (raw_request),
        .grant_i     (raw_grant),
        .word_valid_o(raw_valid),
        .word_o      (raw_data),
        .word_ctrl_o (raw_ctrl),
        .word_last_o (raw_last),
        .seu_o       (seu[13])
    );
  end else begin : g_no_raw
    logic unused_raw;
    assign unused_raw = ^{raw_ready, raw_segment, raw_counts, raw_word, raw_grant};
    assign raw_start = '0;
    assign raw_read = '0;
    assign raw_sent = '0;
    assign raw_request = 1'b0;
    assign raw_valid = 1'b0;
    assign raw_data = '0;
    assign raw_ctrl = 1'b0;
    assign raw_last = 1'b0;
    assign seu[13] = 1'b0;
  end

  // Framer
  hsl_framer u_framer (
      .clk_i                (clk_i),
      .rst_tmr_ni           (rst_tmr_n),
      .rst_ni               (rst_n),
      .tags_i               (crossing_tags),
      .front_stats_i        (front_stats),
      .front_stats_valid_i  (front_stats_valid),
      .cluster_stats_i      (cluster_stats),
      .cluster_stats_valid_i(cluster_stats_valid),
      .store_stats_i        (store_stats),
      .store_stats_valid_i  (store_stats_valid),
      .stub_valid_i         (packed_valid),
      .stub_i               (packed_stub),
      .stub_ready_o         (packed_ready),
      .end_valid_i          (packed_end_valid),
      .end_i                (packed_end),
      .end_ready_o          (packed_end_ready),
      .slot_i               (front_slot),
      .raw_request_i        (raw_request),
      .raw_grant_o          (raw_grant),
      .raw_valid_i          (raw_valid),
      .raw_word_i           (raw_data),
      .raw_ctrl_i           (raw_ctrl),
      .raw_last_i           (raw_last),
      .out_data_o           (out_data_o),
      .out_ctrl_o           (out_ctrl_o),
      .frame_sent_o         (frame_sent),
      .seu_o                (seu[9])
  );

  `HSL_ASSERT_KNOWN(OutputKnown, {out_ctrl_o, out_data_o}, clk_i, rst_n)
  `HSL_ASSERT_KNOWN(SdaKnown, i2c_sda_oe_o, clk_i, rst_n)

endmodule
