+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
-y rtl/cluster
-y rtl/common
+libext+.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/edge_store_stream/edge_store_ram_probe.sv
dv/unit/edge_store_stream/tb.sv
