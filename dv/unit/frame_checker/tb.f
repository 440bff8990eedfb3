+incdir+dv/tb
dv/tb/hsl_tb_pkg.sv
dv/unit/frame_checker/tb.sv
dv/model/hsl_model.c
dv/model/hsl_model_secded.c
dv/model/hsl_gen.c
dv/model/hsl_model_cluster.c
dv/model/hsl_model_pair.c
dv/model/hsl_model_automask.c
dv/model/hsl_model_spy.c
dv/model/hsl_model_trigger.c
dv/model/hsl_model_hist.c
