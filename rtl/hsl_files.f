+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/back/hsl_correlator_pkg.sv
rtl/common/hsl_fifo.sv
rtl/common/hsl_ram_sp.sv
rtl/common/hsl_ram_sp_macro.sv
rtl/common/hsl_ram_sp_tile.sv
rtl/common/hsl_reset_stage.sv
rtl/common/hsl_reset_sync.sv
rtl/common/hsl_slot_deadline.sv
rtl/common/hsl_secded_dec.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_sync.sv
rtl/common/hsl_tmr_reg.sv
rtl/front/hsl_automask.sv
rtl/front/hsl_crossing_ctrl.sv
rtl/front/hsl_front_layer.sv
rtl/front/hsl_hit_stats.sv
rtl/front/hsl_histogram.sv
rtl/front/hsl_histogram_ctrl.sv
rtl/front/hsl_intake.sv
rtl/front/hsl_mask.sv
rtl/front/hsl_time_corr.sv
rtl/cluster/hsl_cluster_body_queue.sv
rtl/cluster/hsl_cluster_close_keys.sv
rtl/cluster/hsl_cluster_emitter.sv
rtl/cluster/hsl_cluster_line_buffer.sv
rtl/cluster/hsl_cluster_roots.sv
rtl/cluster/hsl_cluster_numbers.sv
rtl/cluster/hsl_cluster_records.sv
rtl/cluster/hsl_cluster_fragment_store.sv
rtl/cluster/hsl_boundary_output.sv
rtl/cluster/hsl_boundary_walk.sv
rtl/cluster/hsl_boundary_merger.sv
rtl/cluster/hsl_cluster_body_stage.sv
rtl/cluster/hsl_cluster_layer_ctrl.sv
rtl/cluster/hsl_cluster_layer.sv
rtl/cluster/hsl_cluster_window.sv
rtl/cluster/hsl_cluster_labeller.sv
rtl/cluster/hsl_cluster_table.sv
rtl/cluster/hsl_cluster_edge_column.sv
rtl/cluster/hsl_cluster_edge_links.sv
rtl/cluster/hsl_cluster_edge_scan.sv
rtl/cluster/hsl_cluster_edge_store.sv
rtl/cluster/hsl_cluster_edges.sv
rtl/cluster/hsl_clusterer.sv
rtl/back/hsl_cluster_store.sv
rtl/back/hsl_cluster_store_region.sv
rtl/back/hsl_correlation_reads.sv
rtl/back/hsl_correlation_ctrl.sv
rtl/back/hsl_correlation.sv
rtl/back/hsl_correlator_window.sv
rtl/back/hsl_correlator_compare.sv
rtl/back/hsl_correlator_bottom.sv
rtl/back/hsl_correlator_issue.sv
rtl/back/hsl_correlator_lane.sv
rtl/back/hsl_correlator_rank.sv
rtl/back/hsl_framer.sv
rtl/back/hsl_packer.sv
rtl/back/hsl_stub_slice.sv
rtl/back/hsl_packer_stage.sv
rtl/back/hsl_spy.sv
rtl/back/hsl_raw_sender.sv
rtl/back/hsl_table.sv
rtl/back/hsl_table_ctrl.sv
rtl/back/hsl_table_lane.sv
rtl/trigger/hsl_trigger_lane.sv
rtl/trigger/hsl_trigger_ctrl.sv
rtl/trigger/hsl_trigger.sv
rtl/ctrl/hsl_counter_bank.sv
rtl/ctrl/hsl_i2c_filter.sv
rtl/ctrl/hsl_i2c_target.sv
rtl/ctrl/hsl_regbank.sv
rtl/ctrl/hsl_slow_ctrl.sv
rtl/hsl_top_ctrl.sv
rtl/hsl_top.sv
