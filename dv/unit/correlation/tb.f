+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
-y rtl/back
-y rtl/common
+libext+.sv
dv/unit/correlation/tb.sv
