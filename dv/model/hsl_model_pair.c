/* Stub formation reference model */
#include "hsl_model_pair.h"

#include <stdlib.h>
#include <string.h>

#define REACH_SLACK HM_REACH_LOW

static int pair_abs(int value) { return value < 0 ? -value : value; }

static int dt_max(const hm_back_cfg_t *cfg) { return cfg->dt_min + (8 << cfg->dt_shift) - 1; }

static int bottom_stored(const hm_cluster_t *cluster, const hm_back_cfg_t *cfg) {
  return !cluster->wide && cluster->time_min >= cfg->rt_edge[0] && cluster->time_min < cfg->rt_edge[4];
}

static int top_stored(const hm_cluster_t *cluster, const hm_back_cfg_t *cfg) {
  return !cluster->wide && cluster->time_min >= cfg->rt_edge[0] + cfg->dt_min &&
         cluster->time_min <= cfg->rt_edge[4] - 1 + dt_max(cfg);
}

int hm_cluster_stored(const hm_cluster_t *cluster, int layer, const hm_back_cfg_t *cfg) {
  return layer == 0 ? bottom_stored(cluster, cfg) : top_stored(cluster, cfg);
}

/* Highest bin whose lower edge the time has reached; for increasing edges this is the bin
   with RT_EDGE[k] <= time < RT_EDGE[k + 1] */
static int rt_bin(int time, const hm_back_cfg_t *cfg) {
  int k;
  for (k = 3; k >= 0; k--) {
    if (cfg->rt_edge[k] <= time) return k;
  }
  return -1;
}

/* A top enters its own band only */
static int enters_band(const hm_cluster_t *top, int band) {
  return top->row_half / HM_BAND_ROW_HALF == band;
}

/* Most tops of one band that a bottom's widened reach holds */
static int band_load(const hm_cluster_t *bc, const hm_cluster_t *top, const unsigned char *top_ok, int nt,
                     const hm_back_cfg_t *cfg) {
  int most = 0;
  for (int band = 0; band < HM_WINDOW_BANDS; band++) {
    int count = 0;
    for (int t = 0; t < nt; t++) {
      const hm_cluster_t *tc = &top[t];
      int reach;
      if (!top_ok[t] || pair_abs(tc->region - bc->region) > 1) continue;
      reach = tc->col_half - bc->col_half - cfg->region_offset[bc->region];
      if (reach < -cfg->bend_window - HM_REACH_LOW || reach > cfg->bend_window + HM_REACH_HIGH) continue;
      if (enters_band(tc, band)) count++;
    }
    if (count > most) most = count;
  }
  return most;
}

/* Ranking key: smaller |bend|, then |dt|, then bend, then dt */
static int better(int bend, int dt, int other_bend, int other_dt) {
  if (pair_abs(bend) != pair_abs(other_bend)) return pair_abs(bend) < pair_abs(other_bend);
  if (pair_abs(dt) != pair_abs(other_dt)) return pair_abs(dt) < pair_abs(other_dt);
  if (bend != other_bend) return bend < other_bend;
  return dt < other_dt;
}

unsigned hm_stub_word(int col_half, int row_half, int bend, int dt_bin, int rt_bin_value, int quality) {
  return ((unsigned)(col_half & 0x3ff) << 22) | ((unsigned)(row_half & 0x1ff) << 13) |
         ((unsigned)(bend & 0x1f) << 8) | ((unsigned)(dt_bin & 0x7) << 5) | ((unsigned)(rt_bin_value & 0x3) << 3) |
         (unsigned)(quality & 0x7);
}

int hm_candidates(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt,
                  const hm_back_cfg_t *cfg, hm_cand_t *out, int max_out, hm_pair_stats_t *stats) {
  unsigned char *top_ok = (unsigned char *)calloc((size_t)(nt > 0 ? nt : 1), 1);
  int written = 0;
  int layer, region, b, t;

  memset(stats, 0, sizeof *stats);

  /* Apply the store discard rules */
  for (b = 0; b < nb; b++) {
    if (bottom_stored(&bottom[b], cfg)) {
      stats->region_stored[0][bottom[b].region]++;
    } else {
      stats->discarded[0]++;
    }
  }
  for (t = 0; t < nt; t++) {
    top_ok[t] = (unsigned char)top_stored(&top[t], cfg);
    if (top_ok[t]) {
      stats->region_stored[1][top[t].region]++;
    } else {
      stats->discarded[1]++;
    }
  }
  stats->clusters_discarded = stats->discarded[0] + stats->discarded[1];

  /* Region capacity; which clusters are lost depends on arrival order */
  for (layer = 0; layer < 2; layer++) {
    for (region = 0; region < HM_REGIONS; region++) {
      if (stats->region_stored[layer][region] > HM_REGION_CAPACITY) {
        stats->store_region_full += stats->region_stored[layer][region] - HM_REGION_CAPACITY;
        stats->region_limited[layer] = 1;
        stats->store_limited = 1;
        stats->capacity_limited = 1;
        if (layer == 0) {
          stats->store_lanes |= 1 << region;
        } else {
          stats->store_lanes |= (7 << region >> 1) & 0xFF;
        }
      }
    }
  }

  /* Best two candidates of every stored bottom cluster */
  for (b = 0; b < nb; b++) {
    const hm_cluster_t *bc = &bottom[b];
    int r = bc->region;
    int offset = cfg->region_offset[r];
    int bin = rt_bin(bc->time_min, cfg);
    int best_top[2] = {-1, -1};
    int best_bend[2] = {0, 0};
    int best_dt[2] = {0, 0};
    int in_window = 0, in_reach = 0, in_band;
    int rank;

    if (!bottom_stored(bc, cfg)) continue;

    for (t = 0; t < nt; t++) {
      const hm_cluster_t *tc = &top[t];
      int bend, dt;
      if (!top_ok[t] || pair_abs(tc->region - r) > 1) continue;
      bend = tc->col_half - bc->col_half - offset;
      if (pair_abs(bend) <= cfg->bend_window) in_window++;
      if (pair_abs(bend) <= cfg->bend_window + REACH_SLACK) in_reach++;
      if (bin < 0) continue;
      if (pair_abs(bend) > cfg->bend_window) continue;
      if (pair_abs(tc->row_half - bc->row_half) > cfg->row_tolerance) continue;
      dt = tc->time_min - bc->time_min;
      if (dt < cfg->dt_min || dt > dt_max(cfg)) continue;
      if (best_top[0] < 0 || better(bend, dt, best_bend[0], best_dt[0])) {
        best_top[1] = best_top[0];
        best_bend[1] = best_bend[0];
        best_dt[1] = best_dt[0];
        best_top[0] = t;
        best_bend[0] = bend;
        best_dt[0] = dt;
      } else if (best_top[1] < 0 || better(bend, dt, best_bend[1], best_dt[1])) {
        best_top[1] = t;
        best_bend[1] = bend;
        best_dt[1] = dt;
      }
    }

    if (in_window > stats->window_max) stats->window_max = in_window;
    if (in_reach > stats->window_reach_max) stats->window_reach_max = in_reach;
    in_band = band_load(bc, top, top_ok, nt, cfg);
    if (in_band > stats->window_band_max) stats->window_band_max = in_band;
    if (in_band > HM_BAND_ENTRIES) {
      stats->window_limited = 1;
      stats->capacity_limited = 1;
    }

    for (rank = 0; rank < 2; rank++) {
      hm_cand_t cand;
      if (best_top[rank] < 0) continue;
      cand.region = r;
      cand.bend = best_bend[rank];
      cand.dt = best_dt[rank];
      cand.dt_bin = (cand.dt - cfg->dt_min) >> cfg->dt_shift;
      cand.rt_bin = bin;
      cand.width_class = bc->width_class;
      cand.col_half = bc->col_half;
      cand.row_half = bc->row_half;
      cand.bottom = b;
      cand.top = best_top[rank];
      cand.rank = rank;
      cand.address = ((unsigned)r << 12) | ((unsigned)(cand.bend & 0x1f) << 7) | ((unsigned)cand.dt_bin << 4) |
                     ((unsigned)cand.rt_bin << 2) | (unsigned)cand.width_class;
      stats->candidates++;
      if (written < max_out) out[written++] = cand;
    }
  }

  free(top_ok);
  return written;
}

int hm_correlate(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt,
                 const hm_back_cfg_t *cfg, const unsigned long long table_words[2048],
                 const unsigned char table_double[2048], hm_stub_t *out, int max_out,
                 hm_pair_stats_t *stats) {
  int capacity = 2 * (nb > 0 ? nb : 1);
  hm_cand_t *cands = (hm_cand_t *)malloc(sizeof *cands * (size_t)capacity);
  int ncand = hm_candidates(bottom, nb, top, nt, cfg, cands, capacity, stats);
  int written = 0;
  int i;

  /* Look every candidate up */
  for (i = 0; i < ncand; i++) {
    const hm_cand_t *cand = &cands[i];
    unsigned word = cand->address >> 4;
    unsigned entry_index = cand->address & 0xf;
    unsigned entry;
    if (table_double && table_double[word]) {
      entry = (unsigned)cfg->default_decision & 0xf;
      stats->table_double++;
    } else {
      entry = (unsigned)(table_words[word] >> (4 * entry_index)) & 0xf;
    }
    if (entry & 0x8) {
      stats->stubs_passed++;
      if (written < max_out) {
        hm_stub_t *stub = &out[written++];
        stub->col_half = cand->col_half;
        stub->row_half = cand->row_half;
        stub->bend = cand->bend;
        stub->dt_bin = cand->dt_bin;
        stub->rt_bin = cand->rt_bin;
        stub->quality = (int)(entry & 0x7);
        stub->word = hm_stub_word(stub->col_half, stub->row_half, stub->bend, stub->dt_bin, stub->rt_bin,
                                  stub->quality);
      }
    }
  }

  free(cands);
  return written;
}

int hm_pair_exists(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt,
                   const hm_back_cfg_t *cfg, const hm_cand_t *cand) {
  int b, t;
  for (b = 0; b < nb; b++) {
    const hm_cluster_t *bc = &bottom[b];
    int r = bc->region;
    int bin = rt_bin(bc->time_min, cfg);
    if (!bottom_stored(bc, cfg) || bin < 0) continue;
    if (bc->col_half != cand->col_half || bc->row_half != cand->row_half || r != cand->region ||
        bin != cand->rt_bin || bc->width_class != cand->width_class)
      continue;
    for (t = 0; t < nt; t++) {
      const hm_cluster_t *tc = &top[t];
      int bend, dt;
      if (!top_stored(tc, cfg) || pair_abs(tc->region - r) > 1) continue;
      bend = tc->col_half - bc->col_half - cfg->region_offset[r];
      if (bend != cand->bend || pair_abs(bend) > cfg->bend_window) continue;
      if (pair_abs(tc->row_half - bc->row_half) > cfg->row_tolerance) continue;
      dt = tc->time_min - bc->time_min;
      if (dt < cfg->dt_min || dt > dt_max(cfg)) continue;
      if (((dt - cfg->dt_min) >> cfg->dt_shift) != cand->dt_bin) continue;
      return 1;
    }
  }
  return 0;
}

int hm_stub_possible(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt,
                     const hm_back_cfg_t *cfg, const unsigned long long table_words[2048],
                     const unsigned char table_double[2048], unsigned word) {
  int col_half = (int)(word >> 22) & 0x3FF;
  int row_half = (int)(word >> 13) & 0x1FF;
  int bend = (int)((word >> 8) & 0x1F) - (((word >> 12) & 1) ? 32 : 0);
  int dt_bin = (int)(word >> 5) & 7;
  int bin = (int)(word >> 3) & 3;
  int quality = (int)word & 7;
  int b, t;
  for (b = 0; b < nb; b++) {
    const hm_cluster_t *bc = &bottom[b];
    int r = bc->region;
    if (!bottom_stored(bc, cfg) || bc->col_half != col_half || bc->row_half != row_half) continue;
    if (rt_bin(bc->time_min, cfg) != bin) continue;
    for (t = 0; t < nt; t++) {
      const hm_cluster_t *tc = &top[t];
      int dt;
      unsigned address, entry;
      if (!top_stored(tc, cfg) || pair_abs(tc->region - r) > 1) continue;
      if (tc->col_half - bc->col_half - cfg->region_offset[r] != bend || pair_abs(bend) > cfg->bend_window) continue;
      if (pair_abs(tc->row_half - bc->row_half) > cfg->row_tolerance) continue;
      dt = tc->time_min - bc->time_min;
      if (dt < cfg->dt_min || dt > dt_max(cfg) || ((dt - cfg->dt_min) >> cfg->dt_shift) != dt_bin) continue;
      address = ((unsigned)r << 12) | ((unsigned)(bend & 0x1f) << 7) | ((unsigned)dt_bin << 4) |
                ((unsigned)bin << 2) | (unsigned)bc->width_class;
      if (table_double && table_double[address >> 4]) {
        entry = (unsigned)cfg->default_decision & 0xf;
      } else {
        entry = (unsigned)(table_words[address >> 4] >> (4 * (address & 0xf))) & 0xf;
      }
      if ((entry & 8) && (int)(entry & 7) == quality) return 1;
    }
  }
  return 0;
}

/* Stored clusters of one layer and region */
static int region_count(const hm_cluster_t *clusters, int count, int layer, int region, const hm_back_cfg_t *cfg) {
  int stored = 0;
  for (int index = 0; index < count; index++) {
    if (clusters[index].region == region && hm_cluster_stored(&clusters[index], layer, cfg)) stored++;
  }
  return stored;
}

void hm_store_reads(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt, int layer, int index,
                    const hm_back_cfg_t *cfg, int *sure, int *possible) {
  const hm_cluster_t *cluster = layer == 0 ? &bottom[index] : &top[index];
  int region = cluster->region;
  /* Past the capacity of a region the stored clusters depend on arrival order */
  int own_full = layer == 0 ? region_count(bottom, nb, 0, region, cfg) > HM_REGION_CAPACITY
                            : region_count(top, nt, 1, region, cfg) > HM_REGION_CAPACITY;
  *sure = 0;
  *possible = 0;
  if (!hm_cluster_stored(cluster, layer, cfg)) return;

  /* A bottom is read once, by its own lane */
  if (layer == 0) {
    *possible = 1;
    *sure = !own_full;
    return;
  }

  for (int lane = region - 1; lane <= region + 1; lane++) {
    int has_bottom = 0, must_read = 0;
    if (lane < 0 || lane >= HM_REGIONS) continue;
    for (int b = 0; b < nb; b++) {
      const hm_cluster_t *bc = &bottom[b];
      if (bc->region != lane || !bottom_stored(bc, cfg)) continue;
      has_bottom = 1;
      if (pair_abs(cluster->col_half - bc->col_half - cfg->region_offset[lane]) <= cfg->bend_window) must_read = 1;
    }
    if (own_full || region_count(bottom, nb, 0, lane, cfg) > HM_REGION_CAPACITY) must_read = 0;
    *possible += has_bottom;
    *sure += must_read;
  }
}

int hm_cluster_pairs(const hm_cluster_t *bottom, int nb, const hm_cluster_t *top, int nt,
                     const hm_back_cfg_t *cfg, int layer, int index) {
  int pairs = 0;
  for (int b = 0; b < nb; b++) {
    const hm_cluster_t *bc = &bottom[b];
    int r = bc->region;
    if (layer == 0 && b != index) continue;
    if (!bottom_stored(bc, cfg) || rt_bin(bc->time_min, cfg) < 0) continue;
    for (int t = 0; t < nt; t++) {
      const hm_cluster_t *tc = &top[t];
      int dt;
      if (layer == 1 && t != index) continue;
      if (!top_stored(tc, cfg) || pair_abs(tc->region - r) > 1) continue;
      if (pair_abs(tc->col_half - bc->col_half - cfg->region_offset[r]) > cfg->bend_window) continue;
      if (pair_abs(tc->row_half - bc->row_half) > cfg->row_tolerance) continue;
      dt = tc->time_min - bc->time_min;
      if (dt < cfg->dt_min || dt > dt_max(cfg)) continue;
      pairs++;
    }
  }
  return pairs;
}
