# M50: the entry time is held one bit narrower, which still holds every 8-bit
# time as a positive value. The comparison is proved at the design's own size.

[gold]
read_slang -DSYNTHESIS +incdir+gold/rtl/common gold/rtl/pkg/hsl_pkg.sv gold/rtl/back/hsl_correlator_pkg.sv gold/rtl/back/hsl_correlator_compare.sv --top hsl_correlator_compare
prep -top hsl_correlator_compare
opt_clean

[gate]
read_slang -DSYNTHESIS +incdir+gate/rtl/common gate/rtl/pkg/hsl_pkg.sv gate/rtl/back/hsl_correlator_pkg.sv gate/rtl/back/hsl_correlator_compare.sv --top hsl_correlator_compare
prep -top hsl_correlator_compare
opt_clean

[strategy sat]
use sat
depth 5
