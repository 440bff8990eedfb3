/* Cluster layer stimulus for the storage cases */
#include "../cluster_layer/tb_cluster.c"
