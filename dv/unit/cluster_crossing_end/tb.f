+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
-y rtl/cluster
-y rtl/common
+libext+.sv
dv/unit/cluster_crossing_end/tb.sv
