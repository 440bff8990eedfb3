# M37: the one-hot pick of the close-key fold takes one taking-part bit fewer

[gold]
read_slang -DSYNTHESIS +incdir+gold/rtl/common gold/rtl/pkg/hsl_pkg.sv gold/rtl/cluster/hsl_cluster_close_keys.sv --top hsl_cluster_close_keys
prep -top hsl_cluster_close_keys
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS +incdir+gate/rtl/common gate/rtl/pkg/hsl_pkg.sv gate/rtl/cluster/hsl_cluster_close_keys.sv --top hsl_cluster_close_keys
prep -top hsl_cluster_close_keys
memory_map
opt_clean

[strategy sat]
use sat
depth 5
