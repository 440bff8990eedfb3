/* Reference clusters of back-to-back crossings */
#include <stdio.h>
#include <string.h>

#include "../../model/hsl_model_cluster.c"

#ifdef __cplusplus
extern "C" {
#endif

#define SLOTS 4
#define MAX_HITS 64
#define MAX_CLUSTERS 64

typedef struct {
  int region, col_half, row_half, width_class, time_min, tot_sum, wide, overflow, edge;
  int matched;
} seen_t;

typedef struct {
  hm_hit_t hits[HM_BUSES][MAX_HITS];
  int nhits[HM_BUSES];
  hm_cluster_t model[MAX_CLUSTERS];
  int nmodel;
  seen_t seen[MAX_CLUSTERS];
  int nseen;
} crossing_t;

static crossing_t crossings[SLOTS];

void tce_clear(int slot) { memset(&crossings[slot % SLOTS], 0, sizeof crossings[0]); }

void tce_hit(int slot, int bus, int col, int row, int time, int tot) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  if (crossing->nhits[bus] < MAX_HITS) crossing->hits[bus][crossing->nhits[bus]++] = (hm_hit_t){col, row, time, tot};
}

int tce_model(int slot, int toa_window) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  const hm_hit_t *lists[HM_BUSES];
  hm_cluster_stats_t stats;
  int bus;
  for (bus = 0; bus < HM_BUSES; bus++) lists[bus] = crossing->hits[bus];
  crossing->nmodel = hm_cluster_layer(lists, crossing->nhits, toa_window, crossing->model, MAX_CLUSTERS, &stats);
  crossing->nseen = 0;
  return crossing->nmodel;
}

void tce_seen(int slot, int region, int col_half, int row_half, int width_class, int time_min, int tot_sum,
              int wide, int overflow, int edge) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  if (crossing->nseen < MAX_CLUSTERS)
    crossing->seen[crossing->nseen++] =
        (seen_t){region, col_half, row_half, width_class, time_min, tot_sum, wide, overflow, edge, 0};
}

/* Match the clusters seen with the model's as multisets; returns the differences */
int tce_compare(int slot, const char *name) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  int errors = 0, i, k;
  for (i = 0; i < crossing->nmodel; i++) {
    const hm_cluster_t *c = &crossing->model[i];
    int found = 0;
    for (k = 0; k < crossing->nseen && !found; k++) {
      seen_t *s = &crossing->seen[k];
      if (!s->matched && s->region == c->region && s->col_half == c->col_half && s->row_half == c->row_half &&
          s->width_class == c->width_class && s->time_min == c->time_min && s->tot_sum == c->tot_sum &&
          s->wide == c->wide && s->overflow == c->overflow && s->edge == c->edge) {
        s->matched = 1;
        found = 1;
      }
    }
    if (!found) {
      errors++;
      printf("%s: missing region %d col_half %d row_half %d class %d time %d tot %d (columns %d-%d rows %d-%d)\n",
             name, c->region, c->col_half, c->row_half, c->width_class, c->time_min, c->tot_sum, c->col_min,
             c->col_max, c->row_min, c->row_max);
    }
  }
  for (k = 0; k < crossing->nseen; k++) {
    const seen_t *s = &crossing->seen[k];
    if (s->matched) continue;
    errors++;
    printf("%s: unexpected region %d col_half %d row_half %d class %d time %d tot %d\n", name, s->region,
           s->col_half, s->row_half, s->width_class, s->time_min, s->tot_sum);
  }
  return errors;
}

#ifdef __cplusplus
}
#endif
