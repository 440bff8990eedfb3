+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/common/hsl_fifo.sv
rtl/common/hsl_ram_sp.sv
rtl/common/hsl_ram_sp_macro.sv
rtl/common/hsl_ram_sp_tile.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_secded_dec.sv
rtl/cluster/hsl_cluster_close_keys.sv
rtl/cluster/hsl_cluster_emitter.sv
rtl/cluster/hsl_cluster_line_buffer.sv
rtl/cluster/hsl_cluster_roots.sv
rtl/cluster/hsl_cluster_numbers.sv
rtl/cluster/hsl_cluster_records.sv
rtl/cluster/hsl_cluster_window.sv
rtl/cluster/hsl_cluster_labeller.sv
rtl/cluster/hsl_cluster_table.sv
rtl/cluster/hsl_cluster_edge_column.sv
rtl/cluster/hsl_cluster_edge_links.sv
rtl/cluster/hsl_cluster_edge_scan.sv
rtl/cluster/hsl_cluster_edge_store.sv
rtl/cluster/hsl_cluster_edges.sv
rtl/cluster/hsl_clusterer.sv
rtl/cluster/hsl_cluster_fragment_store.sv
rtl/cluster/hsl_boundary_output.sv
rtl/cluster/hsl_boundary_walk.sv
rtl/cluster/hsl_boundary_merger.sv
rtl/cluster/hsl_cluster_body_queue.sv
rtl/cluster/hsl_cluster_body_stage.sv
rtl/cluster/hsl_cluster_layer_ctrl.sv
rtl/cluster/hsl_cluster_layer.sv
dv/unit/clusterer_smoke/tb.sv
