+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/common/hsl_fifo.sv
rtl/common/hsl_ram_sp.sv
rtl/common/hsl_ram_sp_macro.sv
rtl/common/hsl_ram_sp_tile.sv
rtl/cluster/hsl_clusterer.sv
rtl/cluster/hsl_boundary_merger.sv
rtl/cluster/hsl_cluster_layer.sv
dv/unit/clusterer_smoke/tb.sv
