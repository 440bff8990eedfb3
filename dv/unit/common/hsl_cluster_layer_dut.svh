// Cluster layer under test and its signals, included in module tb after hsl_pkg is imported

  logic           [              2:0] rst_tmr_n;
  logic                               rst_n = 1'b1;
  logic           [BusesPerLayer-1:0] valid = '0;
  timed_hit_t     [BusesPerLayer-1:0] hit = '0;
  logic                               last = 1'b0;
  logic           [    SlotWidth-1:0] slot = '0;
  cfg_back_t      [     NumSlots-1:0] cfg_back;

  logic           [   NumRegions-1:0] cluster_valid;
  cluster_t       [   NumRegions-1:0] cluster;
  logic           [   NumRegions-1:0] cluster_edge;
  logic                               done;
  logic           [    SlotWidth-1:0] done_slot;
  cluster_stats_t                     stats;
  logic                               stats_valid;
  logic           [              3:0] table_full;
  logic           [              3:0] frag_single;
  logic           [              3:0] frag_double;
  logic           [              3:0] queue_single;
  logic           [              3:0] queue_double;
  logic           [              3:0] edge_single;
  logic           [              3:0] edge_double;
  logic                               seu;

  hsl_cluster_layer #(
      .Layer(0)
  ) dut (
      .clk_i          (clk),
      .rst_tmr_ni     (rst_tmr_n),
      .rst_ni         (rst_n),
      .valid_i        (valid),
      .hit_i          (hit),
      .last_i         (last),
      .slot_i         (slot),
      .cfg_back_i     (cfg_back),
      .cluster_valid_o(cluster_valid),
      .cluster_o      (cluster),
      .cluster_edge_o (cluster_edge),
      .done_o         (done),
      .done_slot_o    (done_slot),
      .stats_o        (stats),
      .stats_valid_o  (stats_valid),
      .table_full_o   (table_full),
      .frag_single_o  (frag_single),
      .frag_double_o  (frag_double),
      .queue_single_o (queue_single),
      .queue_double_o (queue_double),
      .edge_single_o  (edge_single),
      .edge_double_o  (edge_double),
      .seu_o          (seu)
  );
