/* Cluster layer stimulus with the inserted starts ahead of the random crossings */
#include "../cluster_layer/tb_cluster.c"
