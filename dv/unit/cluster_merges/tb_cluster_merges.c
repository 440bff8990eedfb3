/* Cluster layer stimulus for the merge cases */
#include "../cluster_layer/tb_cluster.c"
