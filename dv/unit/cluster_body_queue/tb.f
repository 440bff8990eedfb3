+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/common/hsl_ram_sp.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_secded_dec.sv
rtl/cluster/hsl_cluster_body_queue.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/cluster_body_queue/tb.sv
