+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_secded_dec.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/common_secded/secded_bench.sv
dv/unit/common_secded/tb.sv
