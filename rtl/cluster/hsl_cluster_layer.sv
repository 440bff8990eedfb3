// Cluster layer: clusterers, boundary mergers and region outputs

module hsl_cluster_layer
  import hsl_pkg::*;
#(
    parameter int unsigned Layer = 0,
    // Crossing banks of the boundary-column rows and the merger stores. Two are enough when
    // crossing starts keep their 640-cycle spacing, and each unit asserts it.
    localparam int unsigned CrossingBanks = 2,
    localparam int unsigned RawWidth = $bits(cluster_raw_t),
    localparam int unsigned RunWidth = $bits(cluster_run_t)
) (
    input  logic                               clk_i,
    input  logic           [              2:0] rst_tmr_ni,
    input  logic                               rst_ni,
    input  logic           [BusesPerLayer-1:0] valid_i,
    input  timed_hit_t     [BusesPerLayer-1:0] hit_i,
    input  logic                               last_i,
    input  logic           [    SlotWidth-1:0] slot_i,
    input  cfg_back_t      [     NumSlots-1:0] cfg_back_i,
    output logic           [   NumRegions-1:0] cluster_valid_o,
    output cluster_t       [   NumRegions-1:0] cluster_o,
    output logic           [   NumRegions-1:0] cluster_edge_o,
    output logic                               done_o,
    output logic           [    SlotWidth-1:0] done_slot_o,
    output cluster_stats_t                     stats_o,
    output logic                               stats_valid_o,
    output logic           [              3:0] table_full_o,
    output logic           [              3:0] frag_single_o,
    output logic           [              3:0] frag_double_o,
    output logic           [              3:0] queue_single_o,
    output logic           [              3:0] queue_double_o,
    output logic           [              3:0] edge_single_o,
    output logic           [              3:0] edge_double_o,
    output logic                               seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumBoundaries = BusesPerLayer - 1;
  localparam int unsigned BodyWords = 256;
  localparam int unsigned BodyCapacity = 2 * BodyWords;
  localparam int unsigned BodyCountWidth = $clog2(BodyCapacity + 16);
  localparam int unsigned SettleCycles = 3;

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
  logic  ctrl_seu;

  hsl_tmr_reg #(
      .Width($bits(ctrl_t))
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(ctrl_seu)
  );

  logic [NumSlots-1:0][TimeWidth-1:0] windows;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_window
    assign windows[slot] = cfg_back_i[slot].toa_window;
  end

  // Clusterers
  logic [BusesPerLayer-1:0]                emit_ready;
  logic [BusesPerLayer-1:0]                emit_valid;
  logic [BusesPerLayer-1:0][ RawWidth-1:0] emit_record;
  logic [BusesPerLayer-1:0]                emit_wide;
  logic [BusesPerLayer-1:0][SlotWidth-1:0] emit_tag;
  logic [BusesPerLayer-1:0][ RowWidth-1:0] emit_frag;
  logic [BusesPerLayer-1:0][ RowWidth-1:0] emit_last_frag;
  logic [BusesPerLayer-1:0]                bus_done;
  logic [BusesPerLayer-1:0][SlotWidth-1:0] bus_done_tag;
  logic [BusesPerLayer-1:0]                overflow;
  logic [BusesPerLayer-1:0][SlotWidth-1:0] overflow_tag;
  logic [BusesPerLayer-1:0]                run_valid;
  logic [BusesPerLayer-1:0][ RunWidth-1:0] run;
  logic [BusesPerLayer-1:0][SlotWidth-1:0] run_tag;
  logic [BusesPerLayer-1:0]                run_ready;
  logic [BusesPerLayer-1:0]                last_run_valid;
  logic [BusesPerLayer-1:0][ RunWidth-1:0] last_run;
  logic [BusesPerLayer-1:0][SlotWidth-1:0] last_run_tag;
  logic [BusesPerLayer-1:0]                last_run_ready;
  logic [BusesPerLayer-1:0]                bus_seu;
  logic [BusesPerLayer-1:0][          1:0] edge_single;
  logic [BusesPerLayer-1:0][          1:0] edge_double;
  logic [BusesPerLayer-1:0][1:0][SlotWidth-1:0] edge_double_tag;

  for (genvar bus = 0; bus < BusesPerLayer; bus++) begin : g_bus
    hsl_clusterer #(
        .Bus     (bus),
        .NumBanks(CrossingBanks)
    ) u_clusterer (
        .clk_i           (clk_i),
        .rst_tmr_ni      (rst_tmr_ni),
        .rst_ni          (rst_ni),
        .valid_i         (valid_i[bus]),
        .hit_i           (hit_i[bus]),
        .last_i          (last_i),
        .toa_window_i    (windows[ctrl_q.in_tag]),
        .emit_ready_i    (emit_ready[bus]),
        .emit_valid_o    (emit_valid[bus]),
        .emit_o          (emit_record[bus]),
        .emit_wide_o     (emit_wide[bus]),
        .emit_tag_o      (emit_tag[bus]),
        .emit_frag_o     (emit_frag[bus]),
        .emit_last_frag_o(emit_last_frag[bus]),
        .done_o          (bus_done[bus]),
        .done_tag_o      (bus_done_tag[bus]),
        .overflow_o      (overflow[bus]),
        .overflow_tag_o  (overflow_tag[bus]),
        .run_valid_o     (run_valid[bus]),
        .run_o           (run[bus]),
        .run_tag_o       (run_tag[bus]),
        .run_ready_i     (run_ready[bus]),
        .last_run_valid_o(last_run_valid[bus]),
        .last_run_o      (last_run[bus]),
        .last_run_tag_o  (last_run_tag[bus]),
        .last_run_ready_i(last_run_ready[bus]),
        .edge_single_o   (edge_single[bus]),
        .edge_double_o   (edge_double[bus]),
        .edge_double_tag_o(edge_double_tag[bus]),
        .seu_o           (bus_seu[bus])
    );
  end

  cluster_raw_t [BusesPerLayer-1:0] emit_raw;

  for (genvar bus = 0; bus < BusesPerLayer; bus++) begin : g_raw
    assign emit_raw[bus] = cluster_raw_t'(emit_record[bus]);
  end

  // Route each emitted cluster to its region queue or to a boundary merger
  logic [BusesPerLayer-1:0] to_body;
  logic [BusesPerLayer-1:0] to_left_store;
  logic [BusesPerLayer-1:0] to_right_store;
  logic [BusesPerLayer-1:0] body_edge;

  always_comb begin
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      logic frag_first;
      logic frag_last;
      frag_first = emit_raw[bus].in_first && !emit_raw[bus].overflow;
      frag_last = emit_raw[bus].in_last && !emit_raw[bus].overflow;
      to_right_store[bus] = emit_valid[bus] && frag_first && bus != 0;
      to_left_store[bus] = emit_valid[bus] && frag_last && bus != BusesPerLayer - 1;
      to_body[bus] = emit_valid[bus] && !to_right_store[bus] && !(frag_last && !frag_first);
      body_edge[bus] = frag_first && bus == 0;
    end
  end

  // Body clusters: sums and differences, then the record
  typedef struct packed {
    logic                    valid;
    logic                    done;
    logic [SlotWidth-1:0]    done_tag;
    logic                    edge_flag;
    logic [SlotWidth-1:0]    tag;
    logic [ColHalfWidth-1:0] col_half;
    logic [RowHalfWidth-1:0] row_half;
    logic [ColWidth-1:0]     col_span;
    logic [RowWidth-1:0]     row_span;
    logic [TimeWidth-1:0]    time_min;
    logic [TotSumWidth-1:0]  tot_sum;
    logic                    overflow;
  } finish_t;

  // Body queue entry: the cluster record without its fragment flags, which are zero here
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

  localparam int unsigned BodyWidth = $bits(body_entry_t);

  finish_t     [BusesPerLayer-1:0]                     body_stage_q;
  logic        [BusesPerLayer-1:0]                     body_push_q;
  logic        [BusesPerLayer-1:0][     BodyWidth-1:0] body_word_q;
  logic        [BusesPerLayer-1:0][     SlotWidth-1:0] body_tag_q;
  logic        [BusesPerLayer-1:0]                     body_done_q;
  logic        [BusesPerLayer-1:0][     SlotWidth-1:0] body_done_tag_q;
  body_entry_t [BusesPerLayer-1:0]                     body_head;
  logic        [BusesPerLayer-1:0]                     body_head_valid;
  logic        [BusesPerLayer-1:0]                     body_head_double;
  logic        [BusesPerLayer-1:0]                     body_waiting;
  logic        [BusesPerLayer-1:0]                     body_slot_empty;
  logic        [BusesPerLayer-1:0]                     body_pop;
  logic        [BusesPerLayer-1:0][BodyCountWidth-1:0] body_count;
  logic        [BusesPerLayer-1:0]                     body_single;
  logic        [BusesPerLayer-1:0]                     body_double;
  logic        [BusesPerLayer-1:0]                     body_seu;

  for (genvar bus = 0; bus < BusesPerLayer; bus++) begin : g_body
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        body_stage_q[bus] <= '0;
        body_push_q[bus] <= 1'b0;
        body_word_q[bus] <= '0;
        body_tag_q[bus] <= '0;
        body_done_q[bus] <= 1'b0;
        body_done_tag_q[bus] <= '0;
      end else begin
        body_entry_t finished;
        body_stage_q[bus].valid <= to_body[bus];
        body_stage_q[bus].done <= bus_done[bus];
        body_stage_q[bus].done_tag <= bus_done_tag[bus];
        body_stage_q[bus].edge_flag <= body_edge[bus];
        body_stage_q[bus].tag <= emit_tag[bus];
        body_stage_q[bus].col_half <= ColHalfWidth'(emit_raw[bus].col_min) + ColHalfWidth'(emit_raw[bus].col_max);
        body_stage_q[bus].row_half <= RowHalfWidth'(emit_raw[bus].row_min) + RowHalfWidth'(emit_raw[bus].row_max);
        body_stage_q[bus].col_span <= emit_raw[bus].col_max - emit_raw[bus].col_min;
        body_stage_q[bus].row_span <= emit_raw[bus].row_max - emit_raw[bus].row_min;
        body_stage_q[bus].time_min <= emit_raw[bus].time_min;
        body_stage_q[bus].tot_sum <= emit_raw[bus].tot_sum;
        body_stage_q[bus].overflow <= emit_raw[bus].overflow;

        finished = '0;
        finished.col_half = body_stage_q[bus].col_half;
        finished.row_half = body_stage_q[bus].row_half;
        finished.width_class = (body_stage_q[bus].col_span > ColWidth'(3)) ? 2'd3 :
                               body_stage_q[bus].col_span[1:0];
        finished.time_min = body_stage_q[bus].time_min;
        finished.tot_sum = body_stage_q[bus].tot_sum;
        finished.wide = (body_stage_q[bus].col_span > ColWidth'(3)) ||
                        (body_stage_q[bus].row_span > RowWidth'(3));
        finished.overflow = body_stage_q[bus].overflow;
        finished.edge_flag = body_stage_q[bus].edge_flag;
        body_push_q[bus] <= body_stage_q[bus].valid;
        body_word_q[bus] <= finished;
        body_tag_q[bus] <= body_stage_q[bus].tag;
        body_done_q[bus] <= body_stage_q[bus].done;
        body_done_tag_q[bus] <= body_stage_q[bus].done_tag;
      end
    end

    hsl_cluster_body_queue #(
        .Width(BodyWidth),
        .Words(BodyWords)
    ) u_body_fifo (
        .clk_i        (clk_i),
        .rst_tmr_ni   (rst_tmr_ni),
        .rst_ni       (rst_ni),
        .push_i       (body_push_q[bus]),
        .push_slot_i  (body_tag_q[bus]),
        .data_i       (body_word_q[bus]),
        .out_slot_i   (ctrl_q.out_tag),
        .head_valid_o (body_head_valid[bus]),
        .head_o       (body_head[bus]),
        .head_double_o(body_head_double[bus]),
        .pop_i        (body_pop[bus]),
        .waiting_o    (body_waiting[bus]),
        .slot_empty_o (body_slot_empty[bus]),
        .count_o      (body_count[bus]),
        .single_o     (body_single[bus]),
        .double_o     (body_double[bus]),
        .seu_o        (body_seu[bus])
    );

    // Stop selecting before the queue can overflow with the stages in flight
    assign emit_ready[bus] = (32'(body_count[bus]) < BodyCapacity - 7);
  end

  // Boundary mergers; merger b sits between bus b - 1 and bus b
  logic     [NumBoundaries:1]                               out_valid;
  cluster_t [NumBoundaries:1]                               out_cluster;
  logic     [NumBoundaries:1]                               out_upper;
  logic     [NumBoundaries:1][SlotWidth-1:0]                out_tag;
  logic     [NumBoundaries:1]                               out_pop;
  logic     [NumBoundaries:1]                               merged;
  logic     [NumBoundaries:1][SlotWidth-1:0]                merged_tag;
  logic     [NumBoundaries:1]                               merge_done;
  logic     [NumBoundaries:1][SlotWidth-1:0]                merge_done_tag;
  logic     [NumBoundaries:1]                               merge_seu;
  logic     [NumBoundaries:1][          1:0]                frag_single;
  logic     [NumBoundaries:1][          1:0]                frag_double;
  logic     [NumBoundaries:1][          1:0][SlotWidth-1:0] frag_double_tag;

  assign run_ready[0] = 1'b0;
  assign last_run_ready[BusesPerLayer-1] = 1'b0;

  for (genvar boundary = 1; boundary <= NumBoundaries; boundary++) begin : g_merger

    hsl_boundary_merger #(
        .Boundary(boundary),
        .NumBanks(CrossingBanks)
    ) u_merger (
        .clk_i             (clk_i),
        .rst_tmr_ni        (rst_tmr_ni),
        .rst_ni            (rst_ni),
        .toa_window_i      (windows),
        .left_valid_i      (to_left_store[boundary-1]),
        .left_record_i     (emit_record[boundary-1]),
        .left_wide_i       (emit_wide[boundary-1]),
        .left_silent_i     (emit_raw[boundary-1].in_first),
        .left_tag_i        (emit_tag[boundary-1]),
        .left_frag_i       (emit_last_frag[boundary-1]),
        .left_run_valid_i  (last_run_valid[boundary-1]),
        .left_run_i        (last_run[boundary-1]),
        .left_run_tag_i    (last_run_tag[boundary-1]),
        .left_run_ready_o  (last_run_ready[boundary-1]),
        .right_valid_i     (to_right_store[boundary]),
        .right_record_i    (emit_record[boundary]),
        .right_wide_i      (emit_wide[boundary]),
        .right_tag_i       (emit_tag[boundary]),
        .right_frag_i      (emit_frag[boundary]),
        .run_valid_i       (run_valid[boundary]),
        .run_i             (run[boundary]),
        .run_tag_i         (run_tag[boundary]),
        .run_ready_o       (run_ready[boundary]),
        .out_valid_o       (out_valid[boundary]),
        .out_cluster_o     (out_cluster[boundary]),
        .out_upper_o       (out_upper[boundary]),
        .out_tag_o         (out_tag[boundary]),
        .out_pop_i         (out_pop[boundary]),
        .merged_o          (merged[boundary]),
        .merged_tag_o      (merged_tag[boundary]),
        .done_o            (merge_done[boundary]),
        .done_tag_o        (merge_done_tag[boundary]),
        .store_single_o    (frag_single[boundary]),
        .store_double_o    (frag_double[boundary]),
        .store_double_tag_o(frag_double_tag[boundary]),
        .seu_o             (merge_seu[boundary])
    );
  end

  // Region outputs: the crossing in front leaves first, body queue before merger queues. A merger
  // output also waits while a body cluster of the crossing is still on its way from the SRAM to the
  // queue head, so that no merger output overtakes an older body cluster.
  logic [BusesPerLayer-1:0] body_ready;
  logic [  NumBoundaries:1] merger_ready;
  logic                     settling;

  assign settling = (ctrl_q.settle != '0);

  always_comb begin
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      body_ready[bus] = body_head_valid[bus] && !settling;
    end
    for (int boundary = 1; boundary <= NumBoundaries; boundary++) begin
      merger_ready[boundary] = out_valid[boundary] && !settling &&
                               out_tag[boundary] == ctrl_q.out_tag;
    end
  end

  logic     [NumRegions-1:0] region_valid;
  cluster_t [NumRegions-1:0] region_cluster;
  logic     [NumRegions-1:0] region_edge;

  always_comb begin
    body_pop = '0;
    out_pop = '0;
    region_valid = '0;
    region_cluster = '0;
    region_edge = '0;
    for (int region = 0; region < NumRegions; region++) begin
      if (body_ready[region]) begin
        body_pop[region] = 1'b1;
        region_valid[region] = !body_head_double[region];
        region_cluster[region].col_half = body_head[region].col_half;
        region_cluster[region].row_half = body_head[region].row_half;
        region_cluster[region].width_class = body_head[region].width_class;
        region_cluster[region].time_min = body_head[region].time_min;
        region_cluster[region].tot_sum = body_head[region].tot_sum;
        region_cluster[region].wide = body_head[region].wide;
        region_cluster[region].overflow = body_head[region].overflow;
        region_edge[region] = body_head[region].edge_flag;
      end else if (body_waiting[region]) begin
        region_valid[region] = 1'b0;
      end else if (region >= 1 && merger_ready[region] && out_upper[region]) begin
        out_pop[region] = 1'b1;
        region_valid[region] = 1'b1;
        region_cluster[region] = out_cluster[region];
        region_edge[region] = 1'b1;
      end else if (region < NumBoundaries && merger_ready[region+1] && !out_upper[region+1]) begin
        out_pop[region+1] = 1'b1;
        region_valid[region] = 1'b1;
        region_cluster[region] = out_cluster[region+1];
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
      if (!body_slot_empty[bus] || (body_push_q[bus] && body_tag_q[bus] == ctrl_q.out_tag) ||
          (body_stage_q[bus].valid && body_stage_q[bus].tag == ctrl_q.out_tag)) begin
        queues_clear = 1'b0;
      end
    end
    for (int boundary = 1; boundary <= NumBoundaries; boundary++) begin
      if (out_valid[boundary] && out_tag[boundary] == ctrl_q.out_tag) queues_clear = 1'b0;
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
      if (body_done_q[bus]) ctrl_d.bus_done[bus][body_done_tag_q[bus]] = 1'b1;
    end
    for (int boundary = 1; boundary <= NumBoundaries; boundary++) begin
      if (merge_done[boundary]) ctrl_d.merge_done[boundary-1][merge_done_tag[boundary]] = 1'b1;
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
          merged_match_q[slot][boundary] <= merged[boundary] &&
                                            merged_tag[boundary] == SlotWidth'(slot);
        end
        for (int bus = 0; bus < BusesPerLayer; bus++) begin
          full_match_q[slot][bus] <= overflow[bus] && overflow_tag[bus] == SlotWidth'(slot);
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
              if (edge_double[bus][side] && edge_double_tag[bus][side] == SlotWidth'(slot)) begin
                edge_lost_now = 1'b1;
              end
            end
          end
          edge_lost_q[slot] <= edge_lost_q[slot] || edge_lost_now;
          for (int boundary = 1; boundary <= NumBoundaries; boundary++) begin
            for (int side = 0; side < 2; side++) begin
              if (frag_double[boundary][side] &&
                  frag_double_tag[boundary][side] == SlotWidth'(slot)) begin
                lost_now = 1'b1;
              end
            end
          end
          merged_q[slot] <= add_sat(merged_q[slot], merged_step_q[slot]);
          table_full_q[slot] <= add_sat(table_full_q[slot], full_step_q[slot]);
          frag_lost_q[slot] <= frag_lost_q[slot] || lost_now;
          if (SlotWidth'(slot) == ctrl_q.out_tag && (body_pop & body_head_double) != '0) begin
            queue_lost_q[slot] <= 1'b1;
          end
        end
      end
      table_full_o <= count_flags(overflow);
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
        single_sum = single_sum + 4'(frag_single[boundary][0]) + 4'(frag_single[boundary][1]);
        double_sum = double_sum + 4'(frag_double[boundary][0]) + 4'(frag_double[boundary][1]);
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
      queue_single_o <= count_flags(body_single);
      queue_double_o <= count_flags(body_double);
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
        single_sum = single_sum + 4'(edge_single[bus][0]) + 4'(edge_single[bus][1]);
        double_sum = double_sum + 4'(edge_double[bus][0]) + 4'(edge_double[bus][1]);
      end
      edge_single_o <= single_sum;
      edge_double_o <= double_sum;
    end
  end

  assign seu_o = ctrl_seu || (|bus_seu) || (|merge_seu) || (|body_seu);

  // Sensor-edge buses leave some routes and fields unused
  logic unused;
  assign unused = ^{emit_frag[0], emit_last_frag[BusesPerLayer-1], run_valid[0], run[0], run_tag[0],
                    last_run_valid[BusesPerLayer-1], last_run[BusesPerLayer-1],
                    last_run_tag[BusesPerLayer-1], to_left_store[BusesPerLayer-1], emit_raw};

  `HSL_ASSERT_INIT(LayerInRange, Layer < NumLayers)
  `HSL_ASSERT_INIT(BanksInRange, CrossingBanks == 2 || CrossingBanks == NumSlots)
  `HSL_ASSERT_NEVER(SlotOutOfOrder, last_i && slot_i != ctrl_q.in_tag, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputsKnown, {cluster_valid_o, done_o, stats_valid_o}, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(
      CountsInFlightAtReport,
      report && (merged_match_q[ctrl_q.out_tag] != '0 || merged_step_q[ctrl_q.out_tag] != '0 || full_match_q[ctrl_q.out_tag] != '0 || full_step_q[ctrl_q.out_tag] != '0 || leaving_q != '0),
      clk_i, rst_ni)

endmodule
