/* Clustering reference model */
#include "hsl_model_cluster.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_HITS_PER_BUS 4096
#define MAX_CLUSTERS (HM_BUSES * MAX_HITS_PER_BUS)

/* Per-bus cluster under construction */
typedef struct {
  int parent;      /* union-find over hits of one bus */
  int overflow;
} bus_hit_t;

typedef struct {
  int col_min, col_max, row_min, row_max;
  int time_min, tot_sum;
  int last_col, last_row;  /* close point: last column and its largest row */
  int penult_row;          /* largest row in the column before the bus's last, or -1 */
  int open;
  int overflow;
} bus_cluster_t;

typedef struct {
  int first, last, time, fragment;
} run_t;

/* Fragment store error planted for the next layer clustered */
static int frag_boundary = -1, frag_side, frag_row, frag_kind;
static int frag_singles, frag_doubles;

void hm_cluster_set_frag_error(int boundary, int side, int row, int kind) {
  frag_boundary = kind ? boundary : -1;
  frag_side = side;
  frag_row = row;
  frag_kind = kind;
}

void hm_cluster_frag_counts(int *singles, int *doubles) {
  *singles = frag_singles;
  *doubles = frag_doubles;
}

/* Edge-column store errors planted for the next layer clustered */
#define EDGE_ERRORS_MAX 16
#define EDGE_GROUP_ROWS 4
#define EDGE_GROUPS (HM_ROWS / EDGE_GROUP_ROWS)

static struct {
  int bus, last, group, kind;
} edge_errors[EDGE_ERRORS_MAX];
static int edge_error_count;
static int edge_singles, edge_doubles;

void hm_cluster_add_edge_error(int bus, int last, int group, int kind) {
  if (edge_error_count == EDGE_ERRORS_MAX) {
    fprintf(stderr, "hm_cluster_add_edge_error: more than %d errors in one layer\n", EDGE_ERRORS_MAX);
    return;
  }
  edge_errors[edge_error_count].bus = bus;
  edge_errors[edge_error_count].last = last ? 1 : 0;
  edge_errors[edge_error_count].group = group;
  edge_errors[edge_error_count].kind = kind;
  edge_error_count++;
}

void hm_cluster_clear_edge_errors(void) { edge_error_count = 0; }

void hm_cluster_edge_counts(int *singles, int *doubles) {
  *singles = edge_singles;
  *doubles = edge_doubles;
}

/* Read the edge-column words of one boundary column in row order and count their errors. Only groups
   with a hit have a word. Returns the first row taken as empty: the top row of the first word read with
   a double error, whose later words are not read, or HM_ROWS. */
static int edge_column_limit(const hm_hit_t *hits, int nhits, int bus, int last, int column) {
  unsigned char has_hit[EDGE_GROUPS];
  int single[EDGE_GROUPS], double_error[EDGE_GROUPS];
  int group, i;

  memset(has_hit, 0, sizeof has_hit);
  memset(single, 0, sizeof single);
  memset(double_error, 0, sizeof double_error);
  for (i = 0; i < nhits; i++) {
    if (hits[i].col == column && hits[i].row >= 0 && hits[i].row < HM_ROWS) {
      has_hit[hits[i].row / EDGE_GROUP_ROWS] = 1;
    }
  }
  for (i = 0; i < edge_error_count; i++) {
    if (edge_errors[i].bus != bus || edge_errors[i].last != last) continue;
    if (edge_errors[i].group < 0 || edge_errors[i].group >= EDGE_GROUPS) continue;
    if (edge_errors[i].kind == 2) double_error[edge_errors[i].group] = 1;
    else if (edge_errors[i].kind == 1) single[edge_errors[i].group] = 1;
  }
  for (group = 0; group < EDGE_GROUPS; group++) {
    if (!has_hit[group]) continue;
    if (double_error[group]) {
      edge_doubles++;
      return group * EDGE_GROUP_ROWS;
    }
    if (single[group]) edge_singles++;
  }
  return HM_ROWS;
}

static int find_root(int *parent, int index) {
  while (parent[index] != index) {
    parent[index] = parent[parent[index]];
    index = parent[index];
  }
  return index;
}

static int saturate_tot(int sum) { return sum > 255 ? 255 : sum; }

static int abs_int(int value) { return value < 0 ? -value : value; }

void hm_cluster_finish(hm_cluster_t *cluster) {
  int columns = cluster->col_max - cluster->col_min + 1;
  int rows = cluster->row_max - cluster->row_min + 1;
  int region_first_col;
  cluster->col_half = cluster->col_min + cluster->col_max;
  cluster->row_half = cluster->row_min + cluster->row_max;
  cluster->width_class = (columns > 4 ? 4 : columns) - 1;
  cluster->wide = columns > 4 || rows > 4;
  cluster->region = cluster->col_half >> 7;
  region_first_col = cluster->region * HM_COLS_PER_BUS;
  cluster->edge = !cluster->overflow && cluster->col_min <= region_first_col &&
                  region_first_col <= cluster->col_max;
}

/* A position is after another in column-then-row order */
static int position_after(int col, int row, int ref_col, int ref_row) {
  return col > ref_col || (col == ref_col && row > ref_row);
}

/* Cluster one bus. Fills the per-hit cluster index (into clusters) and the
   clusters themselves; returns the number of clusters. */
static int cluster_bus(int bus, const hm_hit_t *hits, int nhits, int toa_window,
                       int *hit_cluster, bus_cluster_t *clusters, int *open_max, int *closed_neighbours) {
  static int grid[HM_COLS_PER_BUS][HM_ROWS];
  static int parent[MAX_HITS_PER_BUS];
  static int hit_overflow[MAX_HITS_PER_BUS];
  static bus_cluster_t box[MAX_HITS_PER_BUS];  /* indexed by root hit */
  static int open_roots[MAX_HITS_PER_BUS];
  static int absorbed_col[MAX_HITS_PER_BUS]; /* column of the merge that absorbed each taken entry */
  int open_count = 0;
  int absorbed_count = 0;
  int bus_first = bus * HM_COLS_PER_BUS;
  int bus_last = bus_first + HM_COLS_PER_BUS - 1;
  int count = 0;
  int i, k;

  memset(grid, 0xff, sizeof grid);
  *open_max = 0;

  for (i = 0; i < nhits; i++) {
    const hm_hit_t *hit = &hits[i];
    int local = hit->col - bus_first;
    int neighbour_roots[4];
    int neighbours = 0;
    int n, root;

    if (local < 0 || local >= HM_COLS_PER_BUS || hit->row < 0 || hit->row >= HM_ROWS) {
      fprintf(stderr, "hm_cluster_layer: bus %d hit (%d, %d) outside the bus\n", bus, hit->col, hit->row);
      continue;
    }
    if (i > 0 && !position_after(hit->col, hit->row, hits[i - 1].col, hits[i - 1].row)) {
      fprintf(stderr, "hm_cluster_layer: bus %d hit %d (%d, %d) out of order\n", bus, i, hit->col, hit->row);
    }

    /* Close clusters the sweep has passed */
    for (k = 0; k < open_count;) {
      bus_cluster_t *cluster = &box[open_roots[k]];
      int close_col = cluster->last_col;
      int close_row = cluster->last_row;
      if (cluster->last_col == bus_last) {
        /* A later hit of the last column can still touch the column before it */
        if (cluster->penult_row > close_row) close_row = cluster->penult_row;
      } else {
        close_col++;
      }
      if (position_after(hit->col, hit->row, close_col, close_row + 1)) {
        cluster->open = 0;
        open_roots[k] = open_roots[--open_count];
      } else {
        k++;
      }
    }

    /* Release absorbed entries from the second column after their merge */
    for (k = 0; k < absorbed_count;) {
      if (hit->col >= absorbed_col[k] + 2) {
        absorbed_col[k] = absorbed_col[--absorbed_count];
      } else {
        k++;
      }
    }

    /* Collect earlier neighbours within the ToA window */
    {
      static const int offsets[4][2] = {{-1, -1}, {-1, 0}, {-1, 1}, {0, -1}};
      for (n = 0; n < 4; n++) {
        int col = local + offsets[n][0];
        int row = hit->row + offsets[n][1];
        int other;
        if (col < 0 || row < 0 || row >= HM_ROWS) continue;
        other = grid[col][row];
        if (other < 0 || hit_overflow[other]) continue;
        if (abs_int(hits[other].time - hit->time) > toa_window) continue;
        root = find_root(parent, other);
        /* The close rule keeps every cluster this hit touches open, so a link to a closed one is a
           model fault; it is counted for the testbench to check and the hit starts a new cluster */
        if (!box[root].open) {
          (*closed_neighbours)++;
          continue;
        }
        neighbour_roots[neighbours++] = root;
      }
    }

    grid[local][hit->row] = i;
    parent[i] = i;
    hit_overflow[i] = 0;

    if (neighbours == 0) {
      bus_cluster_t *cluster = &box[i];
      cluster->col_min = cluster->col_max = hit->col;
      cluster->row_min = cluster->row_max = hit->row;
      cluster->time_min = hit->time;
      cluster->tot_sum = saturate_tot(hit->tot);
      cluster->last_col = hit->col;
      cluster->last_row = hit->row;
      cluster->penult_row = hit->col == bus_last - 1 ? hit->row : -1;
      cluster->overflow = 0;
      if (open_count + absorbed_count >= HM_OPEN_LIMIT) {
        /* Table full: leave as a one-pixel overflow cluster */
        hit_overflow[i] = 1;
        cluster->overflow = 1;
        cluster->open = 0;
      } else {
        cluster->open = 1;
        open_roots[open_count++] = i;
      }
    } else {
      /* Join the first neighbour's cluster and merge the others into it */
      int target = neighbour_roots[0];
      bus_cluster_t *cluster = &box[target];
      for (n = 1; n < neighbours; n++) {
        int other = find_root(parent, neighbour_roots[n]);
        bus_cluster_t *merged;
        if (other == target) continue;
        merged = &box[other];
        if (merged->col_min < cluster->col_min) cluster->col_min = merged->col_min;
        if (merged->col_max > cluster->col_max) cluster->col_max = merged->col_max;
        if (merged->row_min < cluster->row_min) cluster->row_min = merged->row_min;
        if (merged->row_max > cluster->row_max) cluster->row_max = merged->row_max;
        if (merged->time_min < cluster->time_min) cluster->time_min = merged->time_min;
        if (merged->penult_row > cluster->penult_row) cluster->penult_row = merged->penult_row;
        cluster->tot_sum = saturate_tot(cluster->tot_sum + merged->tot_sum);
        if (merged->last_col > cluster->last_col ||
            (merged->last_col == cluster->last_col && merged->last_row > cluster->last_row)) {
          cluster->last_col = merged->last_col;
          cluster->last_row = merged->last_row;
        }
        merged->open = 0;
        for (k = 0; k < open_count; k++) {
          if (open_roots[k] == other) {
            open_roots[k] = open_roots[--open_count];
            break;
          }
        }
        /* The absorbed cluster's entry stays taken through the next column */
        absorbed_col[absorbed_count++] = hit->col;
        parent[other] = target;
      }
      parent[i] = target;
      if (hit->col < cluster->col_min) cluster->col_min = hit->col;
      if (hit->col > cluster->col_max) cluster->col_max = hit->col;
      if (hit->row < cluster->row_min) cluster->row_min = hit->row;
      if (hit->row > cluster->row_max) cluster->row_max = hit->row;
      if (hit->time < cluster->time_min) cluster->time_min = hit->time;
      if (hit->col == bus_last - 1 && hit->row > cluster->penult_row) cluster->penult_row = hit->row;
      cluster->tot_sum = saturate_tot(cluster->tot_sum + hit->tot);
      if (position_after(hit->col, hit->row, cluster->last_col, cluster->last_row)) {
        cluster->last_col = hit->col;
        cluster->last_row = hit->row;
      }
    }

    if (open_count + absorbed_count > *open_max) *open_max = open_count + absorbed_count;
  }

  /* Number the clusters of this bus */
  {
    static int root_index[MAX_HITS_PER_BUS];
    for (i = 0; i < nhits; i++) root_index[i] = -1;
    for (i = 0; i < nhits; i++) {
      int local = hits[i].col - bus_first;
      if (local < 0 || local >= HM_COLS_PER_BUS) {
        hit_cluster[i] = -1;
        continue;
      }
      int root = find_root(parent, i);
      if (root_index[root] < 0) {
        root_index[root] = count;
        clusters[count] = box[root];
        clusters[count].open = 0;
        count++;
      }
      hit_cluster[i] = root_index[root];
    }
  }
  return count;
}

/* Runs of one bus's boundary column, in row order */
static int boundary_runs(const hm_hit_t *hits, int nhits, const int *hit_cluster, const int *cluster_base,
                         const bus_cluster_t *clusters, int column, int row_limit, run_t *runs) {
  int count = 0;
  int i;
  for (i = 0; i < nhits; i++) {
    int fragment;
    if (hits[i].col != column || hit_cluster[i] < 0 || hits[i].row >= row_limit) continue;
    if (clusters[hit_cluster[i]].overflow) continue;
    fragment = *cluster_base + hit_cluster[i];
    if (count > 0 && runs[count - 1].fragment == fragment && runs[count - 1].last + 1 == hits[i].row) {
      runs[count - 1].last = hits[i].row;
      if (hits[i].time < runs[count - 1].time) runs[count - 1].time = hits[i].time;
    } else {
      runs[count].first = runs[count].last = hits[i].row;
      runs[count].time = hits[i].time;
      runs[count].fragment = fragment;
      count++;
    }
  }
  return count;
}

int hm_cluster_layer(const hm_hit_t *const hits[8], const int nhits[8], int toa_window,
                     hm_cluster_t *out, int max_out, hm_cluster_stats_t *stats) {
  static bus_cluster_t bus_clusters[HM_BUSES][MAX_HITS_PER_BUS];
  static int hit_cluster[HM_BUSES][MAX_HITS_PER_BUS];
  static int cluster_count[HM_BUSES];
  static int cluster_base[HM_BUSES];
  static int parent[MAX_CLUSTERS];
  static int wide_fragment[MAX_CLUSTERS];
  static hm_cluster_t merged[MAX_CLUSTERS];
  static int output_index[MAX_CLUSTERS];
  static run_t left_runs[HM_ROWS], right_runs[HM_ROWS];
  static unsigned char merged_here[MAX_CLUSTERS];
  static unsigned char dropped[MAX_CLUSTERS];
  int total = 0;
  int written = 0;
  int bus, i;

  memset(stats, 0, sizeof *stats);
  frag_singles = frag_doubles = 0;
  edge_singles = edge_doubles = 0;

  /* Cluster every bus on its own */
  for (bus = 0; bus < HM_BUSES; bus++) {
    int open_max = 0;
    int n = nhits[bus];
    if (n > MAX_HITS_PER_BUS) n = MAX_HITS_PER_BUS;
    cluster_count[bus] = cluster_bus(bus, hits[bus], n, toa_window, hit_cluster[bus], bus_clusters[bus],
                                     &open_max, &stats->closed_neighbours);
    cluster_base[bus] = total;
    stats->open_max_bus[bus] = open_max;
    if (open_max > stats->open_max) stats->open_max = open_max;
    for (i = 0; i < cluster_count[bus]; i++) {
      const bus_cluster_t *source = &bus_clusters[bus][i];
      int columns = source->col_max - source->col_min + 1;
      int rows = source->row_max - source->row_min + 1;
      parent[total + i] = total + i;
      wide_fragment[total + i] = columns > 4 || rows > 4;
      if (source->overflow) stats->table_full_clusters++;
    }
    total += cluster_count[bus];
  }

  memset(dropped, 0, (size_t)total);

  /* Merge fragments across the seven inner boundaries */
  for (bus = 1; bus < HM_BUSES; bus++) {
    int boundary_col = bus * HM_COLS_PER_BUS;
    /* A double error in an edge-column word empties its rows and every later row of that column */
    int left_limit = edge_column_limit(hits[bus - 1], nhits[bus - 1], bus - 1, 1, boundary_col - 1);
    int right_limit = edge_column_limit(hits[bus], nhits[bus], bus, 0, boundary_col);
    int nleft = boundary_runs(hits[bus - 1], nhits[bus - 1], hit_cluster[bus - 1], &cluster_base[bus - 1],
                              bus_clusters[bus - 1], boundary_col - 1, left_limit, left_runs);
    int nright = boundary_runs(hits[bus], nhits[bus], hit_cluster[bus], &cluster_base[bus],
                               bus_clusters[bus], boundary_col, right_limit, right_runs);
    int left = 0, right = 0;
    int planted = -1, planted_read = 0, poisoned = -1;
    memset(merged_here, 0, (size_t)total);
    /* The planted run: the run of the chosen side that holds the row */
    if (frag_boundary == bus) {
      const run_t *runs = frag_side ? right_runs : left_runs;
      int nruns = frag_side ? nright : nleft;
      for (i = 0; i < nruns; i++) {
        if (runs[i].first <= frag_row && frag_row <= runs[i].last) planted = i;
      }
    }
    while (left < nleft && right < nright) {
      const run_t *l = &left_runs[left];
      const run_t *r = &right_runs[right];
      int overlap = l->first <= r->last + 1 && r->first <= l->last + 1;
      int in_time = abs_int(l->time - r->time) <= toa_window;
      /* The planted word is read when the walk reaches its run */
      if (planted >= 0 && !planted_read && (frag_side ? right : left) == planted) {
        int fragment = (frag_side ? r : l)->fragment;
        planted_read = 1;
        if (frag_kind == 1) {
          frag_singles++;
        } else {
          frag_doubles++;
          poisoned = fragment;
          if (!merged_here[fragment]) dropped[fragment] = 1;
        }
      }
      if (overlap && in_time && !wide_fragment[l->fragment] && !wide_fragment[r->fragment] &&
          !merged_here[l->fragment] && !merged_here[r->fragment] && l->fragment != poisoned &&
          r->fragment != poisoned) {
        int a = find_root(parent, l->fragment);
        int b = find_root(parent, r->fragment);
        merged_here[l->fragment] = 1;
        merged_here[r->fragment] = 1;
        if (a != b) parent[b] = a;
        stats->fragments_merged++;
      }
      if (l->last < r->last) {
        left++;
      } else if (r->last < l->last) {
        right++;
      } else {
        left++;
        right++;
      }
    }

    /* A fragment with a hit in the emptied rows is never passed, so it leaves only if it merged here */
    for (int side = 0; side < 2; side++) {
      int side_bus = side ? bus : bus - 1;
      int limit = side ? right_limit : left_limit;
      int column = side ? boundary_col : boundary_col - 1;
      if (limit >= HM_ROWS) continue;
      for (i = 0; i < nhits[side_bus] && i < MAX_HITS_PER_BUS; i++) {
        const hm_hit_t *hit = &hits[side_bus][i];
        int local_cluster = hit_cluster[side_bus][i];
        int fragment;
        if (hit->col != column || hit->row < limit || local_cluster < 0) continue;
        if (bus_clusters[side_bus][local_cluster].overflow) continue;
        fragment = cluster_base[side_bus] + local_cluster;
        if (!merged_here[fragment]) dropped[fragment] = 1;
      }
    }
  }

  /* Gather the merged clusters */
  for (i = 0; i < total; i++) output_index[i] = -1;
  for (bus = 0; bus < HM_BUSES; bus++) {
    for (i = 0; i < cluster_count[bus]; i++) {
      const bus_cluster_t *source = &bus_clusters[bus][i];
      int root = find_root(parent, cluster_base[bus] + i);
      hm_cluster_t *cluster;
      if (dropped[cluster_base[bus] + i]) continue;
      if (output_index[root] < 0) {
        output_index[root] = stats->clusters++;
        cluster = &merged[output_index[root]];
        cluster->col_min = source->col_min;
        cluster->col_max = source->col_max;
        cluster->row_min = source->row_min;
        cluster->row_max = source->row_max;
        cluster->time_min = source->time_min;
        cluster->tot_sum = source->tot_sum;
        cluster->overflow = source->overflow;
        continue;
      }
      cluster = &merged[output_index[root]];
      if (source->col_min < cluster->col_min) cluster->col_min = source->col_min;
      if (source->col_max > cluster->col_max) cluster->col_max = source->col_max;
      if (source->row_min < cluster->row_min) cluster->row_min = source->row_min;
      if (source->row_max > cluster->row_max) cluster->row_max = source->row_max;
      if (source->time_min < cluster->time_min) cluster->time_min = source->time_min;
      cluster->tot_sum = saturate_tot(cluster->tot_sum + source->tot_sum);
    }
  }

  for (i = 0; i < stats->clusters; i++) {
    hm_cluster_finish(&merged[i]);
    if (merged[i].wide) stats->wide_clusters++;
    if (written < max_out) out[written++] = merged[i];
  }
  return written;
}
