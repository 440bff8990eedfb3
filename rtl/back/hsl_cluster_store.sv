// Cluster store of one layer

module hsl_cluster_store
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
#(
    parameter int unsigned Layer = LayerBottom
) (
    input  logic                                                          clk_i,
    input  logic         [                   2:0]                         rst_tmr_ni,
    input  logic                                                          rst_ni,
    input  logic         [        NumRegions-1:0]                         cluster_valid_i,
    input  cluster_t     [        NumRegions-1:0]                         cluster_i,
    input  logic         [        NumRegions-1:0]                         cluster_edge_i,
    input  logic                                                          done_i,
    input  logic         [         SlotWidth-1:0]                         done_slot_i,
    input  cfg_back_t    [          NumSlots-1:0]                         cfg_back_i,
    input  logic         [        NumRegions-1:0]                         read_req_i,
    input  logic                                                          read_buffer_i,
    input  logic         [        NumRegions-1:0][    StoreAddrWidth-1:0] read_addr_i,
    output logic         [        NumRegions-1:0]                         read_valid_o,
    output store_data_t  [        NumRegions-1:0]                         read_data_o,
    output logic         [        NumRegions-1:0]                         read_single_o,
    output logic         [        NumRegions-1:0]                         read_double_o,
    input  logic         [        NumRegions-1:0]                         copy_req_i,
    input  logic         [        NumRegions-1:0][HeadCopyIndexWidth-1:0] copy_index_i,
    output logic         [        NumRegions-1:0]                         copy_valid_o,
    output head_copy_t   [        NumRegions-1:0]                         copy_data_o,
    output store_marks_t [        NumRegions-1:0][                   1:0] marks_o,
    output logic         [CrossingCountWidth-1:0]                         done_count_o,
    output logic                                                          claim_o,
    output logic         [          NumSlots-1:0][         SlotWidth-1:0] done_slot_o,
    output logic         [                   1:0][   StoreTotalWidth-1:0] stored_total_o,
    output store_stats_t                                                  stats_o,
    output logic                                                          stats_valid_o,
    output logic                                                          seu_o
);

  `include "hsl_assert.svh"

  localparam logic IsTop = (Layer == LayerTop);

  // Register the inputs
  logic [NumRegions-1:0]    in_valid_q;
  cluster_t [NumRegions-1:0] in_cluster_q;
  logic [NumRegions-1:0]    in_edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= cluster_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_cluster_q <= cluster_i;
    in_edge_q <= cluster_edge_i;
  end

  // Carry the done marker alongside the clusters
  done_mark_t input_mark;
  done_mark_t input_mark_q;
  done_mark_t stage_mark_q;
  done_mark_t stats_mark_q;
  logic [2:0] mark_mismatch;

  assign input_mark = '{done: done_i, slot: done_slot_i};

  hsl_tmr_reg #(
      .Width($bits(done_mark_t))
  ) u_input_mark (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (input_mark),
      .q_o       (input_mark_q),
      .mismatch_o(mark_mismatch[0])
  );

  hsl_tmr_reg #(
      .Width($bits(done_mark_t))
  ) u_stage_mark (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (input_mark_q),
      .q_o       (stage_mark_q),
      .mismatch_o(mark_mismatch[1])
  );

  hsl_tmr_reg #(
      .Width($bits(done_mark_t))
  ) u_stats_mark (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (stage_mark_q),
      .q_o       (stats_mark_q),
      .mismatch_o(mark_mismatch[2])
  );

  // Register the settings of every slot at the port, so that the bounds below are derived from
  // flops. A slot's set changes only at its crossing start, which is more cycles ahead of the
  // crossing's first store write than the three that the set takes to reach the bounds.
  typedef struct packed {
    logic [TimeWidth-1:0] edge_low;
    logic [TimeWidth-1:0] edge_high;
  } edge_set_t;

  typedef struct packed {
    logic [3:0]                           bend_window;
    logic signed [TimeWidth:0]            dt_min;
    logic [1:0]                           dt_shift;
    logic [NumRegions-1:0][BendWidth-1:0] region_offset;
  } reach_set_t;

  edge_set_t  [NumSlots-1:0] edge_set_d;
  edge_set_t  [NumSlots-1:0] edge_set_q;
  reach_set_t [NumSlots-1:0] reach_set_q;
  logic       [         1:0] set_mismatch;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_edge_set
    assign edge_set_d[slot] = '{
            edge_low: cfg_back_i[slot].rt_edge[0],
            edge_high: cfg_back_i[slot].rt_edge[4]
        };
  end

  hsl_tmr_reg #(
      .Width($bits(edge_set_q)),
      .HasReset(1'b0)
  ) u_edge_sets (
      .clk_i     (clk_i),
      .rst_ni    ('1),
      .en_i      (1'b1),
      .d_i       (edge_set_d),
      .q_o       (edge_set_q),
      .mismatch_o(set_mismatch[0])
  );

  if (IsTop) begin : g_reach_sets
    reach_set_t [NumSlots-1:0] reach_set_d;

    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
      assign reach_set_d[slot] = '{
              bend_window: cfg_back_i[slot].bend_window,
              dt_min: cfg_back_i[slot].dt_min,
              dt_shift: cfg_back_i[slot].dt_shift,
              region_offset: cfg_back_i[slot].region_offset
          };
    end

    hsl_tmr_reg #(
        .Width($bits(reach_set_q)),
        .HasReset(1'b0)
    ) u_reach_sets (
        .clk_i     (clk_i),
        .rst_ni    ('1),
        .en_i      (1'b1),
        .d_i       (reach_set_d),
        .q_o       (reach_set_q),
        .mismatch_o(set_mismatch[1])
    );
  end else begin : g_no_reach_sets
    assign reach_set_q = '0;
    assign set_mismatch[1] = 1'b0;
  end

  // Time range that can still form a stub, per crossing slot. The bounds are triplicated like the
  // sets they come from, so an upset cannot change which clusters are kept. They follow the sets
  // every cycle and take no reset, so a crossing right after a reset already sees them.
  typedef struct packed {
    logic signed [TimeBoundWidth-1:0] keep_low;
    logic signed [TimeBoundWidth-1:0] keep_high;
    logic signed [TimeBoundWidth-1:0] high_base;
    logic signed [TimeBoundWidth-1:0] high_span;
  } keep_bounds_t;

  keep_bounds_t [NumSlots-1:0] keep_q;
  keep_bounds_t [NumSlots-1:0] keep_d;
  logic         [NumSlots-1:0] keep_mismatch;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_bounds
    logic signed [TimeBoundWidth-1:0] dt_min;
    logic signed [TimeBoundWidth-1:0] edge_low;
    logic signed [TimeBoundWidth-1:0] edge_high;
    logic signed [TimeBoundWidth-1:0] span;

    assign dt_min = IsTop ? TimeBoundWidth'(reach_set_q[slot].dt_min) : '0;
    assign edge_low = $signed({3'b000, edge_set_q[slot].edge_low});
    assign edge_high = $signed({3'b000, edge_set_q[slot].edge_high});
    assign span = IsTop ? $signed(
        TimeBoundWidth'((8 << reach_set_q[slot].dt_shift) - 2)
    ) : $signed(
        {TimeBoundWidth{1'b1}}
    );

    assign keep_d[slot].keep_low = edge_low + dt_min;
    assign keep_d[slot].high_base = edge_high + dt_min;
    assign keep_d[slot].high_span = span;
    assign keep_d[slot].keep_high = keep_q[slot].high_base + keep_q[slot].high_span;

    hsl_tmr_reg #(
        .Width($bits(keep_bounds_t)),
        .HasReset(1'b0)
    ) u_keep (
        .clk_i     (clk_i),
        .rst_ni    ('1),
        .en_i      (1'b1),
        .d_i       (keep_d[slot]),
        .q_o       (keep_q[slot]),
        .mismatch_o(keep_mismatch[slot])
    );
  end

  // Head and tail band marks per crossing slot. The head band of region r holds what the bottoms
  // of region r - 1 can reach, and its tail band what those of region r + 1 can reach, widened
  // by the order slack. Only the top store's bands are read.
  typedef logic signed [BandThresholdWidth-1:0] threshold_t;

  typedef struct packed {
    threshold_t reach;
    threshold_t limit;
  } band_mark_t;

  band_limits_t [NumSlots-1:0][NumRegions-1:0] band_limits_q;
  logic         [NumSlots-1:0][NumRegions-1:0] head_mismatch;
  logic         [NumSlots-1:0][NumRegions-1:0] tail_mismatch;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_band_slot
    for (genvar region = 0; region < NumRegions; region++) begin : g_band_region
      if (IsTop && (region > 0)) begin : g_head
        band_mark_t head_d;
        band_mark_t head_q;

        assign head_d.reach = threshold_t'($signed(
            reach_set_q[slot].region_offset[region-1]
        )) + threshold_t'(reach_set_q[slot].bend_window);
        assign head_d.limit = head_q.reach + threshold_t'(OrderSlack - 1);

        hsl_tmr_reg #(
            .Width($bits(band_mark_t)),
            .HasReset(1'b0)
        ) u_head (
            .clk_i     (clk_i),
            .rst_ni    ('1),
            .en_i      (1'b1),
            .d_i       (head_d),
            .q_o       (head_q),
            .mismatch_o(head_mismatch[slot][region])
        );

        assign band_limits_q[slot][region].head_above = head_q.limit;
      end else begin : g_no_head
        assign band_limits_q[slot][region].head_above = threshold_t'(StoreEntriesPerRegion);
        assign head_mismatch[slot][region] = 1'b0;
      end

      if (IsTop && (region < NumRegions - 1)) begin : g_tail
        band_mark_t tail_d;
        band_mark_t tail_q;

        assign tail_d.reach = threshold_t'($signed(
            reach_set_q[slot].region_offset[region+1]
        )) - threshold_t'(reach_set_q[slot].bend_window);
        assign tail_d.limit = tail_q.reach + threshold_t'(RegionCols - OrderSlack);

        hsl_tmr_reg #(
            .Width($bits(band_mark_t)),
            .HasReset(1'b0)
        ) u_tail (
            .clk_i     (clk_i),
            .rst_ni    ('1),
            .en_i      (1'b1),
            .d_i       (tail_d),
            .q_o       (tail_q),
            .mismatch_o(tail_mismatch[slot][region])
        );

        assign band_limits_q[slot][region].tail_below = tail_q.limit;
      end else begin : g_no_tail
        assign band_limits_q[slot][region].tail_below = '0;
        assign tail_mismatch[slot][region] = 1'b0;
      end
    end
  end

  // Write sequencing
  store_ctrl_t ctrl_q;
  store_ctrl_t ctrl_d;
  logic        ctrl_mismatch;
  logic        any_store;
  logic        claim;
  logic        write_buffer;

  assign write_buffer = ctrl_q.done_count[0];
  assign claim = !ctrl_q.claimed && (any_store || stage_mark_q.done);

  always_comb begin
    ctrl_d = ctrl_q;
    if (input_mark_q.done) begin
      ctrl_d.write_slot = input_mark_q.slot + 1'b1;
    end
    if (stage_mark_q.done) begin
      ctrl_d.done_slot[ctrl_q.done_count[SlotWidth-1:0]] = stage_mark_q.slot;
      ctrl_d.done_count = ctrl_q.done_count + 1'b1;
      ctrl_d.claimed = 1'b0;
    end else if (claim) begin
      ctrl_d.claimed = 1'b1;
    end
  end

  hsl_tmr_reg #(
      .Width($bits(store_ctrl_t))
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(ctrl_mismatch)
  );

  assign done_count_o = ctrl_q.done_count;
  assign claim_o = claim;
  assign done_slot_o = ctrl_q.done_slot;

  // Regions
  logic [NumRegions-1:0] region_store;
  logic [NumRegions-1:0] region_discard;
  logic [NumRegions-1:0] region_full;
  logic [NumRegions-1:0] region_mismatch;

  for (genvar region = 0; region < NumRegions; region++) begin : g_region
    hsl_cluster_store_region #(
        .Region  (region),
        .HeadCopy(IsTop)
    ) u_region (
        .clk_i          (clk_i),
        .rst_tmr_ni     (rst_tmr_ni),
        .rst_ni         (rst_ni),
        .in_valid_i     (in_valid_q[region]),
        .in_cluster_i   (in_cluster_q[region]),
        .in_edge_i      (in_edge_q[region]),
        .keep_low_i     (keep_q[ctrl_q.write_slot].keep_low),
        .keep_high_i    (keep_q[ctrl_q.write_slot].keep_high),
        .band_limits_i  (band_limits_q[ctrl_q.write_slot][region]),
        .claim_i        (claim),
        .claimed_i      (ctrl_q.claimed),
        .readback_stop_i(input_mark_q.done || stage_mark_q.done),
        .write_buffer_i (write_buffer),
        .store_o        (region_store[region]),
        .discard_o      (region_discard[region]),
        .full_o         (region_full[region]),
        .read_req_i     (read_req_i[region]),
        .read_buffer_i  (read_buffer_i),
        .read_addr_i    (read_addr_i[region]),
        .read_valid_o   (read_valid_o[region]),
        .read_data_o    (read_data_o[region]),
        .read_single_o  (read_single_o[region]),
        .read_double_o  (read_double_o[region]),
        .copy_req_i     (copy_req_i[region]),
        .copy_index_i   (copy_index_i[region]),
        .copy_valid_o   (copy_valid_o[region]),
        .copy_data_o    (copy_data_o[region]),
        .marks_o        (marks_o[region]),
        .seu_o          (region_mismatch[region])
    );
  end

  assign any_store = |region_store;
  // Register the voter mismatch flag
  // The flag gathers the voters of every region, bound and band limit, which missed the output
  // budget after layout as a path to the port, so it leaves from a flop one cycle late.
  logic seu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= ctrl_mismatch || (|mark_mismatch) || (|region_mismatch) || (|keep_mismatch) ||
          (|head_mismatch) || (|tail_mismatch) || (|set_mismatch);
    end
  end

  assign seu_o = seu_q;

  // Count discards and full drops per crossing
  logic         [           4:0] discard_step_q;
  logic         [           4:0] full_step_q;
  logic         [CountWidth-1:0] discard_total_q;
  logic         [CountWidth-1:0] full_total_q;
  logic         [CountWidth-1:0] discard_next;
  logic         [CountWidth-1:0] full_next;
  store_stats_t                  stats_q;
  logic                          stats_valid_q;

  assign discard_next = add_saturate(discard_total_q, discard_step_q);
  assign full_next = add_saturate(full_total_q, full_step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_step_q <= '0;
      full_step_q <= '0;
      discard_total_q <= '0;
      full_total_q <= '0;
      stats_q <= '0;
      stats_valid_q <= 1'b0;
    end else begin
      discard_step_q <= count_ones(16'(region_discard));
      full_step_q <= count_ones(16'(region_full));
      stats_valid_q <= stats_mark_q.done;
      if (stats_mark_q.done) begin
        discard_total_q <= '0;
        full_total_q <= '0;
        stats_q <= '{
            slot: stats_mark_q.slot,
            clusters_discarded: discard_next,
            store_region_full: full_next
        };
      end else begin
        discard_total_q <= discard_next;
        full_total_q <= full_next;
      end
    end
  end

  assign stats_o = stats_q;
  assign stats_valid_o = stats_valid_q;

  // Sum the stored clusters of each buffer
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_total
    logic [                3:0][  StoreCountWidth:0] pair_sum_q;
    logic [                1:0][StoreCountWidth+1:0] quad_sum_q;
    logic [StoreTotalWidth-1:0]                      total_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pair_sum_q <= '0;
        quad_sum_q <= '0;
        total_q <= '0;
      end else begin
        for (int pair = 0; pair < 4; pair++) begin
          pair_sum_q[pair] <= (StoreCountWidth + 1)'(marks_o[2*pair][buffer].total) +
                              (StoreCountWidth + 1)'(marks_o[2*pair+1][buffer].total);
        end
        for (int quad = 0; quad < 2; quad++) begin
          quad_sum_q[quad] <= (StoreCountWidth + 2)'(pair_sum_q[2*quad]) +
                              (StoreCountWidth + 2)'(pair_sum_q[2*quad+1]);
        end
        total_q <= StoreTotalWidth'(quad_sum_q[0]) + StoreTotalWidth'(quad_sum_q[1]);
      end
    end

    assign stored_total_o[buffer] = total_q;
  end

  // Assertions
  `HSL_ASSERT(DoneSlotInOrder, input_mark_q.done |-> (input_mark_q.slot == ctrl_q.write_slot),
              clk_i, rst_ni)
  // A write must see its crossing's settings through the port register and the bounds
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_check_settings
    `HSL_ASSERT(SettingsSettled,
                ((|in_valid_q) && (ctrl_q.write_slot == SlotWidth'(slot))) |-> ($stable(
                    cfg_back_i[slot]
                ) && $past(
                    $stable(cfg_back_i[slot])
                ) && $past(
                    $stable(cfg_back_i[slot]), 2
                )),
                clk_i, rst_ni)
  end
  `HSL_ASSERT_KNOWN(ClusterValidKnown, cluster_valid_i, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(DoneKnown, done_i, clk_i, rst_ni)

endmodule
