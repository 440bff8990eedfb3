# M61: the fault sits in the store region's closing-order check, which is
# simulation-only code. Both sides are read as synthesis reads them, so the
# proof shows that the region's hardware is unchanged. It is made on a region
# with the head copy, the larger of the two builds, and says nothing of the
# check itself. The RAM wrapper and the SECDED coder are black boxes on both
# sides and are compared at their pins.

[gold]
read_slang -DSYNTHESIS --unroll-limit 100000 --blackboxed-module hsl_ram_sp --blackboxed-module hsl_secded_enc --blackboxed-module hsl_secded_dec -G Region=3 -G HeadCopy=1 +incdir+gold/rtl/common gold/rtl/pkg/hsl_pkg.sv gold/rtl/back/hsl_correlator_pkg.sv gold/rtl/common/*.sv gold/rtl/back/hsl_cluster_store_region.sv --top hsl_cluster_store_region
prep -top hsl_cluster_store_region
opt_clean

[gate]
read_slang -DSYNTHESIS --unroll-limit 100000 --blackboxed-module hsl_ram_sp --blackboxed-module hsl_secded_enc --blackboxed-module hsl_secded_dec -G Region=3 -G HeadCopy=1 +incdir+gate/rtl/common gate/rtl/pkg/hsl_pkg.sv gate/rtl/back/hsl_correlator_pkg.sv gate/rtl/common/*.sv gate/rtl/back/hsl_cluster_store_region.sv --top hsl_cluster_store_region
prep -top hsl_cluster_store_region
opt_clean

[strategy sat]
use sat
depth 1

# Prove the head copy and the rest of the region as one partition each, which
# keeps the proof to minutes instead of one partition per signal bit
[collect hsl_cluster_store_region]
group /g_copy\..*/
group /(?!g_copy\.).*/
