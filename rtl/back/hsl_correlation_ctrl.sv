// Correlation sequencing and arbitration

module hsl_correlation_ctrl
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
(
    input  logic                                                                 clk_i,
    input  logic         [           2:0]                                        rst_tmr_ni,
    input  logic                                                                 rst_ni,
    input  cfg_back_t    [  NumSlots-1:0]                                        cfg_back_i,
    input  front_slot_t                                                          slot_i,
    input  store_marks_t [ NumLayers-1:0][        NumRegions-1:0][          1:0] marks_i,
    input  logic         [ NumLayers-1:0][CrossingCountWidth-1:0]                done_count_i,
    input  logic         [ NumLayers-1:0]                                        claim_i,
    input  logic         [ NumLayers-1:0][          NumSlots-1:0][SlotWidth-1:0] done_slot_i,
    input  logic         [           1:0][   StoreTotalWidth-1:0]                bottom_total_i,
    input  logic         [ NumLayers-1:0]                                        store_mismatch_i,
    output logic                                                                 read_buffer_o,
    output logic         [NumRegions-1:0]                                        top_read_req_o,
    output logic         [NumRegions-1:0][    StoreAddrWidth-1:0]                top_read_addr_o,
    input  logic         [NumRegions-1:0]                                        top_read_valid_i,
    input  store_data_t  [NumRegions-1:0]                                        top_read_data_i,
    input  logic         [ NumLayers-1:0][        NumRegions-1:0]                read_single_i,
    input  logic         [ NumLayers-1:0][        NumRegions-1:0]                read_double_i,
    output lane_cfg_t    [NumRegions-1:0]                                        lane_cfg_o,
    output store_marks_t [NumRegions-1:0]                                        bottom_marks_o,
    output store_marks_t [NumRegions-1:0]                                        left_marks_o,
    output store_marks_t [NumRegions-1:0]                                        own_marks_o,
    output store_marks_t [NumRegions-1:0]                                        right_marks_o,
    output logic                                                                 start_o,
    output logic                                                                 abort_o,
    output logic                                                                 read_hold_o,
    input  logic         [NumRegions-1:0]                                        top_req_i,
    input  top_source_e  [NumRegions-1:0]                                        top_source_i,
    input  logic         [NumRegions-1:0][    StoreAddrWidth-1:0]                top_addr_i,
    output logic         [NumRegions-1:0]                                        top_valid_o,
    output logic         [NumRegions-1:0]                                        top_empty_o,
    output store_data_t  [NumRegions-1:0]                                        top_data_o,
    input  logic         [NumRegions-1:0]                                        copy_single_i,
    input  logic         [NumRegions-1:0]                                        copy_double_i,
    input  logic         [NumRegions-1:0][                   1:0]                cand_valid_i,
    input  logic         [NumRegions-1:0]                                        lane_done_i,
    input  logic         [NumRegions-1:0][   StoreCountWidth-1:0]                lane_remaining_i,
    input  logic         [NumRegions-1:0][                   1:0]                lane_drop_i,
    input  logic         [NumRegions-1:0]                                        lane_mismatch_i,
    output logic         [ SlotWidth-1:0]                                        cand_slot_o,
    output logic                                                                 end_valid_o,
    output back_stats_t                                                          end_o,
    input  logic                                                                 end_ready_i,
    output logic         [           4:0]                                        store_single_o,
    output logic         [           4:0]                                        store_double_o,
    output logic                                                                 seu_o
);

  `include "hsl_assert.svh"

  // Settings of the next crossing are derived while it is still being stored
  localparam int unsigned SetupCycles = 3;
  // A lane is done one cycle after its last read has returned, and the error count of a head copy
  // read reaches the end record three cycles after that
  localparam int unsigned DrainCycles = 4;

  // Sequencer state
  seq_ctrl_t seq_q;
  seq_ctrl_t seq_d;
  logic      seq_mismatch;
  logic      buffer;
  logic      start_lanes;
  logic      abort_lanes;

  assign buffer = seq_q.crossing[0];
  assign read_buffer_o = buffer;
  assign start_o = seq_q.start_lanes;
  assign abort_o = seq_q.abort_lanes;
  assign read_hold_o = seq_q.read_hold;

  // Register the marks of the buffer being correlated. A crossing's marks are final in the cycle in
  // which its layer is done, and the lanes start one cycle later.
  store_marks_t [NumLayers-1:0][NumRegions-1:0] marks_d;
  store_marks_t [NumLayers-1:0][NumRegions-1:0] marks_q;
  logic                                         marks_mismatch;

  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_marks_d
    for (genvar region = 0; region < NumRegions; region++) begin : g_region
      assign marks_d[layer][region] = marks_i[layer][region][buffer];
    end
  end

  hsl_tmr_reg #(
      .Width($bits(marks_q))
  ) u_marks (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (marks_d),
      .q_o       (marks_q),
      .mismatch_o(marks_mismatch)
  );

  for (genvar region = 0; region < NumRegions; region++) begin : g_marks
    assign bottom_marks_o[region] = marks_q[LayerBottom][region];
    assign own_marks_o[region] = marks_q[LayerTop][region];
    if (region > 0) begin : g_left
      assign left_marks_o[region] = marks_q[LayerTop][region-1];
    end else begin : g_no_left
      assign left_marks_o[region] = '0;
    end
    if (region < NumRegions - 1) begin : g_right
      assign right_marks_o[region] = marks_q[LayerTop][region+1];
    end else begin : g_no_right
      assign right_marks_o[region] = '0;
    end
  end

  // Per-crossing lane settings. They are triplicated like the sets they come from, because an upset
  // in a plain copy would change the decisions of the cycles until it is rewritten. They follow the
  // sets every cycle and take no reset, so a crossing in the first cycle after a reset sees them.
  typedef struct packed {
    logic [3:0]                           bend_window;
    logic [RowHalfWidth-1:0]              row_tolerance;
    logic signed [TimeWidth:0]            dt_min;
    logic [1:0]                           dt_shift;
    logic [2:0][TimeWidth-1:0]            rt_edge;
    logic [NumRegions-1:0][BendWidth-1:0] region_offset;
  } lane_set_t;

  lane_set_t [  NumSlots-1:0] set_d;
  lane_set_t [  NumSlots-1:0] set_q;
  lane_set_t                  cfg;
  lane_cfg_t [NumRegions-1:0] lane_cfg_d;
  lane_cfg_t [NumRegions-1:0] lane_cfg_q;
  logic      [  NumRegions:0] cfg_mismatch;

  // Register the sets at the port
  // The sets change only at a crossing start, long before the crossing is correlated, so the
  // extra cycle keeps every derived setting off the input path without delaying a crossing.
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_set
    assign set_d[slot] = '{
            bend_window: cfg_back_i[slot].bend_window,
            row_tolerance: cfg_back_i[slot].row_tolerance,
            dt_min: cfg_back_i[slot].dt_min,
            dt_shift: cfg_back_i[slot].dt_shift,
            rt_edge: cfg_back_i[slot].rt_edge[3:1],
            region_offset: cfg_back_i[slot].region_offset
        };
  end

  hsl_tmr_reg #(
      .Width($bits(set_q)),
      .HasReset(1'b0)
  ) u_sets (
      .clk_i     (clk_i),
      .rst_ni    ('1),
      .en_i      (1'b1),
      .d_i       (set_d),
      .q_o       (set_q),
      .mismatch_o(cfg_mismatch[0])
  );

  assign cfg = set_q[seq_q.slot];

  for (genvar region = 0; region < NumRegions; region++) begin : g_lane_cfg
    always_comb begin
      lane_cfg_d[region].offset = $signed(cfg.region_offset[region]);
      lane_cfg_d[region].bend_window = cfg.bend_window;
      lane_cfg_d[region].bend_reach = 5'(cfg.bend_window) + 5'(OrderSlack);
      lane_cfg_d[region].row_tolerance = cfg.row_tolerance;
      lane_cfg_d[region].dt_min = cfg.dt_min;
      lane_cfg_d[region].dt_max = (TimeWidth + 2)'(cfg.dt_min) +
          $signed((TimeWidth + 2)'((8 << cfg.dt_shift) - 1));
      lane_cfg_d[region].dt_shift = cfg.dt_shift;
      lane_cfg_d[region].rt_edge = cfg.rt_edge;
    end

    hsl_tmr_reg #(
        .Width($bits(lane_cfg_t)),
        .HasReset(1'b0)
    ) u_lane_cfg (
        .clk_i     (clk_i),
        .rst_ni    ('1),
        .en_i      (1'b1),
        .d_i       (lane_cfg_d[region]),
        .q_o       (lane_cfg_q[region]),
        .mismatch_o(cfg_mismatch[1+region])
    );
  end

  assign lane_cfg_o = lane_cfg_q;

  // Top read requests, arbitration and returns
  logic reads_closed;
  logic reads_mismatch;

  hsl_correlation_reads u_reads (
      .clk_i            (clk_i),
      .rst_tmr_ni       (rst_tmr_ni),
      .rst_ni           (rst_ni),
      .closed_i         (reads_closed),
      .clear_i          (seq_q.read_hold),
      .top_req_i        (top_req_i),
      .top_source_i     (top_source_i),
      .top_addr_i       (top_addr_i),
      .top_read_req_o   (top_read_req_o),
      .top_read_addr_o  (top_read_addr_o),
      .top_read_valid_i (top_read_valid_i),
      .top_read_data_i  (top_read_data_i),
      .top_read_double_i(read_double_i[LayerTop]),
      .top_valid_o      (top_valid_o),
      .top_empty_o      (top_empty_o),
      .top_data_o       (top_data_o),
      .seu_o            (reads_mismatch)
  );

  // Stop a crossing that is still being compared at its correlation deadline, like a claim of its
  // buffer, so that its slot is free before the crossing four starts later takes it
  logic [NumSlots-1:0] expired;
  logic                deadline_mismatch;
  logic                deadline_hit;

  hsl_slot_deadline #(
      .Cycles(CorrelationCutCycles)
  ) u_deadline (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .rst_ni    (rst_ni),
      .slot_i    (slot_i),
      .expired_o (expired),
      .seu_o     (deadline_mismatch)
  );

  assign deadline_hit = expired[seq_q.slot] && !seq_q.aborted[buffer]
      && ((seq_q.state == SeqLaunch) || (seq_q.state == SeqRun));

  // Conflicts between store writes and held buffers. A claim names the crossing that last held
  // the buffer, and it is matched against the sequencer one cycle later, so that a claim in the
  // cycle of an end record handshake applies to the crossing it hit.
  typedef struct packed {
    logic                          valid;
    logic [CrossingCountWidth-1:0] victim;
    logic [CrossingCountWidth-1:0] victim_previous;
  } conflict_t;

  conflict_t [NumLayers-1:0] conflict_d;
  conflict_t [NumLayers-1:0] conflict_q;
  logic                      conflict_mismatch;
  logic                      conflict_current;
  logic                      conflict_next;

  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      conflict_d[layer].valid = claim_i[layer];
      conflict_d[layer].victim = done_count_i[layer] - CrossingCountWidth'(2);
      conflict_d[layer].victim_previous = done_count_i[layer] - CrossingCountWidth'(3);
    end
  end

  hsl_tmr_reg #(
      .Width($bits(conflict_d))
  ) u_conflict (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (conflict_d),
      .q_o       (conflict_q),
      .mismatch_o(conflict_mismatch)
  );

  // A claim of the buffer being correlated closes its reads from the next cycle on: the control
  // sends no top read, and the block stops the lanes' bottom and head copy reads with the hold.
  logic claim_hit;

  always_comb begin
    claim_hit = 1'b0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (conflict_d[layer].valid && (conflict_d[layer].victim == seq_q.crossing)) begin
        claim_hit = 1'b1;
      end
    end
  end

  assign reads_closed = claim_hit || deadline_hit || seq_q.read_hold;

  always_comb begin
    conflict_current = 1'b0;
    conflict_next = 1'b0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (conflict_q[layer].valid && (conflict_q[layer].victim == seq_q.crossing)) begin
        conflict_current = 1'b1;
      end
      if (conflict_q[layer].valid && (conflict_q[layer].victim_previous == seq_q.crossing)) begin
        conflict_next = 1'b1;
      end
    end
  end

  // Sequence the crossings
  logic both_done;
  logic [NumLayers-1:0][CrossingCountWidth-1:0] ahead_of;

  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_ahead
    assign ahead_of[layer] = done_count_i[layer] - seq_q.crossing;
  end

  assign both_done = (done_count_i[LayerBottom] != seq_q.crossing) &&
                     (done_count_i[LayerTop] != seq_q.crossing);

  always_comb begin
    seq_d = seq_q;
    start_lanes = 1'b0;
    abort_lanes = 1'b0;

    if (conflict_next) begin
      seq_d.aborted[!buffer] = 1'b1;
    end

    case (seq_q.state)
      SeqSetup: begin
        if (conflict_current) begin
          seq_d.aborted[buffer] = 1'b1;
        end
        if (seq_q.timer == '0) begin
          seq_d.state = SeqIdle;
        end else begin
          seq_d.timer = seq_q.timer - 1'b1;
        end
      end
      SeqIdle: begin
        if (conflict_current) begin
          seq_d.aborted[buffer] = 1'b1;
        end else if (both_done) begin
          if (seq_q.aborted[buffer] || expired[seq_q.slot]) begin
            seq_d.state   = SeqDrain;
            seq_d.timer   = 4'(DrainCycles - 1);
            seq_d.skipped = 1'b1;
          end else begin
            seq_d.state = SeqLaunch;
            start_lanes = 1'b1;
          end
        end
      end
      // The lanes take start in this cycle, so their done flags belong to the crossing from the next
      SeqLaunch: begin
        if (conflict_current || deadline_hit) begin
          seq_d.aborted[buffer] = 1'b1;
          abort_lanes = 1'b1;
        end
        seq_d.state = SeqRun;
      end
      SeqRun: begin
        if (conflict_current || deadline_hit) begin
          seq_d.aborted[buffer] = 1'b1;
          abort_lanes = 1'b1;
        end
        if (&lane_done_i) begin
          seq_d.state = SeqDrain;
          seq_d.timer = 4'(DrainCycles - 1);
        end
      end
      SeqDrain: begin
        if (seq_q.timer == '0) begin
          seq_d.state = SeqEnd;
        end else begin
          seq_d.timer = seq_q.timer - 1'b1;
        end
      end
      SeqEnd: begin
        if (end_ready_i) begin
          seq_d.state = SeqSetup;
          seq_d.timer = 4'(SetupCycles - 1);
          seq_d.crossing = seq_q.crossing + 1'b1;
          seq_d.slot = seq_q.slot + 1'b1;
          seq_d.aborted[buffer] = 1'b0;
          seq_d.skipped = 1'b0;
        end
      end
      default: begin
        seq_d.state = SeqIdle;
      end
    endcase

    // Start, abort and hold leave from this register
    seq_d.start_lanes = start_lanes;
    seq_d.abort_lanes = abort_lanes;
    seq_d.read_hold   = claim_hit || deadline_hit || (seq_q.read_hold && !start_lanes);
  end

  hsl_tmr_reg #(
      .Width($bits(seq_ctrl_t))
  ) u_seq (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (seq_d),
      .q_o       (seq_q),
      .mismatch_o(seq_mismatch)
  );

  // Bottom clusters of each crossing, taken once the bottom layer has finished it. The store's
  // total trails its marks by three cycles, and the layer cannot claim the buffer again before
  // it has finished the crossing in between. Four entries keep a crossing's count even when the
  // bottom layer runs two crossings ahead of the sequencer.
  typedef struct packed {
    logic [CrossingCountWidth-1:0]   seen;
    logic [StoreSumLatency-1:0]      pending;
    logic [StoreSumLatency-1:0][1:0] pending_index;
  } final_ctrl_t;

  final_ctrl_t                            final_ctrl_q;
  final_ctrl_t                            final_ctrl_d;
  logic                                   final_mismatch;
  logic        [3:0][StoreTotalWidth-1:0] final_total_q;
  logic        [1:0]                      final_index;

  always_comb begin
    final_ctrl_d = final_ctrl_q;
    final_ctrl_d.seen = done_count_i[LayerBottom];
    final_ctrl_d.pending = {
      final_ctrl_q.pending[StoreSumLatency-2:0], done_count_i[LayerBottom] != final_ctrl_q.seen
    };
    final_ctrl_d.pending_index = {
      final_ctrl_q.pending_index[StoreSumLatency-2:0], final_ctrl_q.seen[1:0]
    };
  end

  hsl_tmr_reg #(
      .Width($bits(final_ctrl_t))
  ) u_final_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (final_ctrl_d),
      .q_o       (final_ctrl_q),
      .mismatch_o(final_mismatch)
  );

  assign final_index = final_ctrl_q.pending_index[StoreSumLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_total_q <= '0;
    end else if (final_ctrl_q.pending[StoreSumLatency-1]) begin
      final_total_q[final_index] <= bottom_total_i[final_index[0]];
    end
  end

  // Bottoms left in the lanes
  logic [                3:0][  StoreCountWidth:0] remaining_pair_q;
  logic [                1:0][StoreCountWidth+1:0] remaining_quad_q;
  logic [StoreTotalWidth-1:0]                      remaining_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_pair_q  <= '0;
      remaining_quad_q  <= '0;
      remaining_total_q <= '0;
    end else begin
      for (int pair = 0; pair < 4; pair++) begin
        remaining_pair_q[pair] <= (StoreCountWidth + 1)'(lane_remaining_i[2*pair]) +
                                  (StoreCountWidth + 1)'(lane_remaining_i[2*pair+1]);
      end
      for (int quad = 0; quad < 2; quad++) begin
        remaining_quad_q[quad] <= (StoreCountWidth + 2)'(remaining_pair_q[2*quad]) +
                                  (StoreCountWidth + 2)'(remaining_pair_q[2*quad+1]);
      end
      remaining_total_q <= StoreTotalWidth'(remaining_quad_q[0]) +
                           StoreTotalWidth'(remaining_quad_q[1]);
    end
  end

  function automatic logic [4:0] count_events(input logic [23:0] events);
    return count_ones(events[15:0]) + count_ones(16'(events[23:16]));
  endfunction

  // SRAM error events of every read. A top word is counted by each lane that reads it, because a
  // neighbour lane that drops a word silently would lose its stub unflagged.
  logic [23:0] single_event_q;
  logic [23:0] double_event_q;
  logic [15:0] drop_event_q;
  logic [ 4:0] double_step_q;
  logic [ 4:0] drop_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_event_q <= '0;
      double_event_q <= '0;
      drop_event_q <= '0;
      double_step_q <= '0;
      drop_step_q <= '0;
    end else begin
      for (int region = 0; region < NumRegions; region++) begin
        single_event_q[region] <= read_single_i[LayerBottom][region];
        double_event_q[region] <= read_double_i[LayerBottom][region];
        single_event_q[NumRegions+region] <= read_single_i[LayerTop][region];
        double_event_q[NumRegions+region] <= read_double_i[LayerTop][region];
        single_event_q[2*NumRegions+region] <= copy_single_i[region];
        double_event_q[2*NumRegions+region] <= copy_double_i[region];
      end
      drop_event_q  <= lane_drop_i;
      double_step_q <= count_events(double_event_q);
      drop_step_q   <= count_ones(drop_event_q);
    end
  end

  assign store_single_o = count_events(single_event_q);
  assign store_double_o = count_events(double_event_q);

  // Crossing end record
  back_stats_t end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q <= '0;
    end else begin
      if ((seq_q.state == SeqIdle) && (seq_d.state != SeqIdle)) begin
        end_q <= '0;
        end_q.slot <= seq_q.slot;
      end else begin
        end_q.store_double   <= add_saturate(end_q.store_double, double_step_q);
        end_q.window_dropped <= add_saturate(end_q.window_dropped, drop_step_q);
        if ((seq_q.state == SeqDrain) && (seq_d.state == SeqEnd)) begin
          end_q.bottoms_unprocessed <= seq_q.skipped ? CountWidth'(final_total_q[seq_q.crossing[1:0]]) :
                                                       CountWidth'(remaining_total_q);
        end
      end
    end
  end

  assign end_valid_o = (seq_q.state == SeqEnd);
  assign end_o = end_q;
  assign cand_slot_o = seq_q.slot;

  // Register the voter mismatch flag
  // The flag gathers the wide voters of every lane setting and store across the unit, which missed
  // the clock at the slow corner after layout as a path to the port, so it leaves the unit from a
  // flop. CNT_SEU then counts the mismatch one cycle later.
  logic seu_d;
  logic seu_q;

  assign seu_d = seq_mismatch || conflict_mismatch || final_mismatch || marks_mismatch ||
      deadline_mismatch ||
      reads_mismatch || (|store_mismatch_i) ||
      (|lane_mismatch_i) || (|cfg_mismatch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= seu_d;
    end
  end

  assign seu_o = seu_q;

  // Sink unused inputs
  logic unused_inputs;
  logic [NumSlots-1:0] unused_settings;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_unused
    assign unused_settings[slot] = ^{cfg_back_i[slot].toa_window, cfg_back_i[slot].rt_edge[0],
                                    cfg_back_i[slot].rt_edge[4], cfg_back_i[slot].default_decision,
                                    cfg_back_i[slot].stub_limit};
  end

  assign unused_inputs = ^{unused_settings, done_slot_i[LayerTop], cand_valid_i};

  // Assertions
  `HSL_ASSERT(EndHeld, (end_valid_o && !end_ready_i) |=> (end_valid_o && $stable(end_o)), clk_i,
              rst_ni)
  `HSL_ASSERT(
      SlotInTurn,
      ((seq_q.state == SeqIdle) && both_done) |-> (done_slot_i[LayerBottom][seq_q.crossing[SlotWidth-1:0]] == seq_q.slot),
      clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LateEndCount,
                    (seq_q.state == SeqEnd) && ((double_step_q != '0) || (drop_step_q != '0)),
                    clk_i, rst_ni)
  `HSL_ASSERT(
      SlotsAgree,
      ((seq_q.state == SeqIdle) && both_done) |-> (done_slot_i[LayerBottom][seq_q.crossing[SlotWidth-1:0]] == done_slot_i[LayerTop][seq_q.crossing[SlotWidth-1:0]]),
      clk_i, rst_ni)
  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_check
    `HSL_ASSERT(StoreAheadBounded, claim_i[layer] |-> (ahead_of[layer] <= CrossingCountWidth'(3)),
                clk_i, rst_ni)
  end
  for (genvar region = 0; region < NumRegions; region++) begin : g_check_region
    `HSL_ASSERT_NEVER(ReadWhileClosed, seq_q.read_hold && top_read_req_o[region], clk_i, rst_ni)
    `HSL_ASSERT(NoCandidateOutsideRun,
                |cand_valid_i[region] |-> ((seq_q.state == SeqRun) ||
                (seq_q.state == SeqDrain) || (seq_q.state == SeqSetup)),
                clk_i, rst_ni)
  end
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_check_settings
    // A run must see its own crossing's settings through the port register and both derived copies
    `HSL_ASSERT(SettingsSettled,
                (start_lanes && (seq_q.slot == SlotWidth'(slot))) |-> ($stable(
                    cfg_back_i[slot]
                ) && $past(
                    $stable(cfg_back_i[slot])
                ) && $past(
                    $stable(cfg_back_i[slot]), 2
                ) && ($past(
                    seq_q.slot
                ) == SlotWidth'(slot)) && ($past(
                    seq_q.slot, 2
                ) == SlotWidth'(slot))),
                clk_i, rst_ni)
    `HSL_ASSERT(SettingsHeld,
                (((seq_q.state == SeqLaunch) || (seq_q.state == SeqRun)) &&
         (seq_q.slot == SlotWidth'(slot))) |-> $stable(
                    cfg_back_i[slot]
                ),
                clk_i, rst_ni)
  end
  `HSL_COVER(AbortRunning, abort_lanes, clk_i, rst_ni)
  `HSL_COVER(AbortWaiting, conflict_next, clk_i, rst_ni)
  `HSL_COVER(DeadlineRunning, deadline_hit, clk_i, rst_ni)
  `HSL_COVER(DeadlineWaiting, (seq_q.state == SeqIdle) && both_done && expired[seq_q.slot]
             && !seq_q.aborted[buffer], clk_i, rst_ni)

endmodule
