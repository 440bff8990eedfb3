// Cluster layer: clusterers, boundary mergers and region outputs

module hsl_cluster_layer
  import hsl_pkg::*;
#(
    parameter int unsigned Layer = 0,
    // Crossing banks of the boundary-column rows and the merger stores, one per crossing slot. A real
    // start just after the guard of an inserted one can write its boundary rows 642 cycles after the
    // start of the crossing two slots earlier, while that crossing is still walked.
    localparam int unsigned CrossingBanks = NumSlots,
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

  // Body queue entry, as the body stage writes it and the control reads it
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

  logic [SlotWidth-1:0]                in_tag;
  logic [SlotWidth-1:0]                front_tag;
  logic                                settling;
  logic                                ctrl_seu;

  logic [ NumSlots-1:0][TimeWidth-1:0] windows;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_window
    assign windows[slot] = cfg_back_i[slot].toa_window;
  end

  // Clusterers
  logic [BusesPerLayer-1:0]                               emit_ready;
  logic [BusesPerLayer-1:0]                               emit_valid;
  logic [BusesPerLayer-1:0][ RawWidth-1:0]                emit_record;
  logic [BusesPerLayer-1:0]                               emit_wide;
  logic [BusesPerLayer-1:0][SlotWidth-1:0]                emit_tag;
  logic [BusesPerLayer-1:0][ RowWidth-1:0]                emit_frag;
  logic [BusesPerLayer-1:0][ RowWidth-1:0]                emit_last_frag;
  logic [BusesPerLayer-1:0]                               bus_done;
  logic [BusesPerLayer-1:0][SlotWidth-1:0]                bus_done_tag;
  logic [BusesPerLayer-1:0]                               overflow;
  logic [BusesPerLayer-1:0][SlotWidth-1:0]                overflow_tag;
  logic [BusesPerLayer-1:0]                               run_valid;
  logic [BusesPerLayer-1:0][ RunWidth-1:0]                run;
  logic [BusesPerLayer-1:0][SlotWidth-1:0]                run_tag;
  logic [BusesPerLayer-1:0]                               run_ready;
  logic [BusesPerLayer-1:0]                               last_run_valid;
  logic [BusesPerLayer-1:0][ RunWidth-1:0]                last_run;
  logic [BusesPerLayer-1:0][SlotWidth-1:0]                last_run_tag;
  logic [BusesPerLayer-1:0]                               last_run_ready;
  logic [BusesPerLayer-1:0]                               bus_seu;
  logic [BusesPerLayer-1:0][          1:0]                edge_single;
  logic [BusesPerLayer-1:0][          1:0]                edge_double;
  logic [BusesPerLayer-1:0][          1:0][SlotWidth-1:0] edge_double_tag;

  for (genvar bus = 0; bus < BusesPerLayer; bus++) begin : g_bus
    hsl_clusterer #(
        .Bus     (bus),
        .NumBanks(CrossingBanks)
    ) u_clusterer (
        .clk_i            (clk_i),
        .rst_tmr_ni       (rst_tmr_ni),
        .rst_ni           (rst_ni),
        .valid_i          (valid_i[bus]),
        .hit_i            (hit_i[bus]),
        .last_i           (last_i),
        .toa_window_i     (windows[in_tag]),
        .emit_ready_i     (emit_ready[bus]),
        .emit_valid_o     (emit_valid[bus]),
        .emit_o           (emit_record[bus]),
        .emit_wide_o      (emit_wide[bus]),
        .emit_tag_o       (emit_tag[bus]),
        .emit_frag_o      (emit_frag[bus]),
        .emit_last_frag_o (emit_last_frag[bus]),
        .done_o           (bus_done[bus]),
        .done_tag_o       (bus_done_tag[bus]),
        .overflow_o       (overflow[bus]),
        .overflow_tag_o   (overflow_tag[bus]),
        .run_valid_o      (run_valid[bus]),
        .run_o            (run[bus]),
        .run_tag_o        (run_tag[bus]),
        .run_ready_i      (run_ready[bus]),
        .last_run_valid_o (last_run_valid[bus]),
        .last_run_o       (last_run[bus]),
        .last_run_tag_o   (last_run_tag[bus]),
        .last_run_ready_i (last_run_ready[bus]),
        .edge_single_o    (edge_single[bus]),
        .edge_double_o    (edge_double[bus]),
        .edge_double_tag_o(edge_double_tag[bus]),
        .seu_o            (bus_seu[bus])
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

  // Body clusters: record, queue and the stop of the clusterer
  logic [BusesPerLayer-1:0]                     stage_valid;
  logic [BusesPerLayer-1:0][     SlotWidth-1:0] stage_tag;
  logic [BusesPerLayer-1:0]                     body_push;
  logic [BusesPerLayer-1:0][     BodyWidth-1:0] body_word;
  logic [BusesPerLayer-1:0][     SlotWidth-1:0] body_tag;
  logic [BusesPerLayer-1:0]                     body_done;
  logic [BusesPerLayer-1:0][     SlotWidth-1:0] body_done_tag;
  logic [BusesPerLayer-1:0][     BodyWidth-1:0] body_head;
  logic [BusesPerLayer-1:0]                     body_head_valid;
  logic [BusesPerLayer-1:0]                     body_head_double;
  logic [BusesPerLayer-1:0]                     body_waiting;
  logic [BusesPerLayer-1:0]                     body_slot_empty;
  logic [BusesPerLayer-1:0]                     body_head_held;
  logic [BusesPerLayer-1:0][      NumSlots-1:0] body_slot_held;
  logic [BusesPerLayer-1:0]                     body_pop;
  logic [BusesPerLayer-1:0][BodyCountWidth-1:0] body_count;
  logic [BusesPerLayer-1:0]                     body_single;
  logic [BusesPerLayer-1:0]                     body_double;
  logic [BusesPerLayer-1:0]                     body_seu;

  for (genvar bus = 0; bus < BusesPerLayer; bus++) begin : g_body
    hsl_cluster_body_stage #(
        .Width(BodyWidth)
    ) u_stage (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (to_body[bus]),
        .edge_i       (body_edge[bus]),
        .raw_i        (emit_raw[bus]),
        .tag_i        (emit_tag[bus]),
        .done_i       (bus_done[bus]),
        .done_tag_i   (bus_done_tag[bus]),
        .stage_valid_o(stage_valid[bus]),
        .stage_tag_o  (stage_tag[bus]),
        .push_o       (body_push[bus]),
        .word_o       (body_word[bus]),
        .push_tag_o   (body_tag[bus]),
        .done_o       (body_done[bus]),
        .done_tag_o   (body_done_tag[bus])
    );

    hsl_cluster_body_queue #(
        .Width(BodyWidth),
        .Words(BodyWords)
    ) u_body_fifo (
        .clk_i        (clk_i),
        .rst_tmr_ni   (rst_tmr_ni),
        .rst_ni       (rst_ni),
        .push_i       (body_push[bus]),
        .push_slot_i  (body_tag[bus]),
        .data_i       (body_word[bus]),
        .out_slot_i   (front_tag),
        .head_held_o  (body_head_held[bus]),
        .slot_held_o  (body_slot_held[bus]),
        .head_o       (body_head[bus]),
        .head_double_o(body_head_double[bus]),
        .pop_i        (body_pop[bus]),
        .count_o      (body_count[bus]),
        .single_o     (body_single[bus]),
        .double_o     (body_double[bus]),
        .seu_o        (body_seu[bus])
    );

    // Select the output crossing's flags of the queue
    assign body_head_valid[bus] = body_head_held[bus] && body_slot_held[bus][front_tag];
    assign body_waiting[bus] = !body_head_held[bus] && body_slot_held[bus][front_tag];
    assign body_slot_empty[bus] = !body_slot_held[bus][front_tag];

    // Stop selecting before the queue can overflow with the stages in flight. The compare stays
    // here, between the registered count and the clusterer, so that no unit passes it through.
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

  // Region pops: the crossing in front leaves first, body queue before merger queues. A merger
  // output also waits while a body cluster of the crossing is still on its way from the SRAM to the
  // queue head, so that no merger output overtakes an older body cluster. These few gates sit
  // between the registered queue heads and the pop inputs, so that no unit passes a ready through.
  logic [NumBoundaries:1] merger_ready;

  always_comb begin
    for (int boundary = 1; boundary <= NumBoundaries; boundary++) begin
      merger_ready[boundary] = out_valid[boundary] && !settling && out_tag[boundary] == front_tag;
    end
  end

  always_comb begin
    body_pop = '0;
    out_pop  = '0;
    for (int region = 0; region < NumRegions; region++) begin
      if (body_head_valid[region] && !settling) begin
        body_pop[region] = 1'b1;
      end else if (!body_waiting[region]) begin
        if (region >= 1 && merger_ready[region] && out_upper[region]) begin
          out_pop[region] = 1'b1;
        end else if (region < NumBoundaries && merger_ready[region+1] && !out_upper[region+1]) begin
          out_pop[region+1] = 1'b1;
        end
      end
    end
  end

  // Region outputs, crossing completion and counts
  hsl_cluster_layer_ctrl #(
      .BodyWidth(BodyWidth)
  ) u_control (
      .clk_i             (clk_i),
      .rst_tmr_ni        (rst_tmr_ni),
      .rst_ni            (rst_ni),
      .last_i            (last_i),
      .slot_i            (slot_i),
      .body_head_i       (body_head),
      .body_head_double_i(body_head_double),
      .body_pop_i        (body_pop),
      .body_slot_empty_i (body_slot_empty),
      .stage_valid_i     (stage_valid),
      .stage_tag_i       (stage_tag),
      .push_i            (body_push),
      .push_tag_i        (body_tag),
      .bus_done_i        (body_done),
      .bus_done_tag_i    (body_done_tag),
      .body_single_i     (body_single),
      .body_double_i     (body_double),
      .overflow_i        (overflow),
      .overflow_tag_i    (overflow_tag),
      .edge_single_i     (edge_single),
      .edge_double_i     (edge_double),
      .edge_double_tag_i (edge_double_tag),
      .out_valid_i       (out_valid),
      .out_cluster_i     (out_cluster),
      .out_upper_i       (out_upper),
      .out_tag_i         (out_tag),
      .out_pop_i         (out_pop),
      .merged_i          (merged),
      .merged_tag_i      (merged_tag),
      .merge_done_i      (merge_done),
      .merge_done_tag_i  (merge_done_tag),
      .frag_single_i     (frag_single),
      .frag_double_i     (frag_double),
      .frag_double_tag_i (frag_double_tag),
      .in_tag_o          (in_tag),
      .out_tag_o         (front_tag),
      .settling_o        (settling),
      .cluster_valid_o   (cluster_valid_o),
      .cluster_o         (cluster_o),
      .cluster_edge_o    (cluster_edge_o),
      .done_o            (done_o),
      .done_slot_o       (done_slot_o),
      .stats_o           (stats_o),
      .stats_valid_o     (stats_valid_o),
      .table_full_o      (table_full_o),
      .frag_single_o     (frag_single_o),
      .frag_double_o     (frag_double_o),
      .queue_single_o    (queue_single_o),
      .queue_double_o    (queue_double_o),
      .edge_single_o     (edge_single_o),
      .edge_double_o     (edge_double_o),
      .seu_o             (ctrl_seu)
  );

  assign seu_o = ctrl_seu || (|bus_seu) || (|merge_seu) || (|body_seu);

  // Sensor-edge buses leave some routes and fields unused
  logic unused;
  assign unused = ^{emit_frag[0], emit_last_frag[BusesPerLayer-1], run_valid[0], run[0], run_tag[0],
                    last_run_valid[BusesPerLayer-1], last_run[BusesPerLayer-1],
                    last_run_tag[BusesPerLayer-1], to_left_store[BusesPerLayer-1], emit_raw};

  `HSL_ASSERT_INIT(LayerInRange, Layer < NumLayers)
  `HSL_ASSERT_INIT(BanksInRange, CrossingBanks == NumSlots)
  `HSL_ASSERT_NEVER(PopWithoutHead, (body_pop & ~body_head_valid) != '0, clk_i, rst_ni)

endmodule
