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
    input  front_slot_t                                   slot_i,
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
  logic                                                                         read_buffer;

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
        .read_buffer_i  (read_buffer),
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

  // Lanes
  lane_cfg_t    [NumRegions-1:0]                      lane_cfg;
  store_marks_t [NumRegions-1:0]                      bottom_marks;
  store_marks_t [NumRegions-1:0]                      left_marks;
  store_marks_t [NumRegions-1:0]                      own_marks;
  store_marks_t [NumRegions-1:0]                      right_marks;
  logic                                               start_lanes;
  logic                                               abort_lanes;
  logic                                               read_hold;
  logic         [NumRegions-1:0]                      bottom_req;
  logic         [NumRegions-1:0]                      lane_copy_req;
  logic         [NumRegions-1:0]                      top_req;
  top_source_e  [NumRegions-1:0]                      top_source;
  logic         [NumRegions-1:0][ StoreAddrWidth-1:0] top_addr;
  logic         [NumRegions-1:0]                      top_valid;
  logic         [NumRegions-1:0]                      top_empty;
  store_data_t  [NumRegions-1:0]                      top_data;
  logic         [NumRegions-1:0]                      lane_done;
  logic         [NumRegions-1:0][StoreCountWidth-1:0] lane_remaining;
  logic         [NumRegions-1:0][                1:0] lane_drop;
  logic         [NumRegions-1:0]                      copy_single;
  logic         [NumRegions-1:0]                      copy_double;
  logic         [NumRegions-1:0]                      lane_mismatch;

  for (genvar region = 0; region < NumRegions; region++) begin : g_lane
    hsl_correlator_lane #(
        .Region(region)
    ) u_lane (
        .clk_i          (clk_i),
        .rst_tmr_ni     (rst_tmr_ni),
        .rst_ni         (rst_ni),
        .start_i        (start_lanes),
        .abort_i        (abort_lanes),
        .cfg_i          (lane_cfg[region]),
        .bottom_marks_i (bottom_marks[region]),
        .left_marks_i   (left_marks[region]),
        .own_marks_i    (own_marks[region]),
        .right_marks_i  (right_marks[region]),
        .bottom_req_o   (bottom_req[region]),
        .bottom_addr_o  (read_addr[LayerBottom][region]),
        .bottom_valid_i (read_valid[LayerBottom][region]),
        .bottom_data_i  (read_data[LayerBottom][region]),
        .bottom_double_i(read_double[LayerBottom][region]),
        .top_req_o      (top_req[region]),
        .top_source_o   (top_source[region]),
        .top_addr_o     (top_addr[region]),
        .top_valid_i    (top_valid[region]),
        .top_empty_i    (top_empty[region]),
        .top_data_i     (top_data[region]),
        .copy_req_o     (lane_copy_req[region]),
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
  end

  // Stop the lanes' own store reads once the buffer being correlated is claimed. The lanes
  // decided the reads of that cycle and the next one before they could see the abort, and the
  // gate sits between registered outputs of the lanes and the control.
  assign read_req[LayerBottom] = bottom_req & ~{NumRegions{read_hold}};
  assign copy_req[LayerTop]    = lane_copy_req & ~{NumRegions{read_hold}};

  // The bottom store keeps no head copy
  assign copy_req[LayerBottom]   = '0;
  assign copy_index[LayerBottom] = '0;

  // Sequencing, settings and top read arbitration
  hsl_correlation_ctrl u_ctrl (
      .clk_i           (clk_i),
      .rst_tmr_ni      (rst_tmr_ni),
      .rst_ni          (rst_ni),
      .cfg_back_i      (cfg_back_i),
      .slot_i          (slot_i),
      .marks_i         (marks),
      .done_count_i    (done_count),
      .claim_i         (claim),
      .done_slot_i     (done_slot),
      .bottom_total_i  (stored_total[LayerBottom]),
      .store_mismatch_i(store_mismatch),
      .read_buffer_o   (read_buffer),
      .top_read_req_o  (read_req[LayerTop]),
      .top_read_addr_o (read_addr[LayerTop]),
      .top_read_valid_i(read_valid[LayerTop]),
      .top_read_data_i (read_data[LayerTop]),
      .read_single_i   (read_single),
      .read_double_i   (read_double),
      .lane_cfg_o      (lane_cfg),
      .bottom_marks_o  (bottom_marks),
      .left_marks_o    (left_marks),
      .own_marks_o     (own_marks),
      .right_marks_o   (right_marks),
      .start_o         (start_lanes),
      .abort_o         (abort_lanes),
      .read_hold_o     (read_hold),
      .top_req_i       (top_req),
      .top_source_i    (top_source),
      .top_addr_i      (top_addr),
      .top_valid_o     (top_valid),
      .top_empty_o     (top_empty),
      .top_data_o      (top_data),
      .copy_single_i   (copy_single),
      .copy_double_i   (copy_double),
      .cand_valid_i    (cand_valid_o),
      .lane_done_i     (lane_done),
      .lane_remaining_i(lane_remaining),
      .lane_drop_i     (lane_drop),
      .lane_mismatch_i (lane_mismatch),
      .cand_slot_o     (cand_slot_o),
      .end_valid_o     (end_valid_o),
      .end_o           (end_o),
      .end_ready_i     (end_ready_i),
      .store_single_o  (store_single_o),
      .store_double_o  (store_double_o),
      .seu_o           (seu_o)
  );

  // Sink unused store outputs
  logic unused_outputs;
  assign unused_outputs = ^{stored_total[LayerTop], copy_valid[LayerBottom], copy_data[LayerBottom]};

  `HSL_ASSERT_NEVER(BottomCopyRead, |copy_valid[LayerBottom], clk_i, rst_ni)

endmodule
