// Correlation unit under test and its signals, included in module tb after hsl_pkg is imported

  logic         [           2:0]                 rst_tmr_n;
  logic                                          rst_n;

  logic         [ NumLayers-1:0][NumRegions-1:0] cluster_valid;
  cluster_t     [ NumLayers-1:0][NumRegions-1:0] cluster;
  logic         [ NumLayers-1:0][NumRegions-1:0] cluster_edge;
  logic         [ NumLayers-1:0]                 cluster_done;
  logic         [ NumLayers-1:0][ SlotWidth-1:0] cluster_done_slot;
  cfg_back_t    [  NumSlots-1:0]                 cfg_back;
  front_slot_t                                   corr_slot = '0;

  logic         [NumRegions-1:0][           1:0] cand_valid;
  candidate_t   [NumRegions-1:0][           1:0] cand;
  logic         [NumRegions-1:0]                 cand_ready;
  logic         [ SlotWidth-1:0]                 cand_slot;
  logic                                          end_valid;
  back_stats_t                                   end_stats;
  logic                                          end_ready;
  store_stats_t [ NumLayers-1:0]                 store_stats;
  logic         [ NumLayers-1:0]                 store_stats_valid;
  logic         [           4:0]                 store_single;
  logic         [           4:0]                 store_double;
  logic                                          seu;

  hsl_correlation dut (
      .clk_i              (clk),
      .rst_tmr_ni         (rst_tmr_n),
      .rst_ni             (rst_n),
      .cluster_valid_i    (cluster_valid),
      .cluster_i          (cluster),
      .cluster_edge_i     (cluster_edge),
      .cluster_done_i     (cluster_done),
      .cluster_done_slot_i(cluster_done_slot),
      .cfg_back_i         (cfg_back),
      .slot_i             (corr_slot),
      .cand_valid_o       (cand_valid),
      .cand_o             (cand),
      .cand_ready_i       (cand_ready),
      .cand_slot_o        (cand_slot),
      .end_valid_o        (end_valid),
      .end_o              (end_stats),
      .end_ready_i        (end_ready),
      .store_stats_o      (store_stats),
      .store_stats_valid_o(store_stats_valid),
      .store_single_o     (store_single),
      .store_double_o     (store_double),
      .seu_o              (seu)
  );
