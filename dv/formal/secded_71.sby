[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I common hsl_pkg.sv hsl_secded_enc.sv hsl_secded_dec.sv secded_formal.sv --unroll-limit=200000 --top secded_formal -G DataWidth=71
prep -top secded_formal

[files]
common/hsl_assert.svh rtl/common/hsl_assert.svh
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_secded_dec.sv
dv/formal/secded_formal.sv
