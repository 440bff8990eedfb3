+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/back/hsl_correlator_pkg.sv
-y rtl/back
-y rtl/common
+libext+.sv
dv/unit/correlation/tb.sv
