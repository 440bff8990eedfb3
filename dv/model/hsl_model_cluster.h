/* Clustering reference model */
#ifndef HSL_MODEL_CLUSTER_H
#define HSL_MODEL_CLUSTER_H

#ifdef __cplusplus
extern "C" {
#endif

#define HM_BUSES 8
#define HM_COLS_PER_BUS 64
#define HM_ROWS 256
#define HM_OPEN_LIMIT 64

/* Corrected hit of one bus, in column-then-row order */
typedef struct {
  int col, row, time, tot;
} hm_hit_t;

/* Cluster of one layer after boundary merge */
typedef struct {
  int col_min, col_max, row_min, row_max;
  int col_half, row_half, width_class, time_min, tot_sum;
  int wide, overflow, edge, region; /* edge: left-edge section of its region */
} hm_cluster_t;

typedef struct {
  int clusters, fragments_merged, wide_clusters, table_full_clusters;
  int open_max;              /* most table entries taken (open plus absorbed) on any bus */
  int open_max_bus[HM_BUSES];
  int closed_neighbours;     /* links to closed clusters, never expected under the close rule */
} hm_cluster_stats_t;

/* Cluster one layer's crossing; returns the number of clusters written to out
   (at most max_out; stats->clusters holds the full count) */
int hm_cluster_layer(const hm_hit_t *const hits[8], const int nhits[8], int toa_window,
                     hm_cluster_t *out, int max_out, hm_cluster_stats_t *stats);

/* Fragment store error for the next layer clustered: boundary 1 to 7, side 0 left or 1 right, a row of
   the run, kind 1 single, 2 double, 0 none; and the errors the walk read */
void hm_cluster_set_frag_error(int boundary, int side, int row, int kind);
void hm_cluster_frag_counts(int *singles, int *doubles);

/* Edge-column store error for the next layer clustered: bus 0 to 7, last 0 for its first column or 1 for
   its last, row group (rows 4 * group to 4 * group + 3), kind 1 single or 2 double; and the words with an
   error that the walks read */
void hm_cluster_add_edge_error(int bus, int last, int group, int kind);
void hm_cluster_clear_edge_errors(void);
void hm_cluster_edge_counts(int *singles, int *doubles);

/* Fill the record fields (centre, width class, wide, region) from the box */
void hm_cluster_finish(hm_cluster_t *cluster);

#ifdef __cplusplus
}
#endif

#endif
