# M13: the write of the default decision takes wdata_i[4:0] into a four-bit field

[gold]
read_slang -DSYNTHESIS +incdir+gold/rtl/common gold/rtl/pkg/hsl_pkg.sv gold/rtl/common/hsl_tmr_reg.sv gold/rtl/ctrl/hsl_regbank.sv --top hsl_regbank
prep -top hsl_regbank
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS +incdir+gate/rtl/common gate/rtl/pkg/hsl_pkg.sv gate/rtl/common/hsl_tmr_reg.sv gate/rtl/ctrl/hsl_regbank.sv --top hsl_regbank
prep -top hsl_regbank
memory_map
opt_clean

[strategy sat]
use sat
depth 5
