/* Correlation testbench stimulus and checks */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/hsl_model_cluster.c"
#include "../../model/hsl_model_pair.c"

#ifdef __cplusplus
extern "C" {
#endif

#define SLOTS 8
#define MAX_LAYER_CLUSTERS 2048
#define MAX_CANDIDATES (2 * MAX_LAYER_CLUSTERS)
#define MAX_REPORTED 12

enum {
  KIND_RANDOM = 0,
  KIND_SENSOR_EDGE,
  KIND_DENSE_BOTTOM,
  KIND_TIES,
  KIND_REGION_OVERFLOW,
  KIND_DENSE_EDGE,
  KIND_REGION_EDGES,
  KIND_EMPTY,
  KIND_WORST_LANE,
  KIND_WINDOW_FULL,
  KIND_BAND_EDGE,
  KIND_REACH_EDGE
};

typedef struct {
  int lane, region, bend, dt_bin, rt_bin, width_class, col_half, row_half;
  int matched;
} seen_t;

typedef struct {
  hm_cluster_t clusters[2][MAX_LAYER_CLUSTERS];
  int count[2];
  int order[2][8][MAX_LAYER_CLUSTERS]; /* stream order per layer and region */
  int stream_length[2][8];
  hm_back_cfg_t cfg;
  hm_cand_t cands[MAX_CANDIDATES];
  int ncand;
  hm_pair_stats_t stats;
  seen_t seen[MAX_CANDIDATES + 256];
  int nseen;
  int window_dropped; /* as the end record reports it */
  int aborted;
} crossing_t;

static crossing_t crossings[SLOTS];
static unsigned long long rng_state = 1;

static unsigned rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (unsigned)(rng_state >> 11);
}

static int rng_range(int low, int high) { return low + (int)(rng() % (unsigned)(high - low + 1)); }

static int clamp(int value, int low, int high) { return value < low ? low : value > high ? high : value; }

static hm_cluster_t *add_cluster(crossing_t *crossing, int layer, int col, int row, int cols, int rows, int time) {
  hm_cluster_t *cluster;
  if (crossing->count[layer] >= MAX_LAYER_CLUSTERS) return NULL;
  cluster = &crossing->clusters[layer][crossing->count[layer]++];
  memset(cluster, 0, sizeof *cluster);
  cluster->col_min = clamp(col, 0, 511);
  cluster->col_max = clamp(col + cols - 1, cluster->col_min, 511);
  cluster->row_min = clamp(row, 0, 255);
  cluster->row_max = clamp(row + rows - 1, cluster->row_min, 255);
  cluster->time_min = clamp(time, 0, 255);
  cluster->tot_sum = rng_range(1, 255);
  hm_cluster_finish(cluster);
  return cluster;
}

static void default_cfg(hm_back_cfg_t *cfg) {
  int k;
  cfg->bend_window = 8;
  cfg->row_tolerance = 4;
  cfg->dt_min = -4;
  cfg->dt_shift = 0;
  for (k = 0; k < 5; k++) cfg->rt_edge[k] = 32 * k;
  for (k = 0; k < 8; k++) cfg->region_offset[k] = 0;
  cfg->default_decision = 0;
}

static void random_cfg(hm_back_cfg_t *cfg) {
  int k, edge;
  cfg->bend_window = rng_range(0, 15);
  cfg->row_tolerance = rng_range(0, 3) == 0 ? rng_range(0, 511) : rng_range(0, 12);
  cfg->dt_min = rng_range(-12, 4);
  cfg->dt_shift = rng_range(0, 2);
  edge = rng_range(0, 20);
  for (k = 0; k < 5; k++) {
    cfg->rt_edge[k] = edge;
    edge = clamp(edge + rng_range(1, 60), 0, 255);
  }
  /* Now and then edges out of order, where the highest bin reached counts */
  if (rng_range(0, 5) == 0) {
    int swap = rng_range(1, 2);
    int value = cfg->rt_edge[swap];
    cfg->rt_edge[swap] = cfg->rt_edge[swap + 1];
    cfg->rt_edge[swap + 1] = value;
  }
  for (k = 0; k < 8; k++) cfg->region_offset[k] = rng_range(0, 2) == 0 ? 0 : rng_range(-16, 15);
  cfg->default_decision = rng_range(0, 15);
}

/* Signal pairs in time with small bend, and background */
static void make_random(crossing_t *crossing, int pairs, int background) {
  int k;
  for (k = 0; k < pairs; k++) {
    int col = rng_range(0, 511), row = rng_range(0, 254);
    int cols = rng_range(1, 3), rows = rng_range(1, 3);
    int time = rng_range(crossing->cfg.rt_edge[0], crossing->cfg.rt_edge[4] + 4);
    int shift = rng_range(-4, 4);
    int region = ((2 * col + cols - 1) >> 7) & 7;
    int offset_cols = crossing->cfg.region_offset[region] / 2;
    add_cluster(crossing, 0, col, row, cols, rows, time);
    add_cluster(crossing, 1, col + shift + offset_cols, row + rng_range(-1, 1), rng_range(1, 3), rows,
                time + rng_range(-6, 8));
  }
  for (k = 0; k < background; k++) {
    int layer = rng_range(0, 1);
    int wide = rng_range(0, 9) == 0;
    add_cluster(crossing, layer, rng_range(0, 511), rng_range(0, 255), wide ? rng_range(5, 7) : rng_range(1, 4),
                wide ? rng_range(1, 8) : rng_range(1, 4), rng_range(0, 255));
  }
}

/* Bottoms at both sensor edges with tops past the edge reach and at the far edge */
static void make_sensor_edge(crossing_t *crossing) {
  int k;
  crossing->cfg.bend_window = 15;
  crossing->cfg.region_offset[0] = -16;
  crossing->cfg.region_offset[7] = 15;
  for (k = 0; k < 6; k++) {
    add_cluster(crossing, 0, k, 10 + 20 * k, 1, 2, 40);
    add_cluster(crossing, 0, 511 - k, 10 + 20 * k, 1, 2, 40);
    add_cluster(crossing, 1, k, 10 + 20 * k, 1, 2, 41);
    add_cluster(crossing, 1, 511 - k, 10 + 20 * k, 1, 2, 41);
    /* Tops that a wrapped search would reach */
    add_cluster(crossing, 1, 511 - k, 11 + 20 * k, 1, 1, 40);
    add_cluster(crossing, 1, k, 11 + 20 * k, 1, 1, 40);
  }
  /* Region edges next to the sensor edges */
  add_cluster(crossing, 0, 63, 200, 1, 1, 50);
  add_cluster(crossing, 1, 64, 200, 1, 1, 50);
  add_cluster(crossing, 0, 448, 220, 1, 1, 50);
  add_cluster(crossing, 1, 447, 220, 1, 1, 50);
}

/* Three bottoms per column and one top per column over 20 columns */
static void make_dense_bottom(crossing_t *crossing) {
  int c, k;
  for (c = 0; c < 20; c++) {
    for (k = 0; k < 3; k++) add_cluster(crossing, 0, 100 + c, 20 + 80 * k + (c & 3), 1, 1, 40);
    add_cluster(crossing, 1, 100 + c, 20 + 80 * (c % 3) + (c & 3), 1, 1, 41);
  }
}

/* Candidates equal in |bend| and |dt|, or in every key */
static void make_ties(crossing_t *crossing) {
  int k;
  for (k = 0; k < 16; k++) {
    int col = 20 + 30 * k, row = 10 + 14 * k;
    add_cluster(crossing, 0, col, row, 1, 1, 50);
    add_cluster(crossing, 1, col + 1, row, 1, 1, 51);
    add_cluster(crossing, 1, col - 1, row, 1, 1, 51);
    add_cluster(crossing, 1, col + 1, row + 1, 1, 1, 49);
    add_cluster(crossing, 1, col - 1, row + 1, 1, 1, 49);
    if (k & 1) {
      add_cluster(crossing, 1, col + 1, row, 1, 1, 51);
      add_cluster(crossing, 1, col, row, 1, 1, 52);
      add_cluster(crossing, 1, col, row, 1, 1, 48);
    }
  }
  /* Three candidates where |dt|, bend or dt alone decides which two are kept */
  for (k = 0; k < 6; k++) {
    int col = 40 + 70 * k, row = 230;
    add_cluster(crossing, 0, col, row, 1, 1, 50);
    switch (k) {
      case 0: /* bend -2 dt 3, bend 2 dt 0, bend -2 dt -4 */
        add_cluster(crossing, 1, col - 1, row, 1, 1, 53);
        add_cluster(crossing, 1, col + 1, row, 1, 1, 50);
        add_cluster(crossing, 1, col - 1, row, 1, 1, 46);
        break;
      case 1: /* bend 2 dt -3, bend 2 dt 2, bend -2 dt 2 */
        add_cluster(crossing, 1, col + 1, row, 1, 1, 47);
        add_cluster(crossing, 1, col + 1, row, 1, 1, 52);
        add_cluster(crossing, 1, col - 1, row, 1, 1, 52);
        break;
      case 2: /* bend 4 dt 1, bend -4 dt 1, bend 4 dt -1 */
        add_cluster(crossing, 1, col + 2, row, 1, 1, 51);
        add_cluster(crossing, 1, col - 2, row, 1, 1, 51);
        add_cluster(crossing, 1, col + 2, row, 1, 1, 49);
        break;
      case 3: /* bend 0 dt 3, bend 0 dt -3, bend 0 dt 2 with a wider bottom row */
        add_cluster(crossing, 1, col, row, 1, 1, 53);
        add_cluster(crossing, 1, col, row, 1, 1, 47);
        add_cluster(crossing, 1, col, row + 1, 1, 1, 52);
        break;
      case 4: /* bend 1 dt 0 from a two-column top, bend -1 dt 0, bend 1 dt -1 */
        add_cluster(crossing, 1, col, row, 2, 1, 50);
        add_cluster(crossing, 1, col - 1, row, 2, 1, 50);
        add_cluster(crossing, 1, col, row, 2, 1, 49);
        break;
      default: /* bend 6 dt 0, bend -6 dt -2, bend -6 dt 2 */
        add_cluster(crossing, 1, col + 3, row, 1, 1, 50);
        add_cluster(crossing, 1, col - 3, row, 1, 1, 48);
        add_cluster(crossing, 1, col - 3, row, 1, 1, 52);
        break;
    }
  }
}

/* 512 isolated in-time clusters on each of buses 0 and 1, in both layers */
static void make_region_overflow(crossing_t *crossing) {
  int layer, k;
  for (layer = 0; layer < 2; layer++) {
    for (k = 0; k < 1024; k++) {
      int col = (k / 128) * 16 + (k & 1) * 2;
      add_cluster(crossing, layer, col, (k % 128) * 2, 1, 1, 40 + layer);
    }
  }
}

/* Tops crowded at the shared region edges */
static void make_dense_edge(crossing_t *crossing) {
  int region, k;
  for (region = 1; region < 8; region++) {
    int edge = region * 64;
    for (k = 0; k < 60; k++) {
      add_cluster(crossing, 1, edge - 1 - (k & 1), (k * 4) % 256, 1, 1, 41);
      add_cluster(crossing, 1, edge + (k & 1), (k * 4 + 2) % 256, 1, 1, 41);
    }
    for (k = 0; k < 20; k++) {
      add_cluster(crossing, 0, edge - 1, k * 12, 1, 1, 40);
      add_cluster(crossing, 0, edge, k * 12 + 6, 1, 1, 40);
    }
  }
}

/* Pairs across every region edge in both directions */
static void make_region_edges(crossing_t *crossing) {
  int region, k;
  for (region = 1; region < 8; region++) {
    int edge = region * 64;
    for (k = 0; k < 4; k++) {
      add_cluster(crossing, 0, edge - 1 - k, 20 + 50 * k, 1, 2, 60);
      add_cluster(crossing, 1, edge + k, 20 + 50 * k, 1, 2, 61);
      add_cluster(crossing, 0, edge + k, 40 + 50 * k, 1, 1, 70);
      add_cluster(crossing, 1, edge - 1 - k, 40 + 50 * k, 2, 1, 68);
    }
  }
}

/* 256 bottoms in one region with two candidates each and a full neighbour tail band */
static void make_worst_lane(crossing_t *crossing) {
  int col, k;
  crossing->cfg.bend_window = 2;
  for (col = 64 * 3; col < 64 * 4; col++) {
    add_cluster(crossing, 0, col, 10, 1, 1, 40);
    add_cluster(crossing, 0, col, 12, 1, 1, 40);
    add_cluster(crossing, 0, col, 100, 1, 1, 40);
    add_cluster(crossing, 0, col, 102, 1, 1, 40);
    add_cluster(crossing, 1, col, 11, 1, 1, 41);
    add_cluster(crossing, 1, col, 101, 1, 1, 41);
  }
  for (k = 0; k < 100; k++) add_cluster(crossing, 1, 64 * 3 - 5 - (k % 14), (k * 7) % 256, 1, 1, 41);
}

/* One bottom per region with exactly param tops of one band in its widened reach, and more just
   outside it */
static void make_window_full(crossing_t *crossing, int tops) {
  int region, k;
  for (region = 0; region < 8; region++) {
    int col = region * 64 + 30;
    add_cluster(crossing, 0, col, 100, 1, 1, 40);
    /* Widened reach from -8 - 6 to 8 + 12 half-pixels; these span columns col - 7 to col + 7 of band 1 */
    for (k = 0; k < tops; k++) add_cluster(crossing, 1, col - 7 + (k % 15), 96 + 2 * (k / 15) + (k % 2), 1, 1, 41);
    /* Bends of -15 and 22 half-pixels, outside the widened reach */
    for (k = 0; k < 12; k++) {
      add_cluster(crossing, 1, col - 8, 90 + k, 2, 1, 41);
      add_cluster(crossing, 1, col + 11, 90 + k, 1, 1, 41);
    }
  }
}

/* One bottom per region with param tops of band 1 in its widened reach, most of them on its two ends
   (-BEND_WINDOW - 6 and BEND_WINDOW + 12), and as many one half-pixel outside each end */
static void make_reach_edge(crossing_t *crossing, int tops) {
  int region, k;
  for (region = 0; region < 8; region++) {
    int offset = (region & 1) ? 6 : -6;
    int col = region * 64 + 24;
    int shifted = col + offset / 2;
    int low = (tops - 1) / 2;
    crossing->cfg.region_offset[region] = offset;
    add_cluster(crossing, 0, col, 80, 1, 1, 40);
    /* In-time partner at bend 0 */
    add_cluster(crossing, 1, shifted, 80, 1, 1, 40);
    /* Ends of the reach: columns shifted - 7 and shifted + 10 */
    for (k = 0; k < tops - 1; k++) {
      add_cluster(crossing, 1, k < low ? shifted - 7 : shifted + 10, 66 + 2 * (k < low ? k : k - low), 1, 1, 41);
    }
    /* Two-column tops at -15 and +21 half-pixels, just outside */
    for (k = 0; k < 16; k++) {
      add_cluster(crossing, 1, shifted - 8, 67 + 2 * k, 2, 1, 41);
      add_cluster(crossing, 1, shifted + 10, 67 + 2 * k, 2, 1, 41);
    }
  }
}

/* Cluster of one column whose row centre is row_half */
static void add_at_row_half(crossing_t *crossing, int layer, int col, int row_half, int time) {
  if (row_half < 0 || row_half > 510) return;
  add_cluster(crossing, layer, col, row_half >> 1, 1, 1 + (row_half & 1), time);
}

/* Tops on each row-band boundary, with bottoms in both bands at exactly the row tolerance and one
   half-pixel beyond it; param is the row tolerance */
static void make_band_edge(crossing_t *crossing, int tolerance) {
  int region, boundary, side;
  crossing->cfg.row_tolerance = tolerance;
  for (region = 0; region < 8; region++) {
    for (boundary = 1; boundary < 4; boundary++) {
      for (side = 0; side < 2; side++) {
        /* The top sits on the last row of the lower band or the first of the upper one */
        int top_half = boundary * 128 - 1 + side;
        int col = region * 64 + 4 + 20 * (boundary - 1) + 8 * side;
        int time = 40 + boundary;
        add_at_row_half(crossing, 1, col, top_half, time + 1);
        add_at_row_half(crossing, 0, col, top_half - tolerance, time);
        add_at_row_half(crossing, 0, col, top_half + tolerance, time);
        /* Just outside the tolerance, one column over, so they cannot touch */
        add_at_row_half(crossing, 0, col + 2, top_half - tolerance - 1, time);
        add_at_row_half(crossing, 0, col + 2, top_half + tolerance + 1, time);
      }
    }
    /* Bottoms on the first and last sensor rows, whose tolerance reaches past bands 0 and 3 */
    add_at_row_half(crossing, 0, region * 64 + 62, 0, 50);
    add_at_row_half(crossing, 1, region * 64 + 62, 2, 51);
    add_at_row_half(crossing, 0, region * 64 + 62, 510, 50);
    add_at_row_half(crossing, 1, region * 64 + 62, 507, 51);
  }
}

/* Stream order: body clusters in closing order, merger outputs at the end */
static void build_streams(crossing_t *crossing) {
  int layer, region, i, j;
  for (layer = 0; layer < 2; layer++) {
    static int key[MAX_LAYER_CLUSTERS];
    for (region = 0; region < 8; region++) crossing->stream_length[layer][region] = 0;
    for (i = 0; i < crossing->count[layer]; i++) {
      const hm_cluster_t *c = &crossing->clusters[layer][i];
      int fragment = !c->overflow && ((c->col_min % 64) == 0 || (c->col_max % 64) == 63 ||
                                      (c->col_min / 64) != (c->col_max / 64));
      region = c->region;
      key[i] = (fragment ? 4096 : 0) + c->col_max * 4 + rng_range(0, 3);
      crossing->order[layer][region][crossing->stream_length[layer][region]++] = i;
    }
    for (region = 0; region < 8; region++) {
      int *list = crossing->order[layer][region];
      int n = crossing->stream_length[layer][region];
      for (i = 1; i < n; i++) {
        int value = list[i];
        for (j = i - 1; j >= 0 && key[list[j]] > key[value]; j--) list[j + 1] = list[j];
        list[j + 1] = value;
      }
    }
  }
}

int tbp_generate(int slot, int kind, int seed, int param) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  rng_state = 0x2545f4914f6cdd1dULL ^ ((unsigned long long)(unsigned)seed << 21) ^ (unsigned long long)kind;
  if (rng_state == 0) rng_state = 1;
  memset(crossing, 0, sizeof *crossing);
  default_cfg(&crossing->cfg);
  switch (kind) {
    case KIND_RANDOM:
      if (param & 1) random_cfg(&crossing->cfg);
      make_random(crossing, rng_range(0, 300), rng_range(0, 400));
      break;
    case KIND_SENSOR_EDGE:
      make_sensor_edge(crossing);
      break;
    case KIND_DENSE_BOTTOM:
      make_dense_bottom(crossing);
      break;
    case KIND_TIES:
      make_ties(crossing);
      break;
    case KIND_REGION_OVERFLOW:
      make_region_overflow(crossing);
      break;
    case KIND_DENSE_EDGE:
      make_dense_edge(crossing);
      break;
    case KIND_REGION_EDGES:
      make_region_edges(crossing);
      break;
    case KIND_EMPTY:
      break;
    case KIND_WORST_LANE:
      make_worst_lane(crossing);
      break;
    case KIND_WINDOW_FULL:
      make_window_full(crossing, param);
      break;
    case KIND_BAND_EDGE:
      make_band_edge(crossing, param);
      break;
    case KIND_REACH_EDGE:
      make_reach_edge(crossing, param);
      break;
    default:
      fprintf(stderr, "tbp_generate: unknown kind %d\n", kind);
      return -1;
  }
  build_streams(crossing);
  crossing->ncand = hm_candidates(crossing->clusters[0], crossing->count[0], crossing->clusters[1],
                                  crossing->count[1], &crossing->cfg, crossing->cands, MAX_CANDIDATES,
                                  &crossing->stats);
  return crossing->count[0] + crossing->count[1];
}

/* Configuration field: 0 bend window, 1 row tolerance, 2 dt_min, 3 dt_shift, 4-8 rt edges,
   9-16 region offsets, 17 default decision */
int tbp_cfg(int slot, int field) {
  const hm_back_cfg_t *cfg = &crossings[slot % SLOTS].cfg;
  if (field == 0) return cfg->bend_window;
  if (field == 1) return cfg->row_tolerance;
  if (field == 2) return cfg->dt_min;
  if (field == 3) return cfg->dt_shift;
  if (field >= 4 && field <= 8) return cfg->rt_edge[field - 4];
  if (field >= 9 && field <= 16) return cfg->region_offset[field - 9];
  return cfg->default_decision;
}

int tbp_stream_length(int slot, int layer, int region) { return crossings[slot % SLOTS].stream_length[layer][region]; }

void tbp_cluster(int slot, int layer, int region, int index, int *col_half, int *row_half, int *width_class,
                 int *time_min, int *tot_sum, int *wide, int *overflow, int *edge) {
  const crossing_t *crossing = &crossings[slot % SLOTS];
  const hm_cluster_t *c = &crossing->clusters[layer][crossing->order[layer][region][index]];
  *col_half = c->col_half;
  *row_half = c->row_half;
  *width_class = c->width_class;
  *time_min = c->time_min;
  *tot_sum = c->tot_sum;
  *wide = c->wide;
  *overflow = c->overflow;
  *edge = c->edge;
}

void tbp_model_stats(int slot, int *discarded_bottom, int *discarded_top, int *full_bottom, int *full_top,
                     int *limited, int *window_max, int *reach_max, int *candidates) {
  const hm_pair_stats_t *stats = &crossings[slot % SLOTS].stats;
  int region;
  *full_bottom = 0;
  *full_top = 0;
  for (region = 0; region < 8; region++) {
    if (stats->region_stored[0][region] > HM_REGION_CAPACITY)
      *full_bottom += stats->region_stored[0][region] - HM_REGION_CAPACITY;
    if (stats->region_stored[1][region] > HM_REGION_CAPACITY)
      *full_top += stats->region_stored[1][region] - HM_REGION_CAPACITY;
  }
  *discarded_bottom = stats->discarded[0];
  *discarded_top = stats->discarded[1];
  *limited = stats->capacity_limited;
  *window_max = stats->window_max;
  *reach_max = stats->window_band_max;
  *candidates = stats->candidates;
}

void tbp_dut_add(int slot, int lane, int region, int bend, int dt_bin, int rt_bin, int width_class, int col_half,
                 int row_half) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  seen_t *seen;
  if (crossing->nseen >= MAX_CANDIDATES + 256) return;
  seen = &crossing->seen[crossing->nseen++];
  seen->lane = lane;
  seen->region = region;
  seen->bend = bend;
  seen->dt_bin = dt_bin;
  seen->rt_bin = rt_bin;
  seen->width_class = width_class;
  seen->col_half = col_half;
  seen->row_half = row_half;
  seen->matched = 0;
}

static void print_seen(const seen_t *s) {
  printf("lane %d region %d bend %d dt_bin %d rt_bin %d class %d col_half %d row_half %d", s->lane, s->region,
         s->bend, s->dt_bin, s->rt_bin, s->width_class, s->col_half, s->row_half);
}

static void print_cand(const crossing_t *crossing, const hm_cand_t *c) {
  const hm_cluster_t *top = &crossing->clusters[1][c->top];
  printf("region %d bend %d dt_bin %d rt_bin %d class %d col_half %d row_half %d (rank %d, top col_half %d"
         " row_half %d time %d, dt %d)",
         c->region, c->bend, c->dt_bin, c->rt_bin, c->width_class, c->col_half, c->row_half, c->rank,
         top->col_half, top->row_half, top->time_min, c->dt);
}

/* Compare the candidates seen with the model's. With a capacity limit, every candidate seen
   must be a valid pair and there must be no more than the model's. */
int tbp_compare(int slot, const char *name) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  int errors = 0, reported = 0;
  int i, k;
  for (k = 0; k < crossing->nseen; k++) {
    seen_t *s = &crossing->seen[k];
    s->matched = 0;
    if (s->lane != s->region) {
      errors++;
      if (reported++ < MAX_REPORTED) {
        printf("%s: candidate on the wrong lane ", name);
        print_seen(s);
        printf("\n");
      }
    }
  }
  /* Only a store overflow, a counted window drop or an abort lets candidates go missing */
  if (crossing->stats.store_limited || crossing->aborted ||
      (crossing->stats.window_limited && crossing->window_dropped > 0)) {
    for (k = 0; k < crossing->nseen; k++) {
      const seen_t *s = &crossing->seen[k];
      hm_cand_t probe;
      memset(&probe, 0, sizeof probe);
      probe.region = s->region;
      probe.bend = s->bend;
      probe.dt_bin = s->dt_bin;
      probe.rt_bin = s->rt_bin;
      probe.width_class = s->width_class;
      probe.col_half = s->col_half;
      probe.row_half = s->row_half;
      if (!hm_pair_exists(crossing->clusters[0], crossing->count[0], crossing->clusters[1], crossing->count[1],
                          &crossing->cfg, &probe)) {
        errors++;
        if (reported++ < MAX_REPORTED) {
          printf("%s: no pair gives ", name);
          print_seen(s);
          printf("\n");
        }
      }
    }
    if (crossing->nseen > crossing->ncand) {
      errors++;
      printf("%s: %d candidates seen, more than the model's %d\n", name, crossing->nseen, crossing->ncand);
    }
    return errors;
  }
  for (i = 0; i < crossing->ncand; i++) {
    const hm_cand_t *c = &crossing->cands[i];
    int found = 0;
    for (k = 0; k < crossing->nseen && !found; k++) {
      seen_t *s = &crossing->seen[k];
      if (s->matched) continue;
      if (s->region == c->region && s->bend == c->bend && s->dt_bin == c->dt_bin && s->rt_bin == c->rt_bin &&
          s->width_class == c->width_class && s->col_half == c->col_half && s->row_half == c->row_half) {
        s->matched = 1;
        found = 1;
      }
    }
    if (!found) {
      errors++;
      if (reported++ < MAX_REPORTED) {
        printf("%s: missing ", name);
        print_cand(crossing, c);
        printf("\n");
      }
    }
  }
  for (k = 0; k < crossing->nseen; k++) {
    if (crossing->seen[k].matched) continue;
    errors++;
    if (reported++ < MAX_REPORTED) {
      printf("%s: unexpected ", name);
      print_seen(&crossing->seen[k]);
      printf("\n");
    }
  }
  if (errors) printf("%s: %d model candidates, %d seen, %d differences\n", name, crossing->ncand, crossing->nseen, errors);
  return errors;
}

/* Take the crossing as cut short, so its candidates are checked as a subset */
void tbp_set_limited(int slot) {
  crossings[slot % SLOTS].stats.capacity_limited = 1;
  crossings[slot % SLOTS].aborted = 1;
}

/* The end record's window_dropped, before the compare */
void tbp_set_dropped(int slot, int window_dropped) { crossings[slot % SLOTS].window_dropped = window_dropped; }

int tbp_limited(int slot) { return crossings[slot % SLOTS].stats.capacity_limited; }

/* Write the crossing's clusters, for a failing case */
void tbp_dump(int slot, const char *name) {
  const crossing_t *crossing = &crossings[slot % SLOTS];
  int layer, i;
  for (layer = 0; layer < 2; layer++) {
    if (crossing->count[layer] > 40) {
      printf("%s: layer %d has %d clusters\n", name, layer, crossing->count[layer]);
      continue;
    }
    for (i = 0; i < crossing->count[layer]; i++) {
      const hm_cluster_t *c = &crossing->clusters[layer][i];
      printf("%s: layer %d cluster col_half %d row_half %d class %d time %d wide %d edge %d region %d\n", name,
             layer, c->col_half, c->row_half, c->width_class, c->time_min, c->wide, c->edge, c->region);
    }
  }
}

#ifdef __cplusplus
}
#endif
