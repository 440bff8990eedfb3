// Front end of one layer

module hsl_front_layer
  import hsl_pkg::*;
#(
    parameter int unsigned Layer = 0,
    parameter bit TimeWalkEnable = 1'b1,
    parameter bit SpyEnable = 1'b1,
    parameter bit HistogramEnable = 1'b1
) (
    input  logic                                       clk_i,
    input  logic             [               2:0]      rst_tmr_ni,
    input  logic                                       rst_ni,
    input  logic             [ BusesPerLayer-1:0]      hit_valid_i,
    input  hit_word_t        [ BusesPerLayer-1:0]      hit_data_i,
    input  front_slot_t                                slot_i,
    input  cfg_front_t                                 cfg_front_i,
    input  logic                                       window_idle_i,
    input  mask_access_t                               mask_access_i,
    output logic                                       mask_busy_o,
    output logic             [MaskWordPixels-1:0]      mask_rdata_o,
    input  automask_access_t                           automask_access_i,
    output automask_status_t                           automask_status_o,
    output automask_events_t                           automask_events_o,
    input  tc_access_t                                 tc_access_i,
    output logic             [               7:0]      tc_rdata_o,
    output logic             [ BusesPerLayer-1:0]      valid_o,
    output timed_hit_t       [ BusesPerLayer-1:0]      hit_o,
    output logic                                       last_o,
    output logic             [     SlotWidth-1:0]      slot_o,
    output front_stats_t                               stats_o,
    output logic                                       stats_valid_o,
    output logic             [               5:0][3:0] rejects_o,
    output logic             [               2:0]      mask_single_o,
    output logic             [               2:0]      mask_double_o,
    output logic                                       init_done_o,
    output logic                                       seu_o,
    input  hist_cfg_t                                  hist_cfg_i,
    input  logic                                       hist_count_enable_i,
    output logic             [  HistBinWidth-1:0]      hist_rdata_o,
    output logic             [ BusesPerLayer-1:0]      spy_received_o,
    output hit_word_t        [ BusesPerLayer-1:0]      spy_raw_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumRejectCauses = 6;
  localparam int unsigned MarkerStages = 7;
  localparam int unsigned FlushStage = 1;
  localparam int unsigned IntakeStatsStage = 2;
  localparam int unsigned MaskStatsStage = 6;
  localparam int unsigned OutputStage = 7;

  // The auto-mask decides a held hit three cycles after the intake decision that releases it.
  // This tap then shows the cycle before the releasing word, which lies in the hit's own window,
  // and the last slot arrives with the decision of the crossing's flushed final hit, one cycle
  // before the first hit of the next crossing can be decided.
  localparam int unsigned AutomaskStage = 4;

  typedef struct packed {
    logic                 last;
    logic [SlotWidth-1:0] slot;
  } marker_t;

  // Delay the end marker once for all lanes
  marker_t [MarkerStages:1] marker_q;
  marker_t [MarkerStages:1] marker_d;
  logic                     marker_mismatch;

  assign marker_d = {
    marker_q[MarkerStages-1:1], marker_t'{last: slot_i.last, slot: slot_i.index}
  };

  hsl_tmr_reg #(
      .Width($bits(marker_d))
  ) u_marker (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (marker_d),
      .q_o       (marker_q),
      .mismatch_o(marker_mismatch)
  );

  // Take the auto-mask set of each crossing as its first slot arrives
  automask_set_t [NumSlots-1:0] automask_set_q;
  automask_set_t                automask_set_taken;
  logic          [NumSlots-1:0] automask_set_mismatch;

  assign automask_set_taken = '{
          enable: cfg_front_i.automask.enable,
          needed: cfg_front_i.automask.threshold - 1'b1,
          slack: cfg_front_i.automask.crossings - cfg_front_i.automask.threshold
      };

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_automask_set
    hsl_tmr_reg #(
        .Width($bits(automask_set_t))
    ) u_set (
        .clk_i     (clk_i),
        .rst_ni    (rst_tmr_ni),
        .en_i      (slot_i.first && (slot_i.index == SlotWidth'(slot))),
        .d_i       (automask_set_taken),
        .q_o       (automask_set_q[slot]),
        .mismatch_o(automask_set_mismatch[slot])
    );
  end

  // Hold a clear until the lanes are empty
  logic automask_clear_pending_q;
  logic automask_clear_pending_d;
  logic automask_clear;
  logic automask_clear_mismatch;

  assign automask_clear = automask_clear_pending_q && window_idle_i;
  assign automask_clear_pending_d = automask_access_i.clear ||
                                    (automask_clear_pending_q && !automask_clear);

  hsl_tmr_reg #(
      .Width(1)
  ) u_automask_clear (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (automask_clear_pending_d),
      .q_o       (automask_clear_pending_q),
      .mismatch_o(automask_clear_mismatch)
  );

  // Build the lanes
  logic            [BusesPerLayer-1:0]                         intake_valid;
  hit_t            [BusesPerLayer-1:0]                         intake_hit;
  logic            [BusesPerLayer-1:0]                         received;
  logic            [BusesPerLayer-1:0][   NumRejectCauses-1:0] reject;
  logic            [BusesPerLayer-1:0]                         lane_busy;
  logic            [BusesPerLayer-1:0]                         fetch_valid;
  logic            [BusesPerLayer-1:0][    MaskWordPixels-1:0] fetch_data;
  logic            [BusesPerLayer-1:0]                         passed;
  logic            [BusesPerLayer-1:0]                         masked;
  hit_t            [BusesPerLayer-1:0]                         passed_hit;
  logic            [BusesPerLayer-1:0]                         lookup_double;
  logic            [BusesPerLayer-1:0]                         mask_single;
  logic            [BusesPerLayer-1:0]                         mask_double;
  logic            [BusesPerLayer-1:0]                         lane_init_done;
  logic            [BusesPerLayer-1:0]                         lane_seu;
  logic            [BusesPerLayer-1:0]                         auto_masked;
  logic            [BusesPerLayer-1:0]                         automask_entered;
  logic            [BusesPerLayer-1:0]                         automask_full;
  automask_entry_t [BusesPerLayer-1:0][   AutomaskEntries-1:0] automask_entries;
  logic            [BusesPerLayer-1:0][AutomaskCandidates-1:0] automask_candidates;
  hit_word_t       [BusesPerLayer-1:0]                         raw;
  logic            [BusesPerLayer-1:0]                         accepted;

  for (genvar bus = 0; bus < BusesPerLayer; bus++) begin : g_lane
    hsl_intake #(
        .Bus(bus)
    ) u_intake (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .hit_valid_i (hit_valid_i[bus]),
        .hit_data_i  (hit_data_i[bus]),
        .slot_open_i (slot_i.open),
        .slot_first_i(slot_i.first),
        .flush_i     (marker_q[FlushStage].last),
        .hit_cap_i   (cfg_front_i.hit_cap),
        .valid_o     (intake_valid[bus]),
        .hit_o       (intake_hit[bus]),
        .received_o  (received[bus]),
        .reject_o    (reject[bus]),
        .raw_o       (raw[bus]),
        .accepted_o  (accepted[bus])
    );

    hsl_mask #(
        .Layer(Layer),
        .Bus  (bus)
    ) u_mask (
        .clk_i                (clk_i),
        .rst_tmr_ni           (rst_tmr_ni),
        .rst_ni               (rst_ni),
        .valid_i              (intake_valid[bus]),
        .hit_i                (intake_hit[bus]),
        .window_idle_i        (window_idle_i),
        .access_i             (mask_access_i),
        .automask_set_i       (automask_set_q[marker_q[AutomaskStage].slot]),
        .automask_last_i      (marker_q[AutomaskStage].last),
        .automask_clear_i     (automask_clear),
        .busy_o               (lane_busy[bus]),
        .fetch_valid_o        (fetch_valid[bus]),
        .fetch_data_o         (fetch_data[bus]),
        .valid_o              (passed[bus]),
        .masked_o             (masked[bus]),
        .hit_o                (passed_hit[bus]),
        .lookup_double_o      (lookup_double[bus]),
        .auto_masked_o        (auto_masked[bus]),
        .automask_entered_o   (automask_entered[bus]),
        .automask_full_o      (automask_full[bus]),
        .automask_entries_o   (automask_entries[bus]),
        .automask_candidates_o(automask_candidates[bus]),
        .single_o             (mask_single[bus]),
        .double_o             (mask_double[bus]),
        .init_done_o          (lane_init_done[bus]),
        .seu_o                (lane_seu[bus])
    );
  end

  // Keep the last fetched mask word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_rdata_o <= '0;
    end else begin
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        if (fetch_valid[bus]) begin
          mask_rdata_o <= fetch_data[bus];
        end
      end
    end
  end

  assign mask_busy_o = |lane_busy;
  assign init_done_o = &lane_init_done;

  // Count auto-mask events and the entries and candidates in use
  logic            [BusesPerLayer-1:0][       AutomaskEntries-1:0] entry_valid;
  logic            [BusesPerLayer-1:0][AutomaskLaneCountWidth-1:0] lane_used_q;
  logic            [BusesPerLayer-1:0][AutomaskLaneCountWidth-1:0] lane_candidates_q;
  automask_entry_t                                                 automask_entry_q;
  logic                                                            layer_selected;

  always_comb begin
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      for (int entry = 0; entry < AutomaskEntries; entry++) begin
        entry_valid[bus][entry] = automask_entries[bus][entry].valid;
      end
    end
  end

  function automatic logic [AutomaskLayerCountWidth-1:0] layer_sum(
      input logic [BusesPerLayer-1:0][AutomaskLaneCountWidth-1:0] lane_count);
    logic [AutomaskLayerCountWidth-1:0] sum;
    sum = '0;
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      sum = sum + AutomaskLayerCountWidth'(lane_count[bus]);
    end
    return sum;
  endfunction

  assign layer_selected = (automask_access_i.layer == 1'(Layer));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      automask_events_o <= '0;
      lane_used_q <= '0;
      lane_candidates_q <= '0;
      automask_entry_q <= '0;
      automask_status_o <= '0;
    end else begin
      automask_events_o <= '{
          full: AutomaskLaneCountWidth'($countones(automask_full)),
          entered: AutomaskLaneCountWidth'($countones(automask_entered)),
          masked: AutomaskLaneCountWidth'($countones(auto_masked))
      };
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        lane_used_q[bus] <= AutomaskLaneCountWidth'($countones(entry_valid[bus]));
        lane_candidates_q[bus] <= AutomaskLaneCountWidth'($countones(automask_candidates[bus]));
      end
      if (layer_selected) begin
        automask_entry_q <= automask_entries[automask_access_i.index[AutomaskSlotWidth+:LaneWidth]]
                                            [automask_access_i.index[AutomaskSlotWidth-1:0]];
      end else begin
        automask_entry_q <= '0;
      end
      automask_status_o.clear_pending <= automask_clear_pending_q;
      automask_status_o.used <= layer_sum(lane_used_q);
      automask_status_o.candidates <= layer_sum(lane_candidates_q);
      automask_status_o.entry <= automask_entry_q;
    end
  end

  // Correct hit times
  logic time_seu;

  hsl_time_corr #(
      .Layer         (Layer),
      .TimeWalkEnable(TimeWalkEnable)
  ) u_time_corr (
      .clk_i        (clk_i),
      .rst_tmr_ni   (rst_tmr_ni),
      .rst_ni       (rst_ni),
      .window_idle_i(window_idle_i),
      .access_i     (tc_access_i),
      .rdata_o      (tc_rdata_o),
      .valid_i      (passed),
      .hit_i        (passed_hit),
      .valid_o      (valid_o),
      .hit_o        (hit_o),
      .seu_o        (time_seu)
  );

  assign last_o = marker_q[OutputStage].last;
  assign slot_o = marker_q[OutputStage].slot;

  // Count hits per crossing
  hsl_hit_stats u_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .received_i     (received),
      .reject_i       (reject),
      .intake_last_i  (marker_q[IntakeStatsStage].last),
      .intake_slot_i  (marker_q[IntakeStatsStage].slot),
      .passed_i       (passed),
      .masked_i       (masked),
      .lookup_double_i(lookup_double),
      .single_i       (mask_single),
      .double_i       (mask_double),
      .mask_last_i    (marker_q[MaskStatsStage].last),
      .mask_slot_i    (marker_q[MaskStatsStage].slot),
      .stats_o        (stats_o),
      .stats_valid_o  (stats_valid_o),
      .rejects_o      (rejects_o),
      .mask_single_o  (mask_single_o),
      .mask_double_o  (mask_double_o)
  );

  // Register the voter mismatch flag
  // The flag gathers voters from across the whole layer, which spans millimetres after layout, so
  // it leaves the unit from a flop. CNT_SEU then counts the mismatch one cycle later.
  logic seu_d;
  logic seu_q;

  assign seu_d = marker_mismatch || (|lane_seu) || time_seu || (|automask_set_mismatch) ||
                 automask_clear_mismatch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= seu_d;
    end
  end

  assign seu_o = seu_q;

  // Occupancy histograms, one per bus, fed from the intake outputs
  if (HistogramEnable) begin : g_histogram
    localparam int unsigned ReadBusLsb = LocalColWidth;

    logic [BusesPerLayer-1:0][HistBinWidth-1:0] lane_rdata;

    for (genvar bus = 0; bus < BusesPerLayer; bus++) begin : g_bus
      hsl_histogram u_histogram (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .accepted_i    (accepted[bus]),
          .col_i         (raw[bus].col[LocalColWidth-1:0]),
          .count_enable_i(hist_count_enable_i),
          .flush_i       (marker_q[IntakeStatsStage].last),
          .clear_i       (hist_cfg_i.clear),
          .read_col_i    (hist_cfg_i.addr[LocalColWidth-1:0]),
          .rdata_o       (lane_rdata[bus])
      );
    end

    // The enable and limit act in the histogram control, and the layer bit in the register bank
    logic unused_hist_cfg;
    assign unused_hist_cfg = ^{hist_cfg_i.enable, hist_cfg_i.crossings, hist_cfg_i.addr[HistAddrWidth-1]};

    // Select the addressed bus
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hist_rdata_o <= '0;
      end else begin
        hist_rdata_o <= lane_rdata[hist_cfg_i.addr[ReadBusLsb+:LaneWidth]];
      end
    end
  end else begin : g_no_histogram
    logic unused_histogram;
    assign unused_histogram = ^{hist_cfg_i, hist_count_enable_i, accepted};
    assign hist_rdata_o = '0;
  end

  // Raw words of every bus for the spy readout
  if (SpyEnable) begin : g_spy_taps
    assign spy_received_o = received;
    assign spy_raw_o = raw;
  end else begin : g_no_spy_taps
    assign spy_received_o = '0;
    assign spy_raw_o = '0;
  end

  if (!SpyEnable && !HistogramEnable) begin : g_no_raw
    logic unused_raw;
    assign unused_raw = ^raw;
  end

  // Only the hit cap of the front set is used in the lanes
  logic unused_cfg;
  assign unused_cfg = ^{cfg_front_i.window_length, cfg_front_i.idle_close};

  `HSL_ASSERT(StatsWithLast, stats_valid_o |-> $past(marker_q[MaskStatsStage].last), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(MaskAccessInWindow, |fetch_valid && slot_i.open, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputKnown, {valid_o, last_o, slot_o, stats_valid_o, mask_busy_o, init_done_o
                    }, clk_i, rst_ni)

endmodule
