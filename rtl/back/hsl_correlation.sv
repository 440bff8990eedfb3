// Cluster stores and stub correlator

module hsl_correlation
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
(
    input  logic                                          clk_i,
    input  logic         [           2:0]                 rst_tmr_ni,
    input  logic                                          rst_ni,
    input  logic         [ NumLayers-1:0][NumRegions-1:0] cluster_valid_i,
    input  cluster_t     [ NumLayers-1:0][NumRegions-1:0] cluster_i,
    input  logic         [ NumLayers-1:0][NumRegions-1:0] cluster_edge_i,
    input  logic         [ NumLayers-1:0]                 cluster_done_i,
    input  logic         [ NumLayers-1:0][ SlotWidth-1:0] cluster_done_slot_i,
    input  cfg_back_t    [  NumSlots-1:0]                 cfg_back_i,
    output logic         [NumRegions-1:0][           1:0] cand_valid_o,
    output candidate_t   [NumRegions-1:0][           1:0] cand_o,
    input  logic         [NumRegions-1:0]                 cand_ready_i,
    output logic         [ SlotWidth-1:0]                 cand_slot_o,
    output logic                                          end_valid_o,
    output back_stats_t                                   end_o,
    input  logic                                          end_ready_i,
    output store_stats_t [ NumLayers-1:0]                 store_stats_o,
    output logic         [ NumLayers-1:0]                 store_stats_valid_o,
    output logic         [           4:0]                 store_single_o,
    output logic         [           4:0]                 store_double_o,
    output logic                                          seu_o
);

  `include "hsl_assert.svh"

  // Settings of the next crossing are registered and derived while it is still being stored
  localparam int unsigned SetupCycles = 3;
  // A lane is done at least one cycle after its last bottom read, and its last top read
  // and error count reach the end record three cycles after that
  localparam int unsigned DrainCycles = 4;

  // Sequencer state
  seq_ctrl_t seq_q;
  seq_ctrl_t seq_d;
  logic      seq_mismatch;
  logic      buffer;

  assign buffer = seq_q.crossing[0];

  // Stores
  logic         [NumLayers-1:0][        NumRegions-1:0]                         read_req;
  logic         [NumLayers-1:0][        NumRegions-1:0][    StoreAddrWidth-1:0] read_addr;
  logic         [NumLayers-1:0][        NumRegions-1:0]                         read_valid;
  store_data_t  [NumLayers-1:0][        NumRegions-1:0]                         read_data;
  logic         [NumLayers-1:0][        NumRegions-1:0]                         read_single;
  logic         [NumLayers-1:0][        NumRegions-1:0]                         read_double;
  logic         [NumLayers-1:0][        NumRegions-1:0]                         copy_req;
  logic         [NumLayers-1:0][        NumRegions-1:0][HeadCopyIndexWidth-1:0] copy_index;
  logic         [NumLayers-1:0][        NumRegions-1:0]                         copy_valid;
  head_copy_t   [NumLayers-1:0][        NumRegions-1:0]                         copy_data;
  store_marks_t [NumLayers-1:0][        NumRegions-1:0][                   1:0] marks;
  logic         [NumLayers-1:0][CrossingCountWidth-1:0]                         done_count;
  logic         [NumLayers-1:0]                                                 claim;
  logic         [NumLayers-1:0][          NumSlots-1:0][         SlotWidth-1:0] done_slot;
  logic         [NumLayers-1:0][                   1:0][   StoreTotalWidth-1:0] stored_total;
  logic         [NumLayers-1:0]                                                 store_mismatch;

  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_store
    hsl_cluster_store #(
        .Layer(layer)
    ) u_store (
        .clk_i          (clk_i),
        .rst_tmr_ni     (rst_tmr_ni),
        .rst_ni         (rst_ni),
        .cluster_valid_i(cluster_valid_i[layer]),
        .cluster_i      (cluster_i[layer]),
        .cluster_edge_i (cluster_edge_i[layer]),
        .done_i         (cluster_done_i[layer]),
        .done_slot_i    (cluster_done_slot_i[layer]),
        .cfg_back_i     (cfg_back_i),
        .read_req_i     (read_req[layer]),
        .read_buffer_i  (buffer),
        .read_addr_i    (read_addr[layer]),
        .read_valid_o   (read_valid[layer]),
        .read_data_o    (read_data[layer]),
        .read_single_o  (read_single[layer]),
        .read_double_o  (read_double[layer]),
        .copy_req_i     (copy_req[layer]),
        .copy_index_i   (copy_index[layer]),
        .copy_valid_o   (copy_valid[layer]),
        .copy_data_o    (copy_data[layer]),
        .marks_o        (marks[layer]),
        .done_count_o   (done_count[layer]),
        .claim_o        (claim[layer]),
        .done_slot_o    (done_slot[layer]),
        .stored_total_o (stored_total[layer]),
        .stats_o        (store_stats_o[layer]),
        .stats_valid_o  (store_stats_valid_o[layer]),
        .seu_o          (store_mismatch[layer])
    );
  end

  // Per-crossing lane settings. They are triplicated like the sets they come from, because an upset
  // in a plain copy would change the decisions of the cycles until it is rewritten. They follow the
  // sets every cycle and take no reset, so a crossing in the first cycle after a reset sees them.
  typedef struct packed {
    logic                    scan;
    logic [RowHalfWidth-1:0] entry_tolerance;
  } band_cfg_t;

  cfg_back_t                  cfg_q;
  band_cfg_t                  band_cfg_d;
  band_cfg_t                  band_cfg_q;
  lane_cfg_t [NumRegions-1:0] lane_cfg_d;
  lane_cfg_t [NumRegions-1:0] lane_cfg_q;
  logic      [NumRegions+1:0] cfg_mismatch;

  hsl_tmr_reg #(
      .Width($bits(cfg_back_t)),
      .HasReset(1'b0)
  ) u_cfg (
      .clk_i     (clk_i),
      .rst_ni    ('1),
      .en_i      (1'b1),
      .d_i       (cfg_back_i[seq_q.slot]),
      .q_o       (cfg_q),
      .mismatch_o(cfg_mismatch[0])
  );

  // Tops enter every band within the row tolerance up to ReplicateTolerance, and only their own
  // band above it
  assign band_cfg_d.scan = (cfg_q.row_tolerance > RowHalfWidth'(ReplicateTolerance));
  assign band_cfg_d.entry_tolerance = band_cfg_d.scan ? '0 : cfg_q.row_tolerance;

  hsl_tmr_reg #(
      .Width($bits(band_cfg_t)),
      .HasReset(1'b0)
  ) u_band_cfg (
      .clk_i     (clk_i),
      .rst_ni    ('1),
      .en_i      (1'b1),
      .d_i       (band_cfg_d),
      .q_o       (band_cfg_q),
      .mismatch_o(cfg_mismatch[1])
  );

  for (genvar region = 0; region < NumRegions; region++) begin : g_lane_cfg
    always_comb begin
      lane_cfg_d[region].offset = $signed(cfg_q.region_offset[region]);
      lane_cfg_d[region].bend_window = cfg_q.bend_window;
      lane_cfg_d[region].bend_reach = 5'(cfg_q.bend_window) + 5'(OrderSlack);
      lane_cfg_d[region].row_tolerance = cfg_q.row_tolerance;
      lane_cfg_d[region].scan = band_cfg_q.scan;
      for (int band = 0; band < NumBands; band++) begin
        lane_cfg_d[region].band_low[band] = (band == 0) ? '0 :
            RowBoundWidth'(band * BandRows) - RowBoundWidth'(band_cfg_q.entry_tolerance);
        lane_cfg_d[region].band_high[band] = (band == NumBands - 1) ? '1 :
            RowBoundWidth'(band * BandRows + BandRows - 1) +
            RowBoundWidth'(band_cfg_q.entry_tolerance);
      end
      lane_cfg_d[region].dt_min = cfg_q.dt_min;
      lane_cfg_d[region].dt_max = (TimeWidth + 2)'(cfg_q.dt_min) +
          $signed((TimeWidth + 2)'((8 << cfg_q.dt_shift) - 1));
      lane_cfg_d[region].dt_shift = cfg_q.dt_shift;
      lane_cfg_d[region].rt_edge = cfg_q.rt_edge[3:1];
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
        .mismatch_o(cfg_mismatch[2+region])
    );
  end

  // Lanes
  logic        [NumRegions-1:0]                            lane_start;
  logic        [NumRegions-1:0]                            lane_abort;
  logic        [NumRegions-1:0]                            top_req;
  top_source_e [NumRegions-1:0]                            top_source;
  logic        [NumRegions-1:0][  StoreAddrWidth-1:0]      top_addr;
  logic        [NumRegions-1:0]                            top_grant;
  logic        [NumRegions-1:0]                            top_valid;
  store_data_t [NumRegions-1:0]                            top_data;
  logic        [NumRegions-1:0]                            lane_done;
  logic        [NumRegions-1:0][ StoreCountWidth-1:0]      lane_remaining;
  logic        [NumRegions-1:0][                 1:0]      lane_drop;
  logic        [NumRegions-1:0]                            copy_single;
  logic        [NumRegions-1:0]                            copy_double;
  logic        [NumRegions-1:0]                            lane_mismatch;
  logic                                                    start_lanes;
  logic                                                    abort_lanes;

  // Top read arbitration per store region: requester 0 is the left lane, 1 the own, 2 the right
  logic        [NumRegions-1:0][                 2:0]      region_req;
  logic        [NumRegions-1:0][                 2:0]      region_grant;
  logic        [NumRegions-1:0][                 1:0]      last_grant_q;
  logic        [NumRegions-1:0][StoreReadLatency-1:0][1:0] read_owner_q;

  // The right lane reads this region's tail band before it can compare anything, so it goes
  // first. The left lane's head band and the own lane's sections share the rest in turn.
  function automatic logic [2:0] pick_next(input logic [2:0] req, input logic [1:0] last);
    logic [2:0] grant;
    if (req[2]) begin
      grant = 3'b100;
    end else if (last == 2'd0) begin
      grant = req[1] ? 3'b010 : (req[0] ? 3'b001 : 3'b000);
    end else begin
      grant = req[0] ? 3'b001 : (req[1] ? 3'b010 : 3'b000);
    end
    return grant;
  endfunction

  for (genvar region = 0; region < NumRegions; region++) begin : g_arbiter
    logic [1:0] owner;

    if (region > 0) begin : g_from_left
      assign region_req[region][0] = top_req[region-1] && (top_source[region-1] == SourceRight);
    end else begin : g_no_left
      assign region_req[region][0] = 1'b0;
    end
    assign region_req[region][1] = top_req[region] && (top_source[region] == SourceOwn);
    if (region < NumRegions - 1) begin : g_from_right
      assign region_req[region][2] = top_req[region+1] && (top_source[region+1] == SourceLeft);
    end else begin : g_no_right
      assign region_req[region][2] = 1'b0;
    end

    assign region_grant[region] = pick_next(region_req[region], last_grant_q[region]);
    assign owner = region_grant[region][0] ? 2'd0 : (region_grant[region][1] ? 2'd1 : 2'd2);

    assign read_req[LayerTop][region] = |region_req[region];
    always_comb begin
      case (owner)
        2'd0: read_addr[LayerTop][region] = top_addr[(region+NumRegions-1)%NumRegions];
        2'd1: read_addr[LayerTop][region] = top_addr[region];
        default: read_addr[LayerTop][region] = top_addr[(region+1)%NumRegions];
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_grant_q[region] <= 2'd0;
        read_owner_q[region] <= '0;
      end else begin
        if (|region_req[region]) begin
          last_grant_q[region] <= owner;
        end
        read_owner_q[region] <= {read_owner_q[region][StoreReadLatency-2:0], owner};
      end
    end
  end

  // Route read results and grants back to the lanes
  for (genvar region = 0; region < NumRegions; region++) begin : g_route
    logic from_left;
    logic from_own;
    logic from_right;

    if (region > 0) begin : g_left
      assign from_left = read_valid[LayerTop][region-1] && !read_double[LayerTop][region-1] &&
                         (read_owner_q[region-1][StoreReadLatency-1] == 2'd2);
    end else begin : g_no_left
      assign from_left = 1'b0;
    end
    assign from_own = read_valid[LayerTop][region] && !read_double[LayerTop][region] &&
                      (read_owner_q[region][StoreReadLatency-1] == 2'd1);
    if (region < NumRegions - 1) begin : g_right
      assign from_right = read_valid[LayerTop][region+1] && !read_double[LayerTop][region+1] &&
                          (read_owner_q[region+1][StoreReadLatency-1] == 2'd0);
    end else begin : g_no_right
      assign from_right = 1'b0;
    end

    assign top_valid[region] = from_left || from_own || from_right;
    always_comb begin
      if (from_left) begin
        top_data[region] = read_data[LayerTop][(region+NumRegions-1)%NumRegions];
      end else if (from_right) begin
        top_data[region] = read_data[LayerTop][(region+1)%NumRegions];
      end else begin
        top_data[region] = read_data[LayerTop][region];
      end
    end

    always_comb begin
      case (top_source[region])
        SourceLeft: begin
          top_grant[region] = region_grant[(region+NumRegions-1)%NumRegions][2] && (region > 0);
        end
        SourceRight: begin
          top_grant[region] = region_grant[(region+1)%NumRegions][0] && (region < NumRegions - 1);
        end
        default: begin
          top_grant[region] = region_grant[region][1];
        end
      endcase
    end
  end

  for (genvar region = 0; region < NumRegions; region++) begin : g_lane
    localparam int unsigned Left = (region + NumRegions - 1) % NumRegions;
    localparam int unsigned Right = (region + 1) % NumRegions;

    hsl_correlator_lane #(
        .Region(region)
    ) u_lane (
        .clk_i          (clk_i),
        .rst_tmr_ni     (rst_tmr_ni),
        .rst_ni         (rst_ni),
        .start_i        (lane_start[region]),
        .abort_i        (lane_abort[region]),
        .cfg_i          (lane_cfg_q[region]),
        .bottom_marks_i (marks[LayerBottom][region][buffer]),
        .left_marks_i   ((region > 0) ? marks[LayerTop][Left][buffer] : '0),
        .own_marks_i    (marks[LayerTop][region][buffer]),
        .right_marks_i  ((region < NumRegions - 1) ? marks[LayerTop][Right][buffer] : '0),
        .bottom_req_o   (read_req[LayerBottom][region]),
        .bottom_addr_o  (read_addr[LayerBottom][region]),
        .bottom_valid_i (read_valid[LayerBottom][region]),
        .bottom_data_i  (read_data[LayerBottom][region]),
        .bottom_double_i(read_double[LayerBottom][region]),
        .top_req_o      (top_req[region]),
        .top_source_o   (top_source[region]),
        .top_addr_o     (top_addr[region]),
        .top_grant_i    (top_grant[region]),
        .top_valid_i    (top_valid[region]),
        .top_data_i     (top_data[region]),
        .copy_req_o     (copy_req[LayerTop][region]),
        .copy_index_o   (copy_index[LayerTop][region]),
        .copy_valid_i   (copy_valid[LayerTop][region]),
        .copy_data_i    (copy_data[LayerTop][region]),
        .copy_single_o  (copy_single[region]),
        .copy_double_o  (copy_double[region]),
        .cand_valid_o   (cand_valid_o[region]),
        .cand_o         (cand_o[region]),
        .cand_ready_i   (cand_ready_i[region]),
        .done_o         (lane_done[region]),
        .remaining_o    (lane_remaining[region]),
        .drop_o         (lane_drop[region]),
        .seu_o          (lane_mismatch[region])
    );

    assign lane_start[region] = start_lanes;
    assign lane_abort[region] = abort_lanes;
  end

  // The bottom store keeps no head copy
  assign copy_req[LayerBottom]   = '0;
  assign copy_index[LayerBottom] = '0;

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
      conflict_d[layer].valid = claim[layer];
      conflict_d[layer].victim = done_count[layer] - CrossingCountWidth'(2);
      conflict_d[layer].victim_previous = done_count[layer] - CrossingCountWidth'(3);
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
    assign ahead_of[layer] = done_count[layer] - seq_q.crossing;
  end

  assign both_done = (done_count[LayerBottom] != seq_q.crossing) &&
                     (done_count[LayerTop] != seq_q.crossing);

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
          if (seq_q.aborted[buffer]) begin
            seq_d.state   = SeqDrain;
            seq_d.timer   = 4'(DrainCycles - 1);
            seq_d.skipped = 1'b1;
          end else begin
            seq_d.state = SeqRun;
            start_lanes = 1'b1;
          end
        end
      end
      SeqRun: begin
        if (conflict_current) begin
          seq_d.aborted[buffer] = 1'b1;
          abort_lanes = 1'b1;
        end
        if (&lane_done) begin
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
    final_ctrl_d.seen = done_count[LayerBottom];
    final_ctrl_d.pending = {
      final_ctrl_q.pending[StoreSumLatency-2:0], done_count[LayerBottom] != final_ctrl_q.seen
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
      final_total_q[final_index] <= stored_total[LayerBottom][final_index[0]];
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
        remaining_pair_q[pair] <= (StoreCountWidth + 1)'(lane_remaining[2*pair]) +
                                  (StoreCountWidth + 1)'(lane_remaining[2*pair+1]);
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
        single_event_q[region] <= read_single[LayerBottom][region];
        double_event_q[region] <= read_double[LayerBottom][region];
        single_event_q[NumRegions+region] <= read_single[LayerTop][region];
        double_event_q[NumRegions+region] <= read_double[LayerTop][region];
        single_event_q[2*NumRegions+region] <= copy_single[region];
        double_event_q[2*NumRegions+region] <= copy_double[region];
      end
      drop_event_q  <= lane_drop;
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

  assign seu_d = seq_mismatch || conflict_mismatch || final_mismatch || (|store_mismatch) ||
      (|lane_mismatch) || (|cfg_mismatch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= seu_d;
    end
  end

  assign seu_o = seu_q;

  // Sink unused store outputs
  logic unused_outputs;
  assign unused_outputs = ^{stored_total[LayerTop], done_slot[LayerTop], cfg_q.toa_window,
                           cfg_q.default_decision, cfg_q.stub_limit, copy_valid[LayerBottom],
                           copy_data[LayerBottom]};

  // Assertions
  `HSL_ASSERT(EndHeld, (end_valid_o && !end_ready_i) |=> (end_valid_o && $stable(end_o)), clk_i,
              rst_ni)
  `HSL_ASSERT(
      SlotInTurn,
      ((seq_q.state == SeqIdle) && both_done) |-> (done_slot[LayerBottom][seq_q.crossing[SlotWidth-1:0]] == seq_q.slot),
      clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LateEndCount,
                    (seq_q.state == SeqEnd) && ((double_step_q != '0) || (drop_step_q != '0)),
                    clk_i, rst_ni)
  `HSL_ASSERT(
      SlotsAgree,
      ((seq_q.state == SeqIdle) && both_done) |-> (done_slot[LayerBottom][seq_q.crossing[SlotWidth-1:0]] == done_slot[LayerTop][seq_q.crossing[SlotWidth-1:0]]),
      clk_i, rst_ni)
  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_check
    `HSL_ASSERT(StoreAheadBounded, claim[layer] |-> (ahead_of[layer] <= CrossingCountWidth'(3)),
                clk_i, rst_ni)
  end
  for (genvar region = 0; region < NumRegions; region++) begin : g_check_region
    `HSL_ASSERT(OneGrant, $onehot0(region_grant[region]), clk_i, rst_ni)
    `HSL_ASSERT(TopReadGranted,
                read_valid[LayerTop][region] |-> $past(|region_grant[region], StoreReadLatency),
                clk_i, rst_ni)
    `HSL_COVER(NeighbourReadDouble,
               read_double[LayerTop][region] && (read_owner_q[region][StoreReadLatency-1] != 2'd1),
               clk_i, rst_ni)
    `HSL_ASSERT(NoCandidateOutsideRun,
                |cand_valid_o[region] |-> ((seq_q.state == SeqRun) ||
                (seq_q.state == SeqDrain) || (seq_q.state == SeqSetup)),
                clk_i, rst_ni)
  end
  `HSL_COVER(AbortRunning, abort_lanes, clk_i, rst_ni)
  `HSL_COVER(AbortWaiting, conflict_next, clk_i, rst_ni)

endmodule
