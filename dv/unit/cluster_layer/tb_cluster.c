/* Cluster layer testbench stimulus and checks */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/hsl_model_cluster.c"

#ifdef __cplusplus
extern "C" {
#endif

#define SLOTS 8
#define MAX_BUS_HITS 512
#define MAX_LAYER_CLUSTERS (HM_BUSES * MAX_BUS_HITS)
#define MAX_REPORTED 12

enum {
  KIND_RANDOM = 0,
  KIND_FULL_LOAD,
  KIND_ISOLATED,
  KIND_COLUMN_ISOLATED,
  KIND_HOT_SAME,
  KIND_HOT_ALTERNATE,
  KIND_SHAPES,
  KIND_TOA_PAIRS,
  KIND_FIRST_LAST,
  KIND_BOUNDARY,
  KIND_REVIEW_CASE3,
  KIND_REVIEW_CASE3_SHORT,
  KIND_MID_COLUMN,
  KIND_EMPTY,
  KIND_BOUNDARY_DENSE,
  KIND_LAST_COLUMN_SPLIT,
  KIND_SHORT_MERGE,
  KIND_STALE_ROWS,
  KIND_TABLE_CLOSES,
  KIND_MERGE_CHAIN,
  KIND_COMB_EIGHT,
  KIND_HOT_COLUMNS,
  KIND_HOT_EDGE_SPLIT,
  KIND_BOTH_EDGES,
  KIND_ABSORBED_FULL,
  KIND_MERGE_LADDER,
  KIND_BOUNDARY_CHAINS,
  KIND_BOUNDARY_RUNS_RANDOM,
  KIND_EDGE_COLUMNS_SPLIT,
  KIND_TABLE_FLUSH,
  KIND_FRAGMENT_LINKS,
  KIND_TABLE_FULL_LAST_HIT
};

typedef struct {
  int region, col_half, row_half, width_class, time_min, tot_sum, wide, overflow, edge;
  int matched;
} record_t;

typedef struct {
  hm_hit_t hits[HM_BUSES][MAX_BUS_HITS];
  int nhits[HM_BUSES];
  hm_cluster_t model[MAX_LAYER_CLUSTERS];
  int nmodel;
  hm_cluster_stats_t stats;
  record_t dut[MAX_LAYER_CLUSTERS + 64];
  int ndut;
} crossing_t;

static crossing_t crossings[SLOTS];
static unsigned long long rng_state = 1;

/* Pixel grid of one layer while a crossing is built */
static int grid_time[512][256];
static int grid_tot[512][256];

static unsigned rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (unsigned)(rng_state >> 11);
}

static int rng_range(int low, int high) { return low + (int)(rng() % (unsigned)(high - low + 1)); }

static void grid_clear(void) { memset(grid_time, 0xff, sizeof grid_time); }

static void grid_put(int col, int row, int time, int tot) {
  if (col < 0 || col > 511 || row < 0 || row > 255) return;
  if (time < 0) time = 0;
  if (time > 255) time = 255;
  grid_time[col][row] = time;
  grid_tot[col][row] = tot;
}

static void grid_blob(int col, int row, int cols, int rows, int time, int spread, int fill_percent) {
  int c, r;
  for (c = col; c < col + cols; c++) {
    for (r = row; r < row + rows; r++) {
      if (rng_range(1, 100) <= fill_percent) grid_put(c, r, time + rng_range(0, spread), rng_range(1, 31));
    }
  }
}

/* Copy the grid into per-bus hit lists in column-then-row order */
static void grid_to_buses(crossing_t *crossing, int cap) {
  int bus, c, r;
  for (bus = 0; bus < HM_BUSES; bus++) {
    crossing->nhits[bus] = 0;
    for (c = bus * HM_COLS_PER_BUS; c < (bus + 1) * HM_COLS_PER_BUS; c++) {
      for (r = 0; r < 256; r++) {
        if (grid_time[c][r] < 0 || crossing->nhits[bus] >= cap) continue;
        crossing->hits[bus][crossing->nhits[bus]++] = (hm_hit_t){c, r, grid_time[c][r], grid_tot[c][r]};
      }
    }
  }
}

static int bus_count(int bus) {
  int c, r, n = 0;
  for (c = bus * HM_COLS_PER_BUS; c < (bus + 1) * HM_COLS_PER_BUS; c++)
    for (r = 0; r < 256; r++) n += grid_time[c][r] >= 0;
  return n;
}

/* Signal, background, noise and boundary clusters */
static void make_random(int budget) {
  int placed = 0;
  while (placed < budget) {
    int choice = rng_range(0, 99);
    int col = rng_range(0, 511), row = rng_range(0, 255);
    if (choice < 35) {
      grid_blob(col, row, rng_range(1, 3), rng_range(1, 3), rng_range(20, 40), 2, 90);
      placed += 4;
    } else if (choice < 55) {
      grid_blob(col, row, rng_range(1, 7), rng_range(1, 9), rng_range(0, 255), 6, 70);
      placed += 12;
    } else if (choice < 70) {
      int boundary = rng_range(0, 8) * HM_COLS_PER_BUS;
      grid_blob(boundary - rng_range(1, 3), row, rng_range(2, 5), rng_range(1, 5), rng_range(10, 60), 5, 80);
      placed += 8;
    } else {
      grid_put(col, row, rng_range(0, 255), rng_range(1, 31));
      placed += 1;
    }
  }
}

/* Every bus carries exactly 512 hits */
static void make_full_load(crossing_t *crossing) {
  int bus, filled;
  do {
    make_random(200);
    filled = 1;
    for (bus = 0; bus < HM_BUSES; bus++) filled &= bus_count(bus) >= MAX_BUS_HITS;
  } while (!filled);
  grid_to_buses(crossing, MAX_BUS_HITS);
}

static void make_shapes(void) {
  int base;
  for (base = 0; base < 512; base += 64) {
    int c = base + 8;
    int t = rng_range(10, 100);
    /* U: two legs joined at the bottom column */
    grid_put(c, 10, t, 3); grid_put(c, 13, t, 3);
    grid_put(c + 1, 10, t, 3); grid_put(c + 1, 13, t, 3);
    grid_put(c + 2, 11, t, 3); grid_put(c + 2, 12, t, 3);
    /* V: two arms meeting in a later column */
    grid_put(c, 30, t, 2); grid_put(c, 34, t, 2);
    grid_put(c + 1, 31, t, 2); grid_put(c + 1, 33, t, 2);
    grid_put(c + 2, 32, t, 2);
    /* N: down, diagonal, down */
    grid_put(c, 50, t, 4); grid_put(c, 51, t, 4); grid_put(c, 52, t, 4);
    grid_put(c + 1, 51, t, 4);
    grid_put(c + 2, 50, t, 4); grid_put(c + 2, 51, t, 4); grid_put(c + 2, 52, t, 4);
    /* Comb: five teeth joined by one hit row in the next column */
    {
      int r;
      for (r = 70; r < 80; r += 2) grid_put(c, r, t, 1);
      for (r = 70; r < 79; r++) grid_put(c + 1, r, t, 1);
    }
    /* Comb joined late: teeth in one column, then a diagonal bridge */
    grid_put(c + 10, 100, t, 5); grid_put(c + 10, 102, t, 5); grid_put(c + 10, 104, t, 5);
    grid_put(c + 11, 101, t, 5); grid_put(c + 11, 103, t, 5);
    /* Inverted U: merge found by the top of the second column */
    grid_put(c + 20, 140, t, 2); grid_put(c + 20, 141, t, 2); grid_put(c + 20, 142, t, 2);
    grid_put(c + 21, 139, t, 2); grid_put(c + 21, 143, t, 2);
    /* Staircase across four columns */
    grid_put(c + 30, 200, t, 1); grid_put(c + 31, 201, t, 1); grid_put(c + 32, 202, t, 1);
    grid_put(c + 33, 203, t, 1);
    /* Five-column wide line */
    grid_blob(c + 40, 220, 5, 1, t, 0, 100);
  }
}

static void make_toa_pairs(void) {
  int bus, k;
  for (bus = 0; bus < HM_BUSES; bus++) {
    for (k = 0; k < 12; k++) {
      int c = bus * HM_COLS_PER_BUS + 4 + 4 * k;
      int t = rng_range(20, 200);
      int delta = k - 2;
      /* Vertical, horizontal and diagonal pairs at time difference delta */
      grid_put(c, 10, t, 1); grid_put(c, 11, t + delta, 1);
      grid_put(c, 40, t, 1); grid_put(c + 1, 40, t + delta, 1);
      grid_put(c, 70, t + delta, 1); grid_put(c + 1, 71, t, 1);
      /* Chain where only the middle hit links both ends */
      grid_put(c, 100, t, 1); grid_put(c + 1, 101, t + delta / 2, 1); grid_put(c + 2, 102, t + delta, 1);
    }
  }
}

static void make_first_last(void) {
  int bus;
  for (bus = 0; bus < HM_BUSES; bus++) {
    int first = bus * HM_COLS_PER_BUS, last = first + HM_COLS_PER_BUS - 1;
    int r;
    for (r = 0; r < 256; r += 9) {
      grid_put(first, r, 30, 2);
      grid_put(last, r + 3, 30, 2);
    }
    grid_put(first + 1, 20, 31, 2);
    grid_put(last - 1, 40, 31, 2);
    grid_put(first, 255, 5, 1);
    grid_put(last, 255, 5, 1);
    grid_put(first, 0, 5, 1);
  }
}

static void make_boundary(void) {
  int bus;
  for (bus = 1; bus < HM_BUSES; bus++) {
    int left = bus * HM_COLS_PER_BUS - 1, right = left + 1;
    int t = rng_range(10, 60);
    /* Simple pair, diagonal touch, no touch */
    grid_put(left, 5, t, 3); grid_put(right, 5, t, 3);
    grid_put(left, 20, t, 3); grid_put(right, 21, t, 3);
    grid_put(left, 30, t, 3); grid_put(right, 32, t, 3);
    /* Out of time */
    grid_put(left, 40, t, 3); grid_put(right, 40, t + 9, 3);
    /* One left run against two right fragments: only the first merges */
    grid_put(left, 60, t, 2); grid_put(left, 61, t, 2); grid_put(left, 62, t, 2); grid_put(left, 63, t, 2);
    grid_put(right, 60, t, 2); grid_put(right, 63, t, 2);
    /* Left fragment with two runs joined one column earlier (U), right fragment under the second run.
       At five rows the U is wide and never merges */
    grid_put(left - 1, 80, t, 1); grid_put(left - 1, 81, t, 1); grid_put(left - 1, 82, t, 1);
    grid_put(left - 1, 83, t, 1); grid_put(left - 1, 84, t, 1);
    grid_put(left, 80, t, 1); grid_put(left, 84, t, 1);
    grid_put(right, 84, t, 1);
    /* The same U four rows tall, which stays narrow and merges through its second run */
    grid_put(left - 1, 90, t, 1); grid_put(left - 1, 91, t, 1); grid_put(left - 1, 92, t, 1);
    grid_put(left - 1, 93, t, 1);
    grid_put(left, 90, t, 1); grid_put(left, 93, t, 1);
    grid_put(right, 93, t, 1);
    /* Wide fragment never merges */
    grid_blob(left, 100, 1, 6, t, 0, 100);
    grid_put(right, 102, t, 1);
    /* Two fragments that together would be wide: merge, result wide */
    grid_blob(left - 2, 130, 3, 1, t, 0, 100);
    grid_blob(right, 130, 3, 1, t, 0, 100);
    /* Runs with the earliest time deep in the run */
    grid_put(left, 160, t + 8, 1); grid_put(left, 161, t + 8, 1); grid_put(left, 162, t, 1);
    grid_put(right, 160, t + 3, 1);
    /* Equal last rows advance both pointers, so the touching runs after them are never paired */
    grid_put(left, 170, t, 1); grid_put(left, 171, t, 1); grid_put(left, 172, t, 1);
    grid_put(right, 170, t + 9, 1); grid_put(right, 171, t + 9, 1); grid_put(right, 172, t + 9, 1);
    grid_put(right, 173, t, 1); grid_put(right, 174, t, 1);
    grid_put(left, 180, t + 9, 1); grid_put(left, 181, t + 9, 1);
    grid_put(left, 182, t, 1);
    grid_put(right, 180, t, 1); grid_put(right, 181, t, 1);
    /* Chain across several boundaries on a row, to join buses transitively */
    grid_put(left, 200, t, 1); grid_put(right, 200, t, 1);
  }
  /* Make bus 1 a full-width single-row line so row 200 links buses 0 to 2 */
  {
    int c;
    for (c = 64; c < 128; c++) grid_put(c, 230, 50, 1);
    grid_put(63, 230, 50, 1);
    grid_put(128, 230, 50, 1);
  }
}

static void make_review_case3(int first_row) {
  int r;
  grid_put(63, 200, 40, 4);
  for (r = first_row; r <= 200; r += 2) grid_put(64, r, 40, 4);
}

/* Dense boundary columns with alternating rows on both sides */
static void make_boundary_dense(int variant) {
  int bus, r;
  if (variant == 0) {
    for (bus = 1; bus < HM_BUSES; bus++) {
      for (r = 0; r < 256; r += 2) {
        grid_put(bus * HM_COLS_PER_BUS - 1, r, 30 + (r & 4), 1);
        grid_put(bus * HM_COLS_PER_BUS, r + 1 < 256 ? r + 1 : r, 30, 1);
      }
    }
    return;
  }
  /* Variants 1 and 2: last columns every second row, first columns every fourth row, so the first-column
     runs reach the bottom row and are walked until the merge ends. Variant 2 also fills the last column
     of the last bus. */
  for (bus = 0; bus < HM_BUSES; bus++) {
    for (r = 0; r < 256; r += 2) {
      if (bus < HM_BUSES - 1 || variant == 2) grid_put((bus + 1) * HM_COLS_PER_BUS - 1, r, variant == 1 ? 100 : 90, 1);
      if (bus > 0 && (r & 2) == 0) grid_put(bus * HM_COLS_PER_BUS, r, variant == 1 ? 100 : 90, 1);
    }
  }
}

/* Rows of the stale-row groups: group g of a bus, probe p */
static int stale_row(int group, int probe) { return 12 + 40 * probe + group % 4; }

/* Hits at one row two columns apart with nothing between, among clusters that open and close in every
   column, so that labels are freed and taken again while the old rows are still stored. Variant 1 puts
   hits only in the first columns of every bus, next to the rows that variant 0 left in the last columns.
   Variant 2 leaves one to four columns empty between columns of hits. */
static void make_stale_rows(int variant) {
  int bus, group, probe;
  for (bus = 0; bus < HM_BUSES; bus++) {
    int first = bus * HM_COLS_PER_BUS;
    if (variant == 2) {
      /* Columns one to five apart, alternating between two row sets one row apart, so rows of a column
         two or more back sit next to every hit of the next column */
      static const int gaps[12] = {2, 3, 1, 2, 4, 1, 2, 2, 5, 1, 3, 2};
      int c = first, index = 0;
      while (c < first + HM_COLS_PER_BUS) {
        for (probe = 0; probe < 8; probe++) grid_put(c, 10 + 30 * probe + (index & 1), 30, 2);
        c += gaps[index % 12];
        index++;
      }
      continue;
    }
    if (variant == 1) {
      for (probe = 0; probe < 6; probe++) {
        int row = stale_row(15, probe);
        if (probe % 2 == 0) {
          grid_put(first + 1, row + 1, 30, 2);
        } else {
          grid_put(first + 1, row, 30, 2);
        }
        grid_put(first + 2, row + 21, 30, 2);
      }
      continue;
    }
    for (group = 0; group < 16; group++) {
      int c = first + 4 * group;
      for (probe = 0; probe < 6; probe++) {
        int row = stale_row(group, probe);
        grid_put(c, row, 30, 2);
        if (probe % 3 == 1) grid_put(c, row + 1, 30, 2);
        /* Column c + 1 is skipped in every third group */
        if (group % 3 != 0) grid_put(c + 1, row + 20, 30, 2);
        if (probe % 2 == 0) {
          grid_put(c + 2, row, 30, 2);
        } else {
          grid_put(c + 2, row + 1, 30, 2);
          /* Touches no hit of column c + 2, but column c's row two columns back */
          grid_put(c + 3, row - 1, 30, 2);
        }
        grid_put(c + 2, row + 20, 30, 2);
        /* A merge in column c frees a label for column c + 2, where only the rows of column c - 1 hold it */
        if (group > 0 && probe == 5) {
          grid_put(c - 1, row + 10, 30, 2);
          grid_put(c - 1, row + 12, 30, 2);
          grid_put(c, row + 11, 30, 2);
          grid_put(c + 2, row + 11, 30, 2);
        }
      }
    }
    /* The review's case: row 245 of column 5 is still stored when column 8 reads column 7 */
    grid_put(first + 5, 245, 30, 2);
    grid_put(first + 7, 250, 30, 2);
    grid_put(first + 8, 245, 30, 2);
  }
}

/* 64 one-pixel clusters in one column, then hits at rows 0 and 255 of the next, which close 63 of them in
   one cycle; later isolated hits find out when the closed labels are free again */
static void make_table_closes(int offset) {
  int bus, r;
  for (bus = 0; bus < HM_BUSES; bus++) {
    int c = bus * HM_COLS_PER_BUS + offset;
    int last = (bus + 1) * HM_COLS_PER_BUS - 1;
    for (r = 0; r < 256; r += 4) grid_put(c, r, 30, 3);
    grid_put(c + 1, 0, 30, 3);
    grid_put(c + 1, 255, 30, 3);
    if (c + 2 <= last) {
      grid_put(c + 2, 100, 30, 3);
      grid_put(c + 2, 150, 30, 3);
    }
    if (c + 3 <= last) {
      grid_put(c + 3, 60, 30, 3);
      grid_put(c + 3, 200, 30, 3);
    }
    if (c + 4 <= last) grid_put(c + 4, 30, 30, 3);
  }
}

/* A stair of merges through labels that were already absorbed, then one hit that merges three clusters
   which each absorbed another, separated only by time */
static void make_merge_chain(void) {
  int bus, copy, r;
  for (bus = 0; bus < HM_BUSES; bus++) {
    for (copy = 0; copy < 3; copy++) {
      int c = bus * HM_COLS_PER_BUS + 5 + 20 * copy;
      int base = 10 + 70 * copy;
      for (r = 0; r <= 8; r += 2) grid_put(c, base + r, 30, 1);
      for (r = 1; r <= 7; r += 2) grid_put(c + 1, base + r, 30, 1);
      /* P: two hits joined by a third */
      grid_put(c + 2, base + 27, 19, 2);
      grid_put(c + 2, base + 29, 19, 2);
      grid_put(c + 3, base + 28, 19, 2);
      /* Q: two hits joined by a third, and a hit next to P that is out of time with it */
      grid_put(c + 2, base + 31, 27, 2);
      grid_put(c + 2, base + 33, 27, 2);
      grid_put(c + 3, base + 30, 27, 2);
      grid_put(c + 3, base + 32, 27, 2);
      /* S: a new cluster beside P, out of time with it */
      grid_put(c + 4, base + 27, 27, 2);
      grid_put(c + 4, base + 28, 27, 2);
      /* The hit within the window of P, Q and S */
      grid_put(c + 4, base + 29, 23, 2);
    }
  }
}

/* Eight teeth of two columns joined by a bar in the next column, three combs to a column */
static void make_comb_eight(void) {
  static const int offsets[4] = {0, 20, 40, 61};
  int bus, k, comb, r;
  for (bus = 0; bus < HM_BUSES; bus++) {
    for (k = 0; k < 4; k++) {
      int c = bus * HM_COLS_PER_BUS + offsets[k];
      for (comb = 0; comb < 3; comb++) {
        int base = 20 + 80 * comb + 4 * k;
        for (r = 0; r < 16; r += 2) {
          grid_put(c, base + r, 40, 2);
          grid_put(c + 1, base + r, 41, 2);
        }
        for (r = 0; r < 15; r++) grid_put(c + 2, base + r, 42, 2);
      }
    }
  }
}

/* Columns of 256 hits at the sensor edges, on both sides of a boundary and inside a bus, and one of 64
   four-row clusters with alternating times, which fill the table exactly */
static void make_hot_columns(void) {
  static const int columns[5] = {0, 127, 128, 200, 511};
  int k, r;
  for (k = 0; k < 5; k++) {
    for (r = 0; r < 256; r++) grid_put(columns[k], r, 25, 4);
  }
  for (r = 0; r < 256; r++) grid_put(300, r, (r / 4) % 2 ? 40 : 20, 4);
}

/* Column 256 with times alternating 0 and 40, so every row is its own fragment; the left side has a
   one-pixel fragment every fourth row, in time with the even rows (variant 0) or the odd rows (1) */
static void make_hot_edge_split(int variant) {
  int r;
  for (r = 0; r < 256; r++) grid_put(256, r, (r & 1) ? 40 : 0, 5);
  for (r = 0; r < 256; r += 4) grid_put(255, r + variant, variant ? 40 : 0, 5);
}

/* Clusters from the first to the last column of every bus: a line, and two lines from the first column
   that merge inside the bus before the joined cluster reaches the last column */
static void make_both_edges(void) {
  int bus, c, r;
  for (bus = 0; bus < HM_BUSES; bus++) {
    int first = bus * HM_COLS_PER_BUS;
    for (c = first; c < first + HM_COLS_PER_BUS; c++) grid_put(c, 30 + bus, 50, 1);
    for (c = first; c < first + 40; c++) {
      grid_put(c, 100, 50, 1);
      grid_put(c, 104, 50, 1);
    }
    for (r = 101; r <= 103; r++) grid_put(first + 40, r, 50, 1);
    for (c = first + 41; c < first + HM_COLS_PER_BUS; c++) grid_put(c, 100, 50, 1);
    /* A narrow pair across the next boundary, beside the wide clusters */
    if (bus < HM_BUSES - 1) {
      grid_put(first + 63, 150, 50, 1);
      grid_put(first + 64, 150, 50, 1);
    }
  }
}

/* 64 clusters in column c, 32 hits of column c + 1 that each merge two of them, then isolated hits in
   columns c + 1 to c + 3, which find the absorbed entries taken through column c + 2 */
static void make_absorbed_full(int offset) {
  int bus, r;
  for (bus = 0; bus < HM_BUSES; bus++) {
    int c = bus * HM_COLS_PER_BUS + offset;
    int last = (bus + 1) * HM_COLS_PER_BUS - 1;
    for (r = 0; r < 128; r += 2) grid_put(c, r, 30, 3);
    for (r = 1; r < 128; r += 4) grid_put(c + 1, r, 30, 3);
    grid_put(c + 1, 200, 30, 3);
    if (c + 2 <= last) {
      for (r = 130; r < 256; r += 2) grid_put(c + 2, r, 30, 3);
    }
    if (c + 3 <= last) {
      for (r = 0; r < 128; r += 2) grid_put(c + 3, r, 30, 3);
    }
  }
}

/* A column of clusters with times alternating eight apart beside a column of hits at the time between them,
   in bands of the given height. With every_row clear the second column has a hit at every odd row of the
   band, and each of those hits merges three open clusters, one of them the survivor of the hit before. With
   every_row set every row has a hit, and the hits merge two clusters at a time, back to back */
static void ladder(int col_alternate, int col_merge, int base, int height, int every_row, int time) {
  int r;
  for (r = 0; r < height; r++) grid_put(col_alternate, base + r, (r & 1) ? time + 8 : time, 2);
  for (r = every_row ? 0 : 1; r < height; r += every_row ? 1 : 2) grid_put(col_merge, base + r, time + 4, 3);
}

/* Ladders in columns 0 and 1, 20 and 21, 40 and 41 and 62 and 63 of every bus, so that the merges also run in
   both edge columns. At the bus edges the two columns of every second band are swapped, so the two sides of
   a boundary take the merging hits in turn */
static void make_merge_ladder(int param) {
  int height = param % 100, every_row = param / 100;
  int step = height < 10 ? 17 : 84;
  int bands = 63 / height < 15 ? 63 / height : 15;
  int bus, band;
  for (bus = 0; bus < HM_BUSES; bus++) {
    int first = bus * HM_COLS_PER_BUS;
    for (band = 0; band < bands; band++) {
      int base = 2 + band * step;
      int time = 20 + 10 * (band % 5);
      int inner = band & 1;
      ladder(first + (inner ? 1 : 0), first + (inner ? 0 : 1), base, height, every_row, time);
      ladder(first + 20, first + 21, base, height, every_row, time);
      ladder(first + 40, first + 41, base, height, every_row, time);
      ladder(first + (inner ? 63 : 62), first + (inner ? 62 : 63), base, height, every_row, time);
    }
  }
}

/* Boundary patterns as pixels relative to a boundary: column -2 and -1 are the last two columns of the left
   bus, 0 and 1 the first two of the right bus; rows and times are relative to the band */
typedef struct {
  int col, row, time;
} pixel_t;

typedef struct {
  int height, count;
  pixel_t pixels[16];
} pattern_t;

static const pattern_t chain_patterns[] = {
    /* Two runs a side, interleaved: the first runs pair, the rest find both fragments merged */
    {4, 6, {{-1, 0, 0}, {-2, 1, 0}, {-1, 2, 0}, {0, 1, 0}, {1, 2, 0}, {0, 3, 0}}},
    /* Two left runs against two one-run right fragments: the second right fragment touches the merged left
       fragment and leaves alone */
    {4, 5, {{-1, 0, 0}, {-2, 1, 0}, {-1, 2, 0}, {0, 1, 0}, {0, 3, 0}}},
    /* First runs out of time, second runs pair */
    {3, 6, {{-1, 0, 8}, {-2, 1, 4}, {-1, 2, 0}, {0, 0, 0}, {1, 1, 4}, {0, 2, 4}}},
    /* A left run between the two runs of another left fragment pairs first, and the outer fragment pairs
       with the next right fragment */
    {3, 6, {{-1, 0, 0}, {-2, 1, 0}, {-1, 2, 0}, {-1, 1, 9}, {0, 1, 9}, {0, 2, 0}}},
    /* A wide left fragment is passed over, and the right fragment pairs with its second run below */
    {7, 9, {{-1, 0, 0}, {-1, 1, 0}, {-1, 2, 0}, {-1, 3, 0}, {-1, 4, 0}, {-1, 6, 0}, {0, 4, 0}, {1, 5, 0},
            {0, 6, 0}}},
    /* Zipper: the second left run pairs with the first right run, the next pair forms two runs later */
    {9, 12, {{-1, 0, 0}, {-2, 1, 0}, {-1, 2, 0}, {0, 3, 0}, {1, 4, 0}, {0, 5, 0}, {-1, 5, 9}, {-2, 6, 9},
             {-1, 7, 9}, {0, 6, 9}, {1, 7, 9}, {0, 8, 9}}},
    /* Three fragments a side in a staircase of two-row runs, each touching two of the other side */
    {8, 12, {{-1, 0, 0}, {-1, 1, 0}, {0, 1, 0}, {0, 2, 0}, {-1, 3, 6}, {-1, 4, 6}, {0, 4, 3}, {0, 5, 3},
             {-1, 6, 0}, {-1, 7, 0}, {0, 7, 6}, {0, 8, 6}}},
    /* A left run whose first row is eight later than the right run, and whose earliest time, in its last
       row, pairs */
    {4, 7, {{-1, 0, 8}, {-1, 1, 4}, {-1, 2, 0}, {-2, 3, 2}, {0, 0, 0}, {0, 1, 0}, {1, 2, 0}}},
};

#define CHAIN_PATTERNS ((int)(sizeof chain_patterns / sizeof chain_patterns[0]))

/* Place a pattern, mirrored left to right and top to bottom as asked */
static void place_pattern(int boundary_col, int base, int time, const pattern_t *pattern, int mirror_columns,
                          int mirror_rows) {
  int k;
  for (k = 0; k < pattern->count; k++) {
    const pixel_t *pixel = &pattern->pixels[k];
    int col = mirror_columns ? -1 - pixel->col : pixel->col;
    int row = mirror_rows ? pattern->height - 1 - pixel->row : pixel->row;
    grid_put(boundary_col + col, base + row, time + pixel->time, 3);
  }
}

/* Every pattern and its mirror images at each of the seven boundaries, rotated by the boundary and by param
   modulo 100. Patterns are five rows apart, or param / 100 rows when that is set; at three rows apart the
   right side meets a full table */
static void make_boundary_chains(int param) {
  int gap = param / 100 ? param / 100 : 5;
  int bus;
  for (bus = 1; bus < HM_BUSES; bus++) {
    int boundary_col = bus * HM_COLS_PER_BUS;
    int base = 1, band = 0;
    while (1) {
      int variant = (band + 3 * bus + param % 100) % (4 * CHAIN_PATTERNS);
      const pattern_t *pattern = &chain_patterns[variant % CHAIN_PATTERNS];
      if (base + pattern->height > 255) break;
      place_pattern(boundary_col, base, 20 + 7 * (band % 6), pattern, (variant / CHAIN_PATTERNS) & 1,
                    (variant / CHAIN_PATTERNS) >> 1);
      base += pattern->height + gap;
      band++;
    }
  }
}

/* Short row segments in the four columns around every boundary, each pixel present with the given chance and
   its time one of four steps three apart, so fragments of one or more runs meet on both sides */
static void make_boundary_runs_random(int fill_percent) {
  int bus;
  for (bus = 1; bus < HM_BUSES; bus++) {
    int boundary_col = bus * HM_COLS_PER_BUS;
    int row = rng_range(0, 2);
    while (row < 256) {
      int length = rng_range(3, 7);
      int time = rng_range(10, 100);
      int r, c;
      for (r = row; r < row + length && r < 256; r++) {
        for (c = -2; c <= 1; c++) {
          if (rng_range(1, 100) <= fill_percent) grid_put(boundary_col + c, r, time + 3 * rng_range(0, 3), 2);
        }
      }
      row += length + rng_range(1, 2);
    }
  }
}

/* The two columns on each side of every boundary full, in 64 clusters of four rows a side with times
   alternating 20 apart, so each side fills its table. Only the odd boundaries take them, because a bus
   carries at most 512 hits. The right side is shifted down by shift rows, so that each right cluster
   touches two left ones. With one_time set every hit has the same time, and every fifth row is left empty
   to split the clusters */
static void make_edge_columns_split(int shift, int one_time) {
  int bus, r, c;
  for (bus = 1; bus < HM_BUSES; bus += 2) {
    int boundary_col = bus * HM_COLS_PER_BUS;
    for (r = 0; r < 256; r++) {
      int right = r - shift;
      int left_time = one_time ? 30 : ((r / 4) & 1) ? 40 : 20;
      int right_time = one_time ? 30 : ((right / 4) & 1) ? 40 : 20;
      if (one_time && r % 5 == 4) left_time = -1;
      if (one_time && right % 5 == 4) right_time = -1;
      for (c = -2; c <= 1; c++) {
        if (c < 0 && left_time >= 0) grid_put(boundary_col + c, r, left_time, 2);
        if (c >= 0 && right >= 0 && right_time >= 0) grid_put(boundary_col + c, r, right_time, 2);
      }
    }
  }
}

/* One full column a side at every boundary, in four-row clusters with times alternating 20 apart, and 64
   one-pixel clusters in column 20 */
static void make_edge_columns_single(void) {
  int bus, r;
  for (r = 0; r < 256; r++) {
    for (bus = 1; bus < HM_BUSES; bus++) {
      grid_put(bus * HM_COLS_PER_BUS - 1, r, ((r / 4) & 1) ? 40 : 20, 2);
      grid_put(bus * HM_COLS_PER_BUS, r, ((r / 4) & 1) ? 40 : 20, 2);
    }
    if (r % 4 == 0) grid_put(20, r, 30, 2);
  }
}

/* 64 one-pixel clusters in column 0, 62 or 63 of every bus, as the mask in param selects (1, 2 and 4), that
   stay open to the end of the crossing or until the next column of hits closes them all at once */
static void make_table_flush(int mask) {
  int bus, r;
  for (bus = 0; bus < HM_BUSES; bus++) {
    int first = bus * HM_COLS_PER_BUS;
    for (r = 0; r < 256; r += 4) {
      if (mask & 1) grid_put(first, r, 30, 3);
      if (mask & 4) grid_put(first + 62, r + 1, 30, 3);
      if (mask & 2) grid_put(first + 63, r + ((mask & 4) ? 3 : 0), 30, 3);
    }
  }
}

/* Fragments that are numbered apart and merge later. In the first column of every bus, four lines at
   rows 0, 10, 20 and 30 are joined bottom up (30 to 20, then 20 to 10, then 10 to 0), so the numbers of
   the later rows link through every earlier one. In the last column, one hit merges three numbered
   clusters that are kept apart by time (window 6), and a later hit joins them to a fourth. */
static void make_fragment_links(void) {
  int bus, c, r;
  for (bus = 0; bus < HM_BUSES; bus++) {
    int first = bus * HM_COLS_PER_BUS;
    int last = first + HM_COLS_PER_BUS - 1;
    for (c = first; c <= first + 16; c++) {
      grid_put(c, 0, 50, 1);
      grid_put(c, 10, 50, 1);
    }
    for (c = first; c <= first + 11; c++) grid_put(c, 20, 50, 1);
    for (c = first; c <= first + 6; c++) grid_put(c, 30, 50, 1);
    for (r = 21; r <= 29; r++) grid_put(first + 6, r, 50, 1);
    for (r = 11; r <= 19; r++) grid_put(first + 11, r, 50, 1);
    for (r = 1; r <= 9; r++) grid_put(first + 16, r, 50, 1);

    /* S: number 0 at row 70, down column last - 4 and back to row 111 */
    for (c = last - 4; c <= last; c++) grid_put(c, 70, 38, 1);
    for (r = 71; r <= 111; r++) grid_put(last - 4, r, 38, 1);
    for (c = last - 3; c <= last - 1; c++) grid_put(c, 111, 38, 1);
    /* R: number 1 at row 80, down column last - 2 to row 101 */
    grid_put(last, 80, 32, 1);
    grid_put(last - 1, 80, 32, 1);
    for (r = 80; r <= 101; r++) grid_put(last - 2, r, 32, 1);
    grid_put(last - 1, 101, 32, 1);
    /* Q: number 2 at row 90, rows 90 to 99 of the column before */
    for (r = 90; r <= 99; r++) grid_put(last - 1, r, 20, 1);
    grid_put(last, 90, 20, 1);
    /* P: number 3 at row 99, then the hit at row 100 that merges P, Q and R */
    grid_put(last, 99, 32, 1);
    for (r = 100; r <= 111; r++) grid_put(last, r, 26, 1);
    /* The hit that joins S */
    grid_put(last, 112, 32, 1);
  }
}

int tbc_generate(int slot, int kind, int seed, int param) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  int bus, total = 0;
  rng_state = 0x9e3779b97f4a7c15ULL ^ ((unsigned long long)(unsigned)seed << 17) ^ (unsigned long long)kind;
  if (kind == KIND_BOUNDARY_RUNS_RANDOM) rng_state ^= (unsigned long long)(unsigned)param << 40;
  if (rng_state == 0) rng_state = 1;
  memset(crossing, 0, sizeof *crossing);
  grid_clear();

  switch (kind) {
    case KIND_RANDOM:
      make_random(param > 0 ? param : 600);
      break;
    case KIND_FULL_LOAD:
      make_full_load(crossing);
      break;
    case KIND_ISOLATED: {
      int k;
      for (k = 0; k < 200; k++) grid_put(rng_range(0, 255) * 2, rng_range(0, 127) * 2, rng_range(0, 255), 1);
      break;
    }
    case KIND_COLUMN_ISOLATED: {
      int r;
      for (r = 0; r < 256; r += 2) grid_put(param, r, 25, 2);
      grid_put(param + 1, 7, 25, 2);
      break;
    }
    case KIND_HOT_SAME: {
      int r;
      for (r = 0; r < 256; r++) grid_put(param, r, 25, 31);
      break;
    }
    case KIND_HOT_ALTERNATE: {
      int r;
      for (r = 0; r < 256; r++) grid_put(param, r, (r & 1) ? 60 : 20, 3);
      for (r = 0; r < 256; r += 3) grid_put(param + 1, r, 20, 3);
      break;
    }
    case KIND_SHAPES:
      make_shapes();
      break;
    case KIND_TOA_PAIRS:
      make_toa_pairs();
      break;
    case KIND_FIRST_LAST:
      make_first_last();
      break;
    case KIND_BOUNDARY:
      make_boundary();
      break;
    case KIND_REVIEW_CASE3:
      make_review_case3(0);
      break;
    case KIND_REVIEW_CASE3_SHORT:
      make_review_case3(100);
      break;
    case KIND_MID_COLUMN: {
      int r, bus_index;
      for (bus_index = 0; bus_index < HM_BUSES; bus_index++) {
        int c = bus_index * HM_COLS_PER_BUS + 63;
        grid_blob(c - 1, 0, 2, 3, 50, 0, 100);
        for (r = 100; r < 104; r++) grid_put(c - 5, r, 50, 1);
        for (r = 10; r < 15; r++) grid_put(c, r, 50, 1);
      }
      break;
    }
    case KIND_EMPTY:
      break;
    case KIND_BOUNDARY_DENSE:
      make_boundary_dense(param);
      break;
    case KIND_LAST_COLUMN_SPLIT: {
      /* Column 62 rows 80 to 83 and column 63 rows 80 and 83: the hit at (63, 83) touches (62, 82)
         and (62, 83), so the cluster must still be open there and stay one cluster */
      int r;
      for (r = 80; r <= 83; r++) grid_put(62, r, 40, 1);
      grid_put(63, 80, 40, 1);
      grid_put(63, 83, 40, 1);
      break;
    }
    case KIND_SHORT_MERGE: {
      /* One hit a bus, so the crossing lasts one cycle; each pair across boundaries 1, 3, 5 and 7 merges */
      static const int rows[HM_BUSES] = {100, 101, 50, 50, 7, 8, 255, 255};
      for (bus = 0; bus < HM_BUSES; bus++) {
        int col = (bus & 1) ? bus * HM_COLS_PER_BUS : bus * HM_COLS_PER_BUS + HM_COLS_PER_BUS - 1;
        grid_put(col, rows[bus], 40, 2);
      }
      break;
    }
    case KIND_STALE_ROWS:
      make_stale_rows(param);
      break;
    case KIND_TABLE_CLOSES:
      make_table_closes(param);
      break;
    case KIND_MERGE_CHAIN:
      make_merge_chain();
      break;
    case KIND_COMB_EIGHT:
      make_comb_eight();
      break;
    case KIND_HOT_COLUMNS:
      make_hot_columns();
      break;
    case KIND_HOT_EDGE_SPLIT:
      make_hot_edge_split(param);
      break;
    case KIND_BOTH_EDGES:
      make_both_edges();
      break;
    case KIND_ABSORBED_FULL:
      make_absorbed_full(param);
      break;
    case KIND_MERGE_LADDER:
      make_merge_ladder(param);
      break;
    case KIND_BOUNDARY_CHAINS:
      make_boundary_chains(param);
      break;
    case KIND_BOUNDARY_RUNS_RANDOM:
      make_boundary_runs_random(param % 100);
      break;
    case KIND_EDGE_COLUMNS_SPLIT:
      if (param == 100) {
        make_edge_columns_single();
      } else {
        make_edge_columns_split(param % 10, param / 10);
      }
      break;
    case KIND_TABLE_FLUSH:
      make_table_flush(param);
      break;
    case KIND_FRAGMENT_LINKS:
      make_fragment_links();
      break;
    case KIND_TABLE_FULL_LAST_HIT: {
      /* 128 isolated hits down one column fill the table, and the last 64 overflow. The crossing's
         last hit, at the top of the next column, is out of time with its neighbours and overflows. */
      int r;
      for (r = 0; r < 256; r += 2) grid_put(param, r, 25, 2);
      grid_put(param + 1, 0, 200, 3);
      break;
    }
    default:
      fprintf(stderr, "tbc_generate: unknown kind %d\n", kind);
      return -1;
  }

  if (kind != KIND_FULL_LOAD) grid_to_buses(crossing, MAX_BUS_HITS);
  for (bus = 0; bus < HM_BUSES; bus++) total += crossing->nhits[bus];
  return total;
}

int tbc_nhits(int slot, int bus) { return crossings[slot % SLOTS].nhits[bus]; }

void tbc_hit(int slot, int bus, int index, int *col, int *row, int *time, int *tot) {
  const hm_hit_t *hit = &crossings[slot % SLOTS].hits[bus][index];
  *col = hit->col;
  *row = hit->row;
  *time = hit->time;
  *tot = hit->tot;
}

int tbc_model(int slot, int toa_window) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  const hm_hit_t *lists[HM_BUSES];
  int bus;
  for (bus = 0; bus < HM_BUSES; bus++) lists[bus] = crossing->hits[bus];
  crossing->nmodel = hm_cluster_layer(lists, crossing->nhits, toa_window, crossing->model, MAX_LAYER_CLUSTERS,
                                      &crossing->stats);
  crossing->ndut = 0;
  return crossing->nmodel;
}

void tbc_model_stats(int slot, int *clusters, int *merged, int *wide, int *table_full, int *open_max) {
  const hm_cluster_stats_t *stats = &crossings[slot % SLOTS].stats;
  *clusters = stats->clusters;
  *merged = stats->fragments_merged;
  *wide = stats->wide_clusters;
  *table_full = stats->table_full_clusters;
  *open_max = stats->open_max;
}

int tbc_model_closed_neighbours(int slot) { return crossings[slot % SLOTS].stats.closed_neighbours; }

void tbc_counts(int slot, int *model_clusters, int *dut_clusters) {
  *model_clusters = crossings[slot % SLOTS].nmodel;
  *dut_clusters = crossings[slot % SLOTS].ndut;
}

void tbc_dut_add(int slot, int region, int col_half, int row_half, int width_class, int time_min, int tot_sum,
                 int wide, int overflow, int edge) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  record_t *record;
  if (crossing->ndut >= MAX_LAYER_CLUSTERS + 64) return;
  record = &crossing->dut[crossing->ndut++];
  *record = (record_t){region, col_half, row_half, width_class, time_min, tot_sum, wide, overflow, edge, 0};
}

static void print_model(const hm_cluster_t *c) {
  printf("region %d col_half %d row_half %d class %d time %d tot %d wide %d overflow %d edge %d"
         " (columns %d-%d rows %d-%d)",
         c->region, c->col_half, c->row_half, c->width_class, c->time_min, c->tot_sum, c->wide, c->overflow,
         c->edge, c->col_min, c->col_max, c->row_min, c->row_max);
}

static void print_record(const record_t *r) {
  printf("region %d col_half %d row_half %d class %d time %d tot %d wide %d overflow %d edge %d", r->region,
         r->col_half, r->row_half, r->width_class, r->time_min, r->tot_sum, r->wide, r->overflow, r->edge);
}

/* Compare the DUT's clusters with the model's as multisets; returns the error count */
int tbc_compare(int slot, const char *name) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  int errors = 0, reported = 0;
  int i, k;
  for (k = 0; k < crossing->ndut; k++) crossing->dut[k].matched = 0;
  for (i = 0; i < crossing->nmodel; i++) {
    const hm_cluster_t *c = &crossing->model[i];
    int found = 0;
    for (k = 0; k < crossing->ndut && !found; k++) {
      record_t *r = &crossing->dut[k];
      if (r->matched) continue;
      if (r->region == c->region && r->col_half == c->col_half && r->row_half == c->row_half &&
          r->width_class == c->width_class && r->time_min == c->time_min && r->tot_sum == c->tot_sum &&
          r->wide == c->wide && r->overflow == c->overflow && r->edge == c->edge) {
        r->matched = 1;
        found = 1;
      }
    }
    if (!found) {
      errors++;
      if (reported++ < MAX_REPORTED) {
        printf("%s: missing ", name);
        print_model(c);
        printf("\n");
      }
    }
  }
  for (k = 0; k < crossing->ndut; k++) {
    if (crossing->dut[k].matched) continue;
    errors++;
    if (reported++ < MAX_REPORTED) {
      printf("%s: unexpected ", name);
      print_record(&crossing->dut[k]);
      printf("\n");
    }
  }
  if (errors) printf("%s: %d model clusters, %d seen, %d differences\n", name, crossing->nmodel, crossing->ndut, errors);
  return errors;
}

/* Write the crossing's hits, for a failing case */
void tbc_dump(int slot, const char *name) {
  crossing_t *crossing = &crossings[slot % SLOTS];
  int bus, i;
  for (bus = 0; bus < HM_BUSES; bus++) {
    if (crossing->nhits[bus] > 40) {
      printf("%s: bus %d has %d hits\n", name, bus, crossing->nhits[bus]);
      continue;
    }
    for (i = 0; i < crossing->nhits[bus]; i++) {
      const hm_hit_t *h = &crossing->hits[bus][i];
      printf("%s: bus %d hit %d (%d, %d) time %d tot %d\n", name, bus, i, h->col, h->row, h->time, h->tot);
    }
  }
}

#ifdef __cplusplus
}
#endif
