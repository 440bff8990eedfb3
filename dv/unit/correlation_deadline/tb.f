+incdir+dv/unit/common
+incdir+rtl/common
+incdir+dv/unit/correlation_abort
rtl/pkg/hsl_pkg.sv
rtl/back/hsl_correlator_pkg.sv
-y rtl/back
-y rtl/common
+libext+.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/correlation_read_events/corr_ram_probe.sv
dv/unit/correlation_deadline/tb.sv
