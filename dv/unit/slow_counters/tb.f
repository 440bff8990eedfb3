+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/ctrl/hsl_counter_bank.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/slow_counters/tb.sv
