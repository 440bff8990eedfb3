+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/back/hsl_correlator_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/common/hsl_slot_deadline.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_secded_dec.sv
rtl/common/hsl_fifo.sv
rtl/common/hsl_ram_sp.sv
rtl/back/hsl_cluster_store_region.sv
rtl/back/hsl_cluster_store.sv
rtl/back/hsl_correlator_rank.sv
rtl/back/hsl_correlator_window.sv
rtl/back/hsl_correlator_compare.sv
rtl/back/hsl_correlator_bottom.sv
rtl/back/hsl_correlator_issue.sv
rtl/back/hsl_correlator_lane.sv
rtl/back/hsl_correlation_reads.sv
rtl/back/hsl_correlation_ctrl.sv
rtl/back/hsl_correlation.sv
dv/unit/corr_window_rate/tb.sv
