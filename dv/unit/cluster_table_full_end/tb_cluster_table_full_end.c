/* Cluster layer stimulus for the table-full crossing ends */
#include "../cluster_layer/tb_cluster.c"
