+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/common/hsl_fifo.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/common_fifo/fifo_bench.sv
dv/unit/common_fifo/tb.sv
