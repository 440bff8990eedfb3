+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
dv/unit/common_crc/tb.sv
