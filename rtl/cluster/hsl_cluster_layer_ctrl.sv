// Cluster layer control: region outputs, crossing completion and counts

module hsl_cluster_layer_ctrl
  import hsl_pkg::*;
#(
    parameter  int unsigned BodyWidth     = ColHalfWidth + RowHalfWidth + WidthClassWidth + TimeWidth + TotSumWidth + 3,
    localparam int unsigned NumBoundaries = BusesPerLayer - 1
) (
    input  logic                                                             clk_i,
    input  logic           [              2:0]                               rst_tmr_ni,
    input  logic                                                             rst_ni,
    input  logic                                                             last_i,
    input  logic           [    SlotWidth-1:0]                               slot_i,
    // Body queues and their staging registers
    input  logic           [BusesPerLayer-1:0][BodyWidth-1:0]                body_head_i,
    input  logic           [BusesPerLayer-1:0]                               body_head_double_i,
    input  logic           [BusesPerLayer-1:0]                               body_pop_i,
    input  logic           [BusesPerLayer-1:0]                               body_slot_empty_i,
    input  logic           [BusesPerLayer-1:0]                               stage_valid_i,
    input  logic           [BusesPerLayer-1:0][SlotWidth-1:0]                stage_tag_i,
    input  logic           [BusesPerLayer-1:0]                               push_i,
    input  logic           [BusesPerLayer-1:0][SlotWidth-1:0]                push_tag_i,
    input  logic           [BusesPerLayer-1:0]                               bus_done_i,
    input  logic           [BusesPerLayer-1:0][SlotWidth-1:0]                bus_done_tag_i,
    input  logic           [BusesPerLayer-1:0]                               body_single_i,
    input  logic           [BusesPerLayer-1:0]                               body_double_i,
    // Clusterers
    input  logic           [BusesPerLayer-1:0]                               overflow_i,
    input  logic           [BusesPerLayer-1:0][SlotWidth-1:0]                overflow_tag_i,
    input  logic           [BusesPerLayer-1:0][          1:0]                edge_single_i,
    input  logic           [BusesPerLayer-1:0][          1:0]                edge_double_i,
    input  logic           [BusesPerLayer-1:0][          1:0][SlotWidth-1:0] edge_double_tag_i,
    // Boundary mergers
    input  logic           [  NumBoundaries:1]                               out_valid_i,
    input  cluster_t       [  NumBoundaries:1]                               out_cluster_i,
    input  logic           [  NumBoundaries:1]                               out_upper_i,
    input  logic           [  NumBoundaries:1][SlotWidth-1:0]                out_tag_i,
    input  logic           [  NumBoundaries:1]                               out_pop_i,
    input  logic           [  NumBoundaries:1]                               merged_i,
    input  logic           [  NumBoundaries:1][SlotWidth-1:0]                merged_tag_i,
    input  logic           [  NumBoundaries:1]                               merge_done_i,
    input  logic           [  NumBoundaries:1][SlotWidth-1:0]                merge_done_tag_i,
    input  logic           [  NumBoundaries:1][          1:0]                frag_single_i,
    input  logic           [  NumBoundaries:1][          1:0]                frag_double_i,
    input  logic           [  NumBoundaries:1][          1:0][SlotWidth-1:0] frag_double_tag_i,
    // Crossing state
    output logic           [    SlotWidth-1:0]                               in_tag_o,
    output logic           [    SlotWidth-1:0]                               out_tag_o,
    output logic                                                             settling_o,
    // Layer outputs
    output logic           [   NumRegions-1:0]                               cluster_valid_o,
    output cluster_t       [   NumRegions-1:0]                               cluster_o,
    output logic           [   NumRegions-1:0]                               cluster_edge_o,
    output logic                                                             done_o,
    output logic           [    SlotWidth-1:0]                               done_slot_o,
    output cluster_stats_t                                                   stats_o,
    output logic                                                             stats_valid_o,
    output logic           [              3:0]                               table_full_o,
    output logic           [              3:0]                               frag_single_o,
    output logic           [              3:0]                               frag_double_o,
    output logic           [              3:0]                               queue_single_o,
    output logic           [              3:0]                               queue_double_o,
    output logic           [              3:0]                               edge_single_o,
    output logic           [              3:0]                               edge_double_o,
    output logic                                                             seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned SettleCycles = 3;

  // Body queue entry, as the body stage writes it
  typedef struct packed {
    logic [ColHalfWidth-1:0]    col_half;
    logic [RowHalfWidth-1:0]    row_half;
    logic [WidthClassWidth-1:0] width_class;
    logic [TimeWidth-1:0]       time_min;
    logic [TotSumWidth-1:0]     tot_sum;
    logic                       wide;
    logic                       overflow;
    logic                       edge_flag;
  } body_entry_t;

  // Control state, triplicated
  typedef struct packed {
    logic [SlotWidth-1:0]                   in_tag;
    logic [SlotWidth-1:0]                   out_tag;
    logic [BusesPerLayer-1:0][NumSlots-1:0] bus_done;
    logic [NumBoundaries-1:0][NumSlots-1:0] merge_done;
    logic [1:0]                             settle;
  } ctrl_t;

  ctrl_t ctrl_q;
  ctrl_t ctrl_d;

  hsl_tmr_reg #(
      .Width($bits(ctrl_t))
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(seu_o)
  );

  logic settling;

  assign settling   = (ctrl_q.settle != '0);
  assign in_tag_o   = ctrl_q.in_tag;
  assign out_tag_o  = ctrl_q.out_tag;
  assign settling_o = settling;

  // Region outputs, selected by the pops of this cycle
  body_entry_t [BusesPerLayer-1:0] body_head;
  logic        [   NumRegions-1:0] region_valid;
  cluster_t    [   NumRegions-1:0] region_cluster;
  logic        [   NumRegions-1:0] region_edge;

  always_comb begin
    region_valid = '0;
    region_cluster = '0;
    region_edge = '0;
    for (int region = 0; region < NumRegions; region++) begin
      body_head[region] = body_entry_t'(body_head_i[region]);
      if (body_pop_i[region]) begin
        region_valid[region] = !body_head_double_i[region];
        region_cluster[region].col_half = body_head[region].col_half;
        region_cluster[region].row_half = body_head[region].row_half;
        region_cluster[region].width_class = body_head[region].width_class;
        region_cluster[region].time_min = body_head[region].time_min;
        region_cluster[region].tot_sum = body_head[region].tot_sum;
        region_cluster[region].wide = body_head[region].wide;
        region_cluster[region].overflow = body_head[region].overflow;
        region_edge[region] = body_head[region].edge_flag;
      end else if (region >= 1 && out_pop_i[region] && out_upper_i[region]) begin
        region_valid[region] = 1'b1;
        region_cluster[region] = out_cluster_i[region];
        region_edge[region] = 1'b1;
      end else if (region < NumBoundaries && out_pop_i[region+1] && !out_upper_i[region+1]) begin
        region_valid[region] = 1'b1;
        region_cluster[region] = out_cluster_i[region+1];
        region_edge[region] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cluster_valid_o <= '0;
      cluster_o <= '0;
      cluster_edge_o <= '0;
    end else begin
      cluster_valid_o <= region_valid;
      cluster_o <= region_cluster;
      cluster_edge_o <= region_edge;
    end
  end

  // Crossing completion
  logic all_done;
  logic queues_clear;
  logic crossing_complete;

  always_comb begin
    queues_clear = 1'b1;
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      // Clusters of later crossings may stream in meanwhile, so only those of the crossing in
      // front hold it
      if (!body_slot_empty_i[bus] || (push_i[bus] && push_tag_i[bus] == ctrl_q.out_tag) ||
          (stage_valid_i[bus] && stage_tag_i[bus] == ctrl_q.out_tag)) begin
        queues_clear = 1'b0;
      end
    end
    for (int boundary = 1; boundary <= NumBoundaries; boundary++) begin
      if (out_valid_i[boundary] && out_tag_i[boundary] == ctrl_q.out_tag) queues_clear = 1'b0;
    end
    all_done = 1'b1;
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      if (!ctrl_q.bus_done[bus][ctrl_q.out_tag]) all_done = 1'b0;
    end
    for (int boundary = 0; boundary < NumBoundaries; boundary++) begin
      if (!ctrl_q.merge_done[boundary][ctrl_q.out_tag]) all_done = 1'b0;
    end
  end

  assign crossing_complete = all_done && queues_clear && !settling;

  always_comb begin
    ctrl_d = ctrl_q;
    if (last_i) ctrl_d.in_tag = ctrl_q.in_tag + 1'b1;
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      if (bus_done_i[bus]) ctrl_d.bus_done[bus][bus_done_tag_i[bus]] = 1'b1;
    end
    for (int boundary = 1; boundary <= NumBoundaries; boundary++) begin
      if (merge_done_i[boundary]) ctrl_d.merge_done[boundary-1][merge_done_tag_i[boundary]] = 1'b1;
    end
    if (crossing_complete) begin
      ctrl_d.settle = 2'(SettleCycles);
    end else if (settling) begin
      ctrl_d.settle = ctrl_q.settle - 1'b1;
      if (ctrl_q.settle == 2'd1) begin
        for (int bus = 0; bus < BusesPerLayer; bus++) ctrl_d.bus_done[bus][ctrl_q.out_tag] = 1'b0;
        for (int boundary = 0; boundary < NumBoundaries; boundary++) begin
          ctrl_d.merge_done[boundary][ctrl_q.out_tag] = 1'b0;
        end
        ctrl_d.out_tag = ctrl_q.out_tag + 1'b1;
      end
    end
  end

  // Per-crossing counts. Each event source is first matched to its slot in a register, then the
  // flags of a cycle are counted, and the count is added to the crossing total in the next cycle.
  localparam int unsigned FlagCountWidth = $clog2(BusesPerLayer + 1);

  typedef logic [FlagCountWidth-1:0] flag_count_t;

  logic        [BusesPerLayer-1:0]                    leaving_flags;
  logic        [BusesPerLayer-1:0]                    leaving_wide_flags;
  flag_count_t                                        leaving_q;
  flag_count_t                                        leaving_wide_q;
  logic        [   CountWidth-1:0]                    clusters_q;
  logic        [   CountWidth-1:0]                    wide_q;
  logic        [     NumSlots-1:0][BusesPerLayer-1:0] merged_match_q;
  logic        [     NumSlots-1:0][BusesPerLayer-1:0] full_match_q;
  flag_count_t [     NumSlots-1:0]                    merged_step_q;
  flag_count_t [     NumSlots-1:0]                    full_step_q;
  logic        [     NumSlots-1:0][   CountWidth-1:0] merged_q;
  logic        [     NumSlots-1:0][   CountWidth-1:0] table_full_q;
  logic        [     NumSlots-1:0]                    frag_lost_q;
  logic        [     NumSlots-1:0]                    queue_lost_q;
  logic        [     NumSlots-1:0]                    edge_lost_q;
  logic                                               report;

  assign report = settling && ctrl_q.settle == 2'd1;

  always_comb begin
    for (int region = 0; region < NumRegions; region++) begin
      leaving_flags[region] = cluster_valid_o[region];
      leaving_wide_flags[region] = cluster_valid_o[region] && cluster_o[region].wide;
    end
  end

  // Count the flags of one cycle in a tree of pairs
  function automatic flag_count_t count_flags(input logic [BusesPerLayer-1:0] flags);
    flag_count_t [BusesPerLayer-1:0] count;
    for (int index = 0; index < BusesPerLayer; index++) begin
      count[index] = flag_count_t'(flags[index]);
    end
    for (int width = BusesPerLayer / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        count[index] = count[2*index] + count[2*index+1];
      end
    end
    return count[0];
  endfunction

  function automatic logic [CountWidth-1:0] add_sat(input logic [CountWidth-1:0] value,
                                                    input flag_count_t step);
    logic [CountWidth:0] total;
    total = {1'b0, value} + (CountWidth + 1)'(step);
    return total[CountWidth] ? '1 : total[CountWidth-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaving_q <= '0;
      leaving_wide_q <= '0;
      clusters_q <= '0;
      wide_q <= '0;
      merged_match_q <= '0;
      full_match_q <= '0;
      merged_step_q <= '0;
      full_step_q <= '0;
      merged_q <= '0;
      table_full_q <= '0;
      table_full_o <= '0;
      frag_lost_q <= '0;
      queue_lost_q <= '0;
      edge_lost_q <= '0;
    end else begin
      leaving_q <= count_flags(leaving_flags);
      leaving_wide_q <= count_flags(leaving_wide_flags);
      for (int slot = 0; slot < NumSlots; slot++) begin
        // Match each event to its slot
        merged_match_q[slot] <= '0;
        for (int boundary = 1; boundary <= NumBoundaries; boundary++) begin
          merged_match_q[slot][boundary] <= merged_i[boundary] &&
                                            merged_tag_i[boundary] == SlotWidth'(slot);
        end
        for (int bus = 0; bus < BusesPerLayer; bus++) begin
          full_match_q[slot][bus] <= overflow_i[bus] && overflow_tag_i[bus] == SlotWidth'(slot);
        end

        // Count the matched events
        merged_step_q[slot] <= count_flags(merged_match_q[slot]);
        full_step_q[slot]   <= count_flags(full_match_q[slot]);

        // Add the count to the crossing total
        if (report && SlotWidth'(slot) == ctrl_q.out_tag) begin
          merged_q[slot] <= '0;
          table_full_q[slot] <= '0;
          frag_lost_q[slot] <= 1'b0;
          queue_lost_q[slot] <= 1'b0;
          edge_lost_q[slot] <= 1'b0;
        end else begin
          logic lost_now;
          logic edge_lost_now;
          lost_now = 1'b0;
          edge_lost_now = 1'b0;
          for (int bus = 0; bus < BusesPerLayer; bus++) begin
            for (int side = 0; side < 2; side++) begin
              if (edge_double_i[bus][side] && edge_double_tag_i[bus][side] == SlotWidth'(slot)) begin
                edge_lost_now = 1'b1;
              end
            end
          end
          edge_lost_q[slot] <= edge_lost_q[slot] || edge_lost_now;
          for (int boundary = 1; boundary <= NumBoundaries; boundary++) begin
            for (int side = 0; side < 2; side++) begin
              if (frag_double_i[boundary][side] &&
                  frag_double_tag_i[boundary][side] == SlotWidth'(slot)) begin
                lost_now = 1'b1;
              end
            end
          end
          merged_q[slot] <= add_sat(merged_q[slot], merged_step_q[slot]);
          table_full_q[slot] <= add_sat(table_full_q[slot], full_step_q[slot]);
          frag_lost_q[slot] <= frag_lost_q[slot] || lost_now;
          if (SlotWidth'(slot) == ctrl_q.out_tag && (body_pop_i & body_head_double_i) != '0) begin
            queue_lost_q[slot] <= 1'b1;
          end
        end
      end
      table_full_o <= count_flags(overflow_i);
      if (report) begin
        clusters_q <= '0;
        wide_q <= '0;
      end else begin
        clusters_q <= add_sat(clusters_q, leaving_q);
        wide_q <= add_sat(wide_q, leaving_wide_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      done_slot_o <= '0;
      stats_valid_o <= 1'b0;
      stats_o <= '0;
    end else begin
      done_o <= report;
      done_slot_o <= ctrl_q.out_tag;
      stats_valid_o <= report;
      stats_o.slot <= ctrl_q.out_tag;
      stats_o.clusters <= clusters_q;
      stats_o.fragments_merged <= merged_q[ctrl_q.out_tag];
      stats_o.wide_clusters <= wide_q;
      stats_o.table_full_clusters <= table_full_q[ctrl_q.out_tag];
      stats_o.fragment_double <= frag_lost_q[ctrl_q.out_tag];
      stats_o.queue_double <= queue_lost_q[ctrl_q.out_tag];
      stats_o.edge_double <= edge_lost_q[ctrl_q.out_tag];
    end
  end

  // Fragment store errors of every merger, summed for the counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frag_single_o <= '0;
      frag_double_o <= '0;
    end else begin
      logic [3:0] single_sum;
      logic [3:0] double_sum;
      single_sum = '0;
      double_sum = '0;
      for (int boundary = 1; boundary <= NumBoundaries; boundary++) begin
        single_sum = single_sum + 4'(frag_single_i[boundary][0]) + 4'(frag_single_i[boundary][1]);
        double_sum = double_sum + 4'(frag_double_i[boundary][0]) + 4'(frag_double_i[boundary][1]);
      end
      frag_single_o <= single_sum;
      frag_double_o <= double_sum;
    end
  end

  // Body queue words read with errors, summed for the counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_single_o <= '0;
      queue_double_o <= '0;
    end else begin
      queue_single_o <= count_flags(body_single_i);
      queue_double_o <= count_flags(body_double_i);
    end
  end

  // Edge-column store words read with errors, summed for the counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_single_o <= '0;
      edge_double_o <= '0;
    end else begin
      logic [3:0] single_sum;
      logic [3:0] double_sum;
      single_sum = '0;
      double_sum = '0;
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        single_sum = single_sum + 4'(edge_single_i[bus][0]) + 4'(edge_single_i[bus][1]);
        double_sum = double_sum + 4'(edge_double_i[bus][0]) + 4'(edge_double_i[bus][1]);
      end
      edge_single_o <= single_sum;
      edge_double_o <= double_sum;
    end
  end

  `HSL_ASSERT_INIT(WordWidth, BodyWidth == $bits(body_entry_t))
  `HSL_ASSERT_NEVER(SlotOutOfOrder, last_i && slot_i != ctrl_q.in_tag, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(PopWhileSettling, settling && (body_pop_i != '0 || out_pop_i != '0), clk_i,
                    rst_ni)
  `HSL_ASSERT_KNOWN(OutputsKnown, {cluster_valid_o, done_o, stats_valid_o}, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(
      CountsInFlightAtReport,
      report && (merged_match_q[ctrl_q.out_tag] != '0 || merged_step_q[ctrl_q.out_tag] != '0 || full_match_q[ctrl_q.out_tag] != '0 || full_step_q[ctrl_q.out_tag] != '0 || leaving_q != '0),
      clk_i, rst_ni)

endmodule
