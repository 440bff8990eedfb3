# M78: the edge pair of bus 7, which has no right boundary, drives its
# last-column run valid high. That output leaves the clusterer and ends in the
# cluster layer, so the proof compares the whole layer at its ports.
#
# The layer, the eight clusterers, their edge pairs and the triplicated
# registers are read in full. Every other module below them is the same text
# on both sides and is taken as a black box, whose instances are matched by
# name and compared at their pins. Equal pins then give equal outputs whatever
# the bodies hold.

[gold]
read_slang -DSYNTHESIS --unroll-limit 100000 --blackboxed-module hsl_ram_sp --blackboxed-module hsl_cluster_body_queue --blackboxed-module hsl_boundary_merger --blackboxed-module hsl_cluster_window --blackboxed-module hsl_cluster_line_buffer --blackboxed-module hsl_cluster_roots --blackboxed-module hsl_cluster_labeller --blackboxed-module hsl_cluster_close_keys --blackboxed-module hsl_cluster_records --blackboxed-module hsl_cluster_numbers --blackboxed-module hsl_cluster_emitter --blackboxed-module hsl_cluster_edge_column +incdir+gold/rtl/common gold/rtl/pkg/hsl_pkg.sv gold/rtl/common/*.sv gold/rtl/cluster/*.sv --top hsl_cluster_layer
prep -top hsl_cluster_layer
opt_clean

[gate]
read_slang -DSYNTHESIS --unroll-limit 100000 --blackboxed-module hsl_ram_sp --blackboxed-module hsl_cluster_body_queue --blackboxed-module hsl_boundary_merger --blackboxed-module hsl_cluster_window --blackboxed-module hsl_cluster_line_buffer --blackboxed-module hsl_cluster_roots --blackboxed-module hsl_cluster_labeller --blackboxed-module hsl_cluster_close_keys --blackboxed-module hsl_cluster_records --blackboxed-module hsl_cluster_numbers --blackboxed-module hsl_cluster_emitter --blackboxed-module hsl_cluster_edge_column +incdir+gate/rtl/common gate/rtl/pkg/hsl_pkg.sv gate/rtl/common/*.sv gate/rtl/cluster/*.sv --top hsl_cluster_layer
prep -top hsl_cluster_layer
opt_clean

[strategy sat]
use sat
depth 5

# Prove each clusterer and the rest of the layer as one partition each, which
# keeps the proof to a few minutes instead of one partition per signal bit
[collect hsl_cluster_layer]
group /g_bus\[0\]\..*/
group /g_bus\[1\]\..*/
group /g_bus\[2\]\..*/
group /g_bus\[3\]\..*/
group /g_bus\[4\]\..*/
group /g_bus\[5\]\..*/
group /g_bus\[6\]\..*/
group /g_bus\[7\]\..*/
group /(?!g_bus\[).*/
