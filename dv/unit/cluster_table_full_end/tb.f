+incdir+dv/unit/common
+incdir+rtl/common
+define+CLUSTER_TABLE_FULL_END_CASES
rtl/pkg/hsl_pkg.sv
-y rtl/cluster
-y rtl/common
+libext+.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/cluster_layer/tb.sv
