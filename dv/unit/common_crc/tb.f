+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_crc16.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/common_crc/tb.sv
