+incdir+dv/tb
dv/tb/hsl_tb_random_pkg.sv
dv/tb/hsl_tb_pkg.sv
dv/tb/hsl_seu_injector.sv
dv/tb/hsl_ram_probe.sv
dv/tb/hsl_tb_fcmd_bfm.sv
dv/tb/hsl_tb_hit_bfm.sv
dv/tb/hsl_tb_i2c_bfm.sv
dv/tb/hsl_tb_scoreboard.sv
dv/tb/hsl_tb_out_monitor.sv
dv/tb/hsl_end_record_check.sv
dv/tb/hsl_first_stub_monitor.sv
dv/tb/tb.sv
dv/model/hsl_model.c
dv/model/hsl_model_secded.c
dv/model/hsl_gen.c
dv/model/hsl_model_cluster.c
dv/model/hsl_model_pair.c
dv/model/hsl_model_automask.c
dv/model/hsl_model_spy.c
dv/model/hsl_model_trigger.c
dv/model/hsl_model_hist.c
