+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/ctrl/hsl_counter_bank.sv
dv/unit/slow_counters/tb.sv
