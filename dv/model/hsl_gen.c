/* Synthetic crossing and table generator */
#include <stdlib.h>
#include <string.h>

#include "hsl_model.h"

#define COLS 512
#define ROWS 256
#define MAX_TABLE_WORDS 2048

static unsigned long long rng_state = 1;
static short pixel_toa[HM_LAYERS][COLS][ROWS]; /* -1 when empty */
static unsigned char pixel_tot[HM_LAYERS][COLS][ROWS];
static int bus_count[HM_LAYERS][HM_BUSES];

static int table_count;
static int table_address[MAX_TABLE_WORDS];
static unsigned long long table_value[MAX_TABLE_WORDS];

void hm_gen_seed(int seed) {
  rng_state = (unsigned long long)(unsigned)seed * 0x9E3779B97F4A7C15ull + 0x1234567ull;
}

static unsigned next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (unsigned)(rng_state >> 11);
}

int hm_gen_random(int range) { return range <= 0 ? 0 : (int)(next_random() % (unsigned)range); }

static int random_in(int low, int high) { return low + hm_gen_random(high - low + 1); }

static void place(int layer, int col, int row, int toa, int tot) {
  if (col < 0 || col >= COLS || row < 0 || row >= ROWS) return;
  if (pixel_toa[layer][col][row] >= 0) return;
  pixel_toa[layer][col][row] = (short)(toa & 0xFF);
  pixel_tot[layer][col][row] = (unsigned char)(tot & 0x1F);
  bus_count[layer][col >> 6]++;
}

/* A small cluster of width by height pixels with close times */
static void blob(int layer, int col, int row, int width, int height, int toa) {
  for (int dc = 0; dc < width; dc++) {
    for (int dr = 0; dr < height; dr++) {
      place(layer, col + dc, row + dr, toa + hm_gen_random(2), random_in(2, 31));
    }
  }
}

/* A bottom and a top cluster of the same shape, the top one shifted by bend pixels */
static void pair(int bend_pixels, int toa_low, int toa_high) {
  int width = random_in(1, 2);
  int height = random_in(1, 2);
  int col = random_in(16, COLS - 18);
  int row = random_in(2, ROWS - 4);
  int toa = random_in(toa_low, toa_high);
  blob(0, col, row, width, height, toa);
  blob(1, col + bend_pixels, row, width, height, toa + hm_gen_random(2));
}

/*
 * Fill a crossing. Each bus sends its hits in column-then-row order; spread is
 * the number of cycles its hits are spread over (at least the hit count, so a
 * spread equal to the count gives full bus rate).
 */
void hm_gen_clear(void) {
  memset(pixel_toa, 0xFF, sizeof(pixel_toa));
  memset(bus_count, 0, sizeof(bus_count));
}

void hm_gen_pixel(int layer, int col, int row, int toa, int tot) { place(layer, col, row, toa, tot); }

/* Accepted-looking pairs in a column range, each with an optional second top that the table rejects */
void hm_gen_pairs(int count, int col_low, int col_high, int second) {
  for (int index = 0; index < count; index++) {
    int col = random_in(col_low, col_high);
    int row = random_in(0, ROWS - 1);
    int toa = random_in(8, 100);
    place(0, col, row, toa, 6);
    place(1, col, row, toa, 6);
    if (second) place(1, col + (col + 3 < COLS ? 3 : -3), row, toa, 6);
  }
}

/* Uniform noise on one bus until it holds count hits, for a busy bus */
void hm_gen_fill_bus(int layer, int bus, int count) {
  int tries = 0;
  while (bus_count[layer][bus] < count && tries++ < 1000000) {
    place(layer, bus * 64 + hm_gen_random(64), hm_gen_random(ROWS), hm_gen_random(256),
          random_in(1, 31));
  }
}

int hm_gen_crossing(int handle, int signals, int out_of_time, int steep, int wide, int noise,
                    int fill_per_bus, int spread) {
  int total = 0;

  for (int index = 0; index < signals; index++) pair(random_in(-1, 1), 8, 100);
  for (int index = 0; index < out_of_time; index++) pair(random_in(-1, 1), 150, 250);
  for (int index = 0; index < steep; index++) {
    int magnitude = random_in(3, 14);
    pair(hm_gen_random(2) ? magnitude : -magnitude, 8, 100);
  }
  for (int index = 0; index < wide; index++) {
    blob(hm_gen_random(2), random_in(0, COLS - 8), random_in(0, ROWS - 4), random_in(5, 7),
         random_in(1, 3), random_in(8, 100));
  }
  for (int index = 0; index < noise; index++) {
    place(hm_gen_random(2), hm_gen_random(COLS), hm_gen_random(ROWS), hm_gen_random(256),
          random_in(1, 31));
  }
  if (fill_per_bus > 0) {
    for (int layer = 0; layer < HM_LAYERS; layer++) {
      for (int bus = 0; bus < HM_BUSES; bus++) {
        int tries = 0;
        while (bus_count[layer][bus] < fill_per_bus && tries++ < 1000000) {
          place(layer, bus * 64 + hm_gen_random(64), hm_gen_random(ROWS), hm_gen_random(256),
                random_in(1, 31));
        }
      }
    }
  }

  for (int layer = 0; layer < HM_LAYERS; layer++) {
    for (int bus = 0; bus < HM_BUSES; bus++) {
      int count = bus_count[layer][bus];
      int cycles = spread > count ? spread : count;
      int slots_left = cycles;
      int needed = count;
      int offset = 0;
      for (int col = bus * 64; col < bus * 64 + 64; col++) {
        for (int row = 0; row < ROWS; row++) {
          if (pixel_toa[layer][col][row] < 0) continue;
          /* pick this word's cycle so that the rest still fits */
          while (slots_left > needed && hm_gen_random(slots_left) >= needed) {
            offset++;
            slots_left--;
          }
          hm_xing_push(handle, layer * HM_BUSES + bus, offset,
                       hm_hit_word(col, row, pixel_toa[layer][col][row], pixel_tot[layer][col][row]));
          offset++;
          slots_left--;
          needed--;
          total++;
        }
      }
    }
  }
  return total;
}

/*
 * Learned-table stand-in: accept small even bends in the central time bin.
 * Equal-shaped signal clusters give even bends, so odd entries stay empty and
 * the table loads in few slow-control writes.
 */
int hm_gen_table(int bend_max) {
  table_count = 0;
  for (int region = 0; region < 8; region++) {
    for (int bend = -(bend_max & ~1); bend <= bend_max; bend += 2) {
      for (int dt_bin = 4; dt_bin <= 4; dt_bin++) {
        unsigned long long word = 0;
        for (int entry = 0; entry < 16; entry++) {
          unsigned quality = (unsigned)(entry ^ (bend & 7) ^ dt_bin) & 7;
          word |= (unsigned long long)(8u | quality) << (4 * entry);
        }
        table_address[table_count] = (region << 8) | ((bend & 0x1F) << 3) | dt_bin;
        table_value[table_count] = word;
        table_count++;
      }
    }
  }
  return table_count;
}

int hm_gen_table_count(void) { return table_count; }

int hm_gen_table_address(int index) { return table_address[index]; }

unsigned int hm_gen_table_half(int index, int half) {
  return (unsigned)(table_value[index] >> (16 * half)) & 0xFFFF;
}

/* Cluster shapes of two to four pixels, as column and row offsets */
typedef struct {
  int pixels, width, height;
  int col[4], row[4];
} shape_t;

static const shape_t shapes[] = {
    {2, 1, 2, {0, 0}, {0, 1}},
    {2, 2, 1, {0, 1}, {0, 0}},
    {2, 2, 2, {0, 1}, {0, 1}},
    {3, 1, 3, {0, 0, 0}, {0, 1, 2}},
    {3, 3, 1, {0, 1, 2}, {0, 0, 0}},
    {3, 2, 2, {0, 0, 1}, {0, 1, 1}},
    {3, 2, 2, {0, 1, 1}, {0, 0, 1}},
    {4, 2, 2, {0, 0, 1, 1}, {0, 1, 0, 1}},
    {4, 1, 4, {0, 0, 0, 0}, {0, 1, 2, 3}},
    {4, 4, 1, {0, 1, 2, 3}, {0, 0, 0, 0}},
    {4, 2, 3, {0, 0, 0, 1}, {0, 1, 2, 2}},
};

#define SHAPE_COUNT ((int)(sizeof shapes / sizeof shapes[0]))

static const shape_t *random_shape(int pixels) {
  int matches = 0;
  for (int index = 0; index < SHAPE_COUNT; index++) matches += shapes[index].pixels == pixels;
  int pick = hm_gen_random(matches);
  for (int index = 0; index < SHAPE_COUNT; index++) {
    if (shapes[index].pixels != pixels) continue;
    if (pick-- == 0) return &shapes[index];
  }
  return &shapes[0];
}

/* The shape fits inside one bus, off its first and last column, with no pixel next to it */
static int shape_fits(int layer, int col, int row, const shape_t *shape) {
  int bus = col >> 6;
  if (col < bus * 64 + 1 || col + shape->width - 1 > bus * 64 + 62) return 0;
  if (row < 0 || row + shape->height - 1 >= ROWS) return 0;
  for (int index = 0; index < shape->pixels; index++) {
    for (int dc = -1; dc <= 1; dc++) {
      for (int dr = -1; dr <= 1; dr++) {
        int c = col + shape->col[index] + dc;
        int r = row + shape->row[index] + dr;
        if (c < 0 || c >= COLS || r < 0 || r >= ROWS) continue;
        if (pixel_toa[layer][c][r] >= 0) return 0;
      }
    }
  }
  return 1;
}

/* The first pixel carries the cluster's time exactly and the others trail it by up to one */
static void shape_place(int layer, int col, int row, const shape_t *shape, int toa) {
  for (int index = 0; index < shape->pixels; index++) {
    place(layer, col + shape->col[index], row + shape->row[index], toa + (index ? hm_gen_random(2) : 0),
          random_in(2, 31));
  }
}

/*
 * Full-rate clustered crossing: signal pairs of two to four pixels spread over every region, then
 * background clusters of the same sizes until every bus of both layers holds hits_per_bus hits. No
 * cluster touches another or a bus boundary, so a region never holds more than hits_per_bus / 2
 * clusters. Returns the number of signal pairs placed.
 */
int hm_gen_cluster_fill(int hits_per_bus, int signals_per_region) {
  int placed = 0;

  /* Place the signal pairs region by region */
  for (int region = 0; region < HM_BUSES; region++) {
    for (int index = 0; index < signals_per_region; index++) {
      for (int tries = 0; tries < 1000; tries++) {
        const shape_t *shape = random_shape(random_in(2, 4));
        int bend = random_in(-1, 1);
        int col = random_in(region * 64 + 2, region * 64 + 61 - shape->width);
        int row = random_in(0, ROWS - shape->height);
        int toa = random_in(8, 100);
        if (!shape_fits(0, col, row, shape) || !shape_fits(1, col + bend, row, shape)) continue;
        shape_place(0, col, row, shape, toa);
        shape_place(1, col + bend, row, shape, toa);
        placed++;
        break;
      }
    }
  }

  /* Fill every bus with background clusters to the exact hit count */
  for (int layer = 0; layer < HM_LAYERS; layer++) {
    for (int bus = 0; bus < HM_BUSES; bus++) {
      int failures = 0;
      while (bus_count[layer][bus] + 2 <= hits_per_bus && failures < 100000) {
        int remaining = hits_per_bus - bus_count[layer][bus];
        int pixels = remaining <= 4 ? remaining : random_in(2, remaining - 2 < 4 ? remaining - 2 : 4);
        const shape_t *shape = random_shape(pixels);
        int col = random_in(bus * 64 + 1, bus * 64 + 63 - shape->width);
        int row = random_in(0, ROWS - shape->height);
        if (!shape_fits(layer, col, row, shape)) {
          failures++;
          continue;
        }
        shape_place(layer, col, row, shape, hm_gen_random(256));
      }
    }
  }
  return placed;
}

/*
 * Even load: per_column one-pixel clusters in every column of both layers, 256 / per_column rows apart and
 * skewed by five rows per column so that no two touch. Each top lies top_row_shift rows from a bottom in
 * the same column. Top times step through dt_span values of Δt from dt_min, so every bottom has many
 * candidates and only some of them pass the default table.
 */
int hm_gen_even_grid(int per_column, int top_row_shift, int bottom_toa, int dt_min, int dt_span) {
  int pitch = ROWS / per_column;
  int clusters = 0;
  for (int col = 0; col < COLS; col++) {
    for (int index = 0; index < per_column; index++) {
      int row = (col * 5 + index * pitch) % ROWS;
      int dt = dt_min + (col * 3 + index * 5) % (dt_span > 0 ? dt_span : 1);
      place(0, col, row, bottom_toa, 6);
      place(1, col, (row + top_row_shift + ROWS) % ROWS, bottom_toa + dt, 6);
      clusters++;
    }
  }
  return clusters;
}

/*
 * Default table plus every bend of Δt bin 4 in the regions of region_mask, so pairs at the sensor edges
 * pass whatever bend the region offset leaves them.
 */
int hm_gen_table_wide(int bend_max, int region_mask) {
  hm_gen_table(bend_max);
  for (int region = 0; region < 8; region++) {
    if (!((region_mask >> region) & 1)) continue;
    for (int bend = -16; bend <= 15; bend++) {
      int address = (region << 8) | ((bend & 0x1F) << 3) | 4;
      int known = 0;
      for (int index = 0; index < table_count; index++) known |= table_address[index] == address;
      if (known || table_count >= MAX_TABLE_WORDS) continue;
      unsigned long long word = 0;
      for (int entry = 0; entry < 16; entry++) {
        unsigned quality = (unsigned)(entry ^ (bend & 7) ^ 4) & 7;
        word |= (unsigned long long)(8u | quality) << (4 * entry);
      }
      table_address[table_count] = address;
      table_value[table_count] = word;
      table_count++;
    }
  }
  return table_count;
}
