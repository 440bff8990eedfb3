/* Crossing-level reference model */
#include "hsl_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hsl_model_hist.h"
#include "hsl_model_spy.h"
#include "hsl_model_trigger.h"

#define MAX_XINGS 32
#define EXPECT_QUEUE 64
#define TRAILER_FIELDS 32

typedef struct {
  int offset;
  uint32_t word;
} sched_t;

/* Crossing under construction or in flight */
typedef struct {
  int used, started;
  sched_t *lane[HM_LANES];
  int n[HM_LANES], cap[HM_LANES];
  hm_config_t cfg;
  int bank, number, calibration, inserted, late, id_mismatch;
  int restart_offset;
  long long start_cycle;
} xing_t;

/* Expected frame */
typedef struct {
  int number;
  uint32_t header;
  int field[TRAILER_FIELDS];
  int slack[TRAILER_FIELDS];     /* a field may exceed its value by this much */
  int store_sure[2];             /* store reads counted as single and double errors that must happen */
  int nstubs;
  uint32_t *stubs;
  int limits;                    /* LIMIT_* bits the model found for this crossing */
  int window_band_max;
  int store_lanes;
  long long last_hit_cycle;
  long long start_cycle, window_end_cycle;
  int buffer_loose, buffer_double;
  int nclusters[HM_LAYERS];
  hm_cluster_t *clusters[HM_LAYERS];
  hm_back_cfg_t back;
  unsigned long long *table;
  unsigned char *table_double;
} expect_t;

/* Why a frame may differ from the model's exact answer */
#define LIMIT_STORE 1     /* a store region overflows */
#define LIMIT_WINDOW 2    /* a bottom needs more tops in its band than the window holds */
#define LIMIT_TEST 4      /* the test asked for the loose check */
#define LIMIT_ABORT 8     /* the trailer reports bottoms_unprocessed */
#define LIMIT_TRUNCATE 16 /* the model truncates stubs */

/* Register mirror and carried state */
static hm_config_t live;
/* Fields as written, which a read returns; live holds them as the crossings take them */
static int written_window_length;
static int written_hit_cap;
static int written_stub_limit;
static int time_walk_enable = 1;
static int run_enable, watchdog_enable;
static int wd_period, wd_tolerance, wd_guard;
static unsigned long long bank_word[2][HM_TABLE_WORDS];
static unsigned char bank_double[2][HM_TABLE_WORDS];
static int active_bank, swap_pending_flag;
static int crossing_counter;
static int calibration_pending;
static int mask_addr, table_addr;
static int table_staged[4];
static int counters[0x30];
static int counter_slack[0x30]; /* a counter may exceed its value by this much */

static xing_t xings[MAX_XINGS];
static expect_t queue[EXPECT_QUEUE];
static int queue_head, queue_count;

/* Output parser */
static int parse_state; /* 0 idle, 1 stubs, 2 trailer body */
static uint32_t frame_words[2 + HM_MAX_STUBS + HM_TRAILER_WORDS];
static int frame_len, body_count;
static int errors, frames_checked, latency_max, passed_max, tolerant_all, idle_fill, aborted_frames;
static int exact_required, exact_frames, loose_frames, window_drop_frames, window_drop_total;
static int band_load_max;

/* Trailer fields of the crossings closed last, for tests that name a crossing */
#define CLOSED_HISTORY 64
static struct {
  int number;
  int field[TRAILER_FIELDS];
} closed_history[CLOSED_HISTORY];
static int closed_count;

/* SRAM errors planted by the testbench: kind 1 single, 2 double */
static unsigned char mask_error[HM_LAYERS][HM_BUSES][HM_MASK_WORDS];
static int store_error_kind[HM_LAYERS], store_error_col[HM_LAYERS], store_error_row[HM_LAYERS];
static int frag_error_kind[HM_LAYERS], frag_error_boundary[HM_LAYERS], frag_error_side[HM_LAYERS];
static int frag_error_row[HM_LAYERS];
static int queue_error_kind[HM_LAYERS], queue_error_bus[HM_LAYERS], queue_error_dropped[HM_LAYERS];
#define EDGE_ERRORS_MAX 16
static struct {
  int bus, last, group, kind;
} edge_error[HM_LAYERS][EDGE_ERRORS_MAX];
static int edge_error_count[HM_LAYERS];
static int edge_counters[2]; /* CNT_EDGE_SINGLE, CNT_EDGE_DOUBLE */
static int stub_buffer_error;
static int stub_buffer_every;
static int readback_running;
static int buffer_loose, buffer_truncated_frames, buffer_double_dropped;

/* Scratch for one crossing */
static hm_hit_t hit_buf[HM_LAYERS][HM_BUSES][2048];
static hm_cluster_t cluster_buf[HM_LAYERS][HM_MAX_CLUSTERS];
static hm_stub_t stub_buf[HM_MAX_STUBS];

static int clampi(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

static int sext(int value, int bits) {
  int sign = 1 << (bits - 1);
  value &= (1 << bits) - 1;
  return (value ^ sign) - sign;
}

static int sat16(int value) { return value > 65535 ? 65535 : value; }

static void fail(const char *text) {
  errors++;
  printf("model: ERROR %s\n", text);
  fflush(stdout);
}

unsigned int hm_hit_word(int col, int row, int toa, int tot) {
  uint32_t word = ((uint32_t)(col & 0x1FF) << 23) | ((uint32_t)(row & 0xFF) << 15) |
                  ((uint32_t)(toa & 0xFF) << 7) | ((uint32_t)(tot & 0x1F) << 2);
  if (__builtin_popcount(word) & 1) word |= 2u;
  return word;
}

uint16_t hm_crc16_bits(uint16_t crc, uint32_t value, int bits) {
  for (int index = bits - 1; index >= 0; index--) {
    int feedback = ((crc >> 15) ^ (value >> index)) & 1;
    crc = (uint16_t)(crc << 1);
    if (feedback) crc ^= 0x1021;
  }
  return crc;
}

/* Configuration */

static void config_defaults(hm_config_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->window_length = 512;
  cfg->idle_close = 0;
  cfg->hit_cap = 512;
  cfg->toa_window = 4;
  cfg->back.bend_window = 8;
  cfg->back.row_tolerance = 4;
  cfg->back.dt_min = -4;
  cfg->back.dt_shift = 0;
  for (int edge = 0; edge < 5; edge++) cfg->back.rt_edge[edge] = 32 * edge;
  cfg->back.default_decision = 0;
  cfg->stub_limit = 600;
}

void hm_model_reset(int twe) {
  for (int index = 0; index < EXPECT_QUEUE; index++) {
    free(queue[index].stubs);
    free(queue[index].clusters[0]);
    free(queue[index].clusters[1]);
    free(queue[index].table);
    free(queue[index].table_double);
  }
  memset(queue, 0, sizeof(queue));
  queue_head = queue_count = 0;
  closed_count = 0;
  config_defaults(&live);
  written_window_length = live.window_length;
  written_hit_cap = live.hit_cap;
  written_stub_limit = live.stub_limit;
  time_walk_enable = twe;
  run_enable = watchdog_enable = 0;
  wd_period = 960;
  wd_tolerance = 16;
  wd_guard = 32;
  memset(bank_word, 0, sizeof(bank_word));
  memset(bank_double, 0, sizeof(bank_double));
  active_bank = swap_pending_flag = 0;
  crossing_counter = 0;
  calibration_pending = 0;
  mask_addr = table_addr = 0;
  memset(table_staged, 0, sizeof(table_staged));
  memset(counters, 0, sizeof(counters));
  memset(counter_slack, 0, sizeof(counter_slack));
  parse_state = 0;
  frame_len = body_count = 0;
  memset(mask_error, 0, sizeof(mask_error));
  memset(store_error_kind, 0, sizeof(store_error_kind));
  memset(frag_error_kind, 0, sizeof(frag_error_kind));
  memset(queue_error_kind, 0, sizeof(queue_error_kind));
  memset(edge_error_count, 0, sizeof(edge_error_count));
  memset(edge_counters, 0, sizeof(edge_counters));
  buffer_double_dropped = 0;
  stub_buffer_error = 0;
  stub_buffer_every = 0;
  readback_running = 0;
  hm_am_reset();
  hm_spy_reset();
  hm_trig_reset();
  hm_hist_reset();
}

static void counter_inc(int index) {
  if (counters[index] < 65535) counters[index]++;
}

/* Advance a counter by low to high events */
static void counter_add_range(int index, int low, int high) {
  int top = sat16(counters[index] + counter_slack[index] + high);
  counters[index] = sat16(counters[index] + low);
  counter_slack[index] = top - counters[index];
}

static void edge_counter_add(int index, int count) {
  edge_counters[index] += count;
  if (edge_counters[index] > 65535) edge_counters[index] = 65535;
}

void hm_reg_write(int addr, int data) {
  data &= 0xFFFF;
  hm_spy_reg_write(addr, data);
  hm_trig_reg_write(addr, data);
  hm_hist_reg_write(addr, data);
  if (addr == 0x0002) {
    run_enable = data & 1;
    watchdog_enable = (data >> 1) & 1;
    if (data & 4) hm_swap_request(run_enable);
    if (data & 8) {
      memset(counters, 0, sizeof(counters));
      memset(counter_slack, 0, sizeof(counter_slack));
      memset(edge_counters, 0, sizeof(edge_counters));
      hm_am_clear_counters();
    }
  } else if (addr == 0x0010) {
    int value = data & 0x3FF;
    written_window_length = value;
    live.window_length = value == 0 ? 1 : (value > 512 ? 512 : value);
  } else if (addr == 0x0011) {
    live.idle_close = data & 0xFF;
  } else if (addr == 0x0012) {
    int value = data & 0x3FF;
    written_hit_cap = value;
    live.hit_cap = value > 512 ? 512 : value;
  } else if (addr == 0x0013) {
    live.toa_window = data & 0xFF;
  } else if (addr == 0x0014) {
    wd_period = data;
  } else if (addr == 0x0015) {
    wd_tolerance = data & 0xFF;
  } else if (addr == 0x0016) {
    wd_guard = data & 0xFF;
  } else if (addr == 0x0020) {
    live.back.bend_window = data & 0xF;
  } else if (addr == 0x0021) {
    live.back.row_tolerance = data & 0x1FF;
  } else if (addr == 0x0022) {
    live.back.dt_min = sext(data, 9);
  } else if (addr == 0x0023) {
    live.back.dt_shift = data & 3;
  } else if (addr >= 0x0024 && addr <= 0x0028) {
    live.back.rt_edge[addr - 0x0024] = data & 0xFF;
  } else if (addr >= 0x0030 && addr <= 0x0037) {
    live.back.region_offset[addr - 0x0030] = sext(data, 5);
  } else if (addr == 0x0038) {
    live.back.default_decision = data & 0xF;
  } else if (addr == 0x0039) {
    int value = data & 0x7FF;
    written_stub_limit = value;
    live.stub_limit = value > 1024 ? 1024 : value;
  } else if (addr >= 0x0100 && addr <= 0x013F) {
    if (time_walk_enable) live.timewalk[(addr >> 5) & 1][addr & 31] = data & 0xFF;
  } else if (addr >= 0x0200 && addr <= 0x027F) {
    live.offset[(addr >> 6) & 1][addr & 63] = sext(data, 8);
  } else if (addr == 0x0300) {
    mask_addr = data & 0x3FFF;
  } else if (addr == 0x0301) {
    live.mask[(mask_addr >> 13) & 1][(mask_addr >> 10) & 7][mask_addr & 0x3FF] = (uint16_t)data;
    mask_error[(mask_addr >> 13) & 1][(mask_addr >> 10) & 7][mask_addr & 0x3FF] = 0;
    mask_addr = (mask_addr + 1) & 0x3FFF;
  } else if (addr == 0x0302 && (data & 1)) {
    int planted = mask_error[(mask_addr >> 13) & 1][(mask_addr >> 10) & 7][mask_addr & 0x3FF];
    if (planted) counter_inc(planted == 1 ? 0x20 : 0x21);
  } else if (addr == 0x0400) {
    table_addr = data & 0x7FF;
  } else if (addr >= 0x0401 && addr <= 0x0404) {
    table_staged[addr - 0x0401] = data;
    if (addr == 0x0404) {
      unsigned long long word = 0;
      for (int half = 3; half >= 0; half--) word = (word << 16) | (unsigned)table_staged[half];
      if (!swap_pending_flag && !readback_running) {
        bank_word[active_bank ^ 1][table_addr] = word;
        bank_double[active_bank ^ 1][table_addr] = 0;
      } else {
        counter_inc(0x15);
      }
      table_addr = (table_addr + 1) & 0x7FF;
    }
  } else if (addr >= 0x0500 && addr <= 0x05FF) {
    hm_am_reg_write(addr, data);
  }
}

/* Register value the design must read back; -1 when the model does not know it */
int hm_reg_expect(int addr) {
  switch (addr) {
    case 0x0000: return 0x4842;
    case 0x0001: return 0x0100;
    case 0x0010: return written_window_length;
    case 0x0011: return live.idle_close;
    case 0x0012: return written_hit_cap;
    case 0x0013: return live.toa_window;
    case 0x0014: return wd_period;
    case 0x0015: return wd_tolerance;
    case 0x0016: return wd_guard;
    case 0x0020: return live.back.bend_window;
    case 0x0021: return live.back.row_tolerance;
    case 0x0022: return live.back.dt_min & 0x1FF;
    case 0x0023: return live.back.dt_shift;
    case 0x0038: return live.back.default_decision;
    case 0x0039: return written_stub_limit;
    case 0x0400: return table_addr;
    default: break;
  }
  if (addr >= 0x0024 && addr <= 0x0028) return live.back.rt_edge[addr - 0x0024];
  if (addr >= 0x0030 && addr <= 0x0037) return live.back.region_offset[addr - 0x0030] & 0x1F;
  if (addr >= 0x0100 && addr <= 0x013F) return live.timewalk[(addr >> 5) & 1][addr & 31];
  if (addr >= 0x0200 && addr <= 0x027F) return live.offset[(addr >> 6) & 1][addr & 63] & 0xFF;
  if (addr >= 0x0800 && addr < 0x0830) return counters[addr - 0x0800];
  if (addr == 0x0836 || addr == 0x0837) return edge_counters[addr - 0x0836];
  if ((addr >= 0x0500 && addr <= 0x05FF) || (addr >= 0x0830 && addr <= 0x0837)) {
    return hm_am_reg_expect(addr);
  }
  if (addr >= 0x0600 && addr < 0x0700) return hm_hist_reg_expect(addr);
  if ((addr >= 0x0710 && addr <= 0x0712) || (addr >= 0x0840 && addr <= 0x0848)) {
    return hm_trig_reg_expect(addr);
  }
  if ((addr >= 0x0700 && addr < 0x0800) || (addr >= 0x0838 && addr < 0x0840)) {
    return hm_spy_reg_expect(addr);
  }
  return -1;
}

/* How far a register may read above hm_reg_expect, where the specification leaves a count open */
int hm_reg_expect_slack(int addr) {
  if (addr >= 0x0800 && addr < 0x0830) return counter_slack[addr - 0x0800];
  return 0;
}

void hm_swap_request(int running) {
  if (!running) {
    active_bank ^= 1;
  } else if (swap_pending_flag) {
    counter_inc(0x14);
  } else {
    swap_pending_flag = 1;
  }
}

void hm_fcmd_calibration(void) { calibration_pending = 1; }

void hm_fcmd_resync(void) {
  crossing_counter = 0;
  hm_trig_resync();
}

void hm_fcmd_invalid(void) { counter_inc(0x10); }

void hm_rej_window(int layer) { counter_inc((layer & 1) * 8); }

int hm_bank_select(void) { return active_bank; }

int hm_swap_pending(void) { return swap_pending_flag; }

int hm_counter(void) { return crossing_counter; }

void hm_table_set_double(int bank, int word, int value) {
  bank_double[bank & 1][word & 0x7FF] = (unsigned char)value;
}

unsigned long long hm_table_word(int bank, int word) { return bank_word[bank & 1][word & 0x7FF]; }

/* Crossings */

int hm_xing_new(void) {
  for (int index = 0; index < MAX_XINGS; index++) {
    if (!xings[index].used) {
      xing_t *xing = &xings[index];
      for (int lane = 0; lane < HM_LANES; lane++) {
        if (!xing->lane[lane]) {
          xing->cap[lane] = 1024;
          xing->lane[lane] = (sched_t *)malloc(sizeof(sched_t) * (size_t)xing->cap[lane]);
        }
        xing->n[lane] = 0;
      }
      xing->used = 1;
      xing->started = 0;
      xing->restart_offset = 0;
      return index;
    }
  }
  fail("no free crossing handle");
  return 0;
}

void hm_xing_push(int handle, int lane, int offset, unsigned int word) {
  xing_t *xing = &xings[handle];
  if (xing->n[lane] == xing->cap[lane]) {
    xing->cap[lane] *= 2;
    xing->lane[lane] = (sched_t *)realloc(xing->lane[lane], sizeof(sched_t) * (size_t)xing->cap[lane]);
  }
  xing->lane[lane][xing->n[lane]].offset = offset;
  xing->lane[lane][xing->n[lane]].word = word;
  xing->n[lane]++;
}

int hm_xing_lane_count(int handle, int lane) { return xings[handle].n[lane]; }

unsigned int hm_xing_lane_word(int handle, int lane, int index) {
  return xings[handle].lane[lane][index].word;
}

int hm_xing_lane_offset(int handle, int lane, int index) {
  return xings[handle].lane[lane][index].offset;
}

int hm_xing_total(int handle) {
  int total = 0;
  for (int lane = 0; lane < HM_LANES; lane++) total += xings[handle].n[lane];
  return total;
}

/* Take the configuration set, number the crossing and attach a pending swap */
int hm_xing_start(int handle, long long cycle, int payload, int inserted) {
  xing_t *xing = &xings[handle];
  int number = crossing_counter;
  xing->id_mismatch = 0;
  if (!inserted && (payload & 0xF) != (number & 0xF)) {
    number = (number & 0xFFF0) | (payload & 0xF);
    xing->id_mismatch = 1;
    counter_inc(0x13);
  }
  xing->number = number;
  crossing_counter = (number + 1) & 0xFFFF;
  if (swap_pending_flag) {
    active_bank ^= 1;
    swap_pending_flag = 0;
  }
  xing->bank = active_bank;
  xing->calibration = calibration_pending;
  calibration_pending = 0;
  xing->inserted = inserted;
  xing->late = 0;
  xing->cfg = live;
  hm_am_take_config(&xing->cfg.automask, cycle);
  xing->start_cycle = cycle;
  xing->started = 1;
  if (inserted) counter_inc(0x11);
  hm_spy_xing_start(handle, number, cycle);
  hm_trig_xing_start(handle, number, cycle);
  hm_hist_xing_start(handle);
  return number;
}

/* A real start replaced an inserted one within the guard interval */
void hm_xing_late(int handle, int payload, int restart_offset) {
  xing_t *xing = &xings[handle];
  xing->late = 1;
  xing->restart_offset = restart_offset;
  counter_inc(0x12);
  if ((payload & 0xF) != (xing->number & 0xF)) {
    xing->number = (xing->number & 0xFFF0) | (payload & 0xF);
    xing->id_mismatch = 1;
    crossing_counter = (xing->number + 1) & 0xFFFF;
    counter_inc(0x13);
  }
  hm_spy_xing_late(handle, xing->number);
  hm_trig_xing_late(handle, xing->number);
}

/* End of the readout window, as an offset from the start */
static int window_end(const xing_t *xing, int close_offset) {
  const hm_config_t *cfg = &xing->cfg;
  int end = xing->restart_offset + cfg->window_length;
  if (close_offset >= 0 && close_offset < end) end = close_offset;
  if (cfg->idle_close > 0) {
    static unsigned char busy[1 << 16];
    int first = -1, last = -1;
    memset(busy, 0, sizeof(busy));
    for (int lane = 0; lane < HM_LANES; lane++) {
      for (int index = 0; index < xing->n[lane]; index++) {
        int offset = xing->lane[lane][index].offset;
        if (offset < 0 || offset >= (1 << 16)) continue;
        busy[offset] = 1;
        if (first < 0 || offset < first) first = offset;
        if (offset > last) last = offset;
      }
    }
    if (first >= 0 && first < end) {
      int idle = 0;
      /* an inserted crossing's idle count waits for the end of the guard interval */
      int hold = xing->inserted && !xing->late ? wd_guard : -1;
      for (int offset = first + 1; offset < end; offset++) {
        if (offset < (1 << 16) && busy[offset]) {
          idle = 0;
        } else if (offset <= hold) {
          idle = 0;
        } else if (++idle == cfg->idle_close) {
          end = offset + 1;
          break;
        }
      }
    }
  }
  return end;
}

static int compare_pixels(int col_a, int row_a, int col_b, int row_b) {
  if (col_a != col_b) return col_a < col_b ? -1 : 1;
  if (row_a != row_b) return row_a < row_b ? -1 : 1;
  return 0;
}

/* Intake, masking and time correction of one lane */
static void lane_front(const xing_t *xing, int layer, int bus, int end, hm_layer_counts_t *counts,
                       int *nhits, int *cap_reached, int *mask_double) {
  const hm_config_t *cfg = &xing->cfg;
  const sched_t *words = xing->lane[layer * HM_BUSES + bus];
  int count = xing->n[layer * HM_BUSES + bus];
  static int acc_col[2048], acc_row[2048], acc_toa[2048], acc_tot[2048];
  int accepted = 0;

  for (int index = 0; index < count; index++) {
    uint32_t word = words[index].word;
    int col = (int)(word >> 23) & 0x1FF;
    int row = (int)(word >> 15) & 0xFF;
    int toa = (int)(word >> 7) & 0xFF;
    int tot = (int)(word >> 2) & 0x1F;
    if (words[index].offset >= end) {
      counter_inc(layer * 8 + 0);
      continue;
    }
    counts->received++;
    if (__builtin_popcount(word) & 1) {
      counts->rej[HM_REJ_PARITY]++;
      counter_inc(layer * 8 + 1);
    } else if ((col >> 6) != bus) {
      counts->rej[HM_REJ_RANGE]++;
      counter_inc(layer * 8 + 2);
    } else if (accepted > 0 &&
               compare_pixels(col, row, acc_col[accepted - 1], acc_row[accepted - 1]) == 0) {
      if (toa < acc_toa[accepted - 1]) acc_toa[accepted - 1] = toa;
      if (tot > acc_tot[accepted - 1]) acc_tot[accepted - 1] = tot;
      counts->rej[HM_REJ_DUPLICATE]++;
      counter_inc(layer * 8 + 3);
    } else if (accepted > 0 &&
               compare_pixels(col, row, acc_col[accepted - 1], acc_row[accepted - 1]) < 0) {
      counts->rej[HM_REJ_ORDER]++;
      counter_inc(layer * 8 + 4);
    } else if (accepted >= cfg->hit_cap) {
      counts->rej[HM_REJ_CAP]++;
      counter_inc(layer * 8 + 5);
      *cap_reached = 1;
    } else {
      acc_col[accepted] = col;
      acc_row[accepted] = row;
      acc_toa[accepted] = toa;
      acc_tot[accepted] = tot;
      accepted++;
    }
  }
  hm_hist_lane((int)(xing - xings), layer, acc_col, accepted);

  *nhits = 0;
  for (int index = 0; index < accepted; index++) {
    int local = acc_col[index] - HM_COLS_PER_BUS * bus;
    int mask_index = (local << 4) | (acc_row[index] >> 4);
    int mask_word = cfg->mask[layer][bus][mask_index];
    /* a corrected word masks as written, an uncorrectable one masks nothing */
    if (mask_error[layer][bus][mask_index] == 1) {
      counter_inc(0x20);
    } else if (mask_error[layer][bus][mask_index] == 2) {
      counter_inc(0x21);
      mask_word = 0;
      *mask_double = 1;
    }
    if ((mask_word >> (acc_row[index] & 15)) & 1) {
      counts->masked++;
      continue;
    }
    if (hm_am_hit(&cfg->automask, layer, bus, local, acc_row[index])) {
      counts->masked++;
      continue;
    }
    int walk = time_walk_enable ? cfg->timewalk[layer][acc_tot[index]] : 0;
    int time = acc_toa[index] - walk - cfg->offset[layer][acc_col[index] >> 3];
    hm_hit_t *hit = &hit_buf[layer][bus][(*nhits)++];
    hit->col = acc_col[index];
    hit->row = acc_row[index];
    hit->time = clampi(time, 0, 255);
    hit->tot = acc_tot[index];
    counts->clustered++;
  }
  hm_am_end(&cfg->automask, layer, bus);
}

static void expect_push(const expect_t *expect) {
  if (queue_count == EXPECT_QUEUE) {
    fail("expected-frame queue overflow");
    return;
  }
  expect_t *slot = &queue[(queue_head + queue_count) % EXPECT_QUEUE];
  free(slot->stubs);
  free(slot->clusters[0]);
  free(slot->clusters[1]);
  free(slot->table);
  free(slot->table_double);
  *slot = *expect;
  queue_count++;
}

/* Drop clusters of one bus for a planted body queue double error. Any of the bus's body clusters may
   share the word, so none of them may be wide, overflowed or in a candidate pair, they must all be stored
   or all discarded, and the crossing must reach no store or window limit. Returns 1 when the choice could
   change more than the counts. */
static int queue_body_drop(const xing_t *xing, int layer, int bus, int dropped, int *nclusters,
                           hm_cluster_stats_t *stats) {
  static int body[HM_MAX_CLUSTERS];
  const hm_back_cfg_t *back = &xing->cfg.back;
  int first = HM_COLS_PER_BUS * bus, last = first + HM_COLS_PER_BUS - 1;
  int count = 0, undetermined = 0, stored = 0;
  hm_pair_stats_t pstats;

  /* Find the body clusters of the bus */
  for (int index = 0; index < nclusters[layer]; index++) {
    const hm_cluster_t *cluster = &cluster_buf[layer][index];
    if (cluster->col_min < first || cluster->col_max > last) continue;
    if (!cluster->overflow && (cluster->col_min == first || cluster->col_max == last)) continue;
    body[count++] = index;
  }
  printf("model: crossing %d: double error in a body queue word of layer %d bus %d drops %d of its %d body "
         "clusters\n", xing->number, layer, bus, dropped, count);
  if (count < dropped) return 1;

  /* Check that the choice does not matter */
  for (int index = 0; index < count; index++) {
    const hm_cluster_t *cluster = &cluster_buf[layer][body[index]];
    int pairs = hm_cluster_pairs(cluster_buf[0], nclusters[0], cluster_buf[1], nclusters[1], back, layer,
                                 body[index]);
    if (index == 0) stored = hm_cluster_stored(cluster, layer, back);
    if (cluster->overflow || cluster->wide || hm_cluster_stored(cluster, layer, back) != stored || pairs > 0) {
      undetermined = 1;
    }
  }
  hm_candidates(cluster_buf[0], nclusters[0], cluster_buf[1], nclusters[1], back, NULL, 0, &pstats);
  if (pstats.store_limited || pstats.window_limited) undetermined = 1;

  /* Drop the first ones, from the back so that the indices hold */
  for (int index = dropped - 1; index >= 0; index--) {
    int at = body[index];
    memmove(&cluster_buf[layer][at], &cluster_buf[layer][at + 1],
            sizeof(hm_cluster_t) * (size_t)(nclusters[layer] - at - 1));
    nclusters[layer]--;
  }
  stats->clusters -= dropped;
  return undetermined;
}

/* Run the crossing through the chain and queue its expected frame */
void hm_xing_close(int handle, int close_offset, int resync) {
  xing_t *xing = &xings[handle];
  expect_t expect;
  hm_layer_counts_t counts[HM_LAYERS];
  int nclusters[HM_LAYERS];
  hm_cluster_stats_t cstats[HM_LAYERS];
  hm_pair_stats_t pstats;
  int cap_reached = 0;
  int mask_double = 0;
  int store_double = 0;
  int fragment_double = 0;
  int edge_double = 0;
  int end;
  long long last_hit = -1;

  if (!xing->started) {
    fail("crossing closed before it started");
    return;
  }
  memset(&expect, 0, sizeof(expect));
  memset(counts, 0, sizeof(counts));
  end = window_end(xing, close_offset);
  hm_am_window(xing->start_cycle + end - 1);
  hm_spy_xing_close(handle, end);
  hm_trig_xing_close(handle, end, xing->start_cycle + end);

  for (int lane = 0; lane < HM_LANES; lane++) {
    for (int index = 0; index < xing->n[lane]; index++) {
      if (xing->lane[lane][index].offset < end && xing->lane[lane][index].offset > last_hit) {
        last_hit = xing->lane[lane][index].offset;
      }
    }
  }

  for (int layer = 0; layer < HM_LAYERS; layer++) {
    const hm_hit_t *hits[HM_BUSES];
    int nhits[HM_BUSES];
    for (int bus = 0; bus < HM_BUSES; bus++) {
      lane_front(xing, layer, bus, end, &counts[layer], &nhits[bus], &cap_reached, &mask_double);
      hits[bus] = hit_buf[layer][bus];
    }
    memset(&cstats[layer], 0, sizeof(cstats[layer]));
    hm_cluster_set_frag_error(frag_error_boundary[layer], frag_error_side[layer], frag_error_row[layer],
                              frag_error_kind[layer]);
    hm_cluster_clear_edge_errors();
    for (int index = 0; index < edge_error_count[layer]; index++) {
      hm_cluster_add_edge_error(edge_error[layer][index].bus, edge_error[layer][index].last,
                                edge_error[layer][index].group, edge_error[layer][index].kind);
    }
    nclusters[layer] = hm_cluster_layer(hits, nhits, xing->cfg.toa_window, cluster_buf[layer],
                                        HM_MAX_CLUSTERS, &cstats[layer]);
    if (frag_error_kind[layer]) {
      int singles, doubles;
      hm_cluster_frag_counts(&singles, &doubles);
      if (singles + doubles == 0) fail("planted fragment store error matches no run that the walk reaches");
      for (int index = 0; index < singles; index++) counter_inc(0x2B);
      for (int index = 0; index < doubles; index++) counter_inc(0x2C);
      if (doubles) fragment_double = 1;
      hm_cluster_set_frag_error(0, 0, 0, 0);
      frag_error_kind[layer] = 0;
    }
    if (edge_error_count[layer]) {
      int singles, doubles;
      hm_cluster_edge_counts(&singles, &doubles);
      edge_counter_add(0, singles);
      edge_counter_add(1, doubles);
      if (doubles) edge_double = 1;
      printf("model: layer %d edge-column store errors read: %d single, %d double\n", layer, singles, doubles);
      hm_cluster_clear_edge_errors();
      edge_error_count[layer] = 0;
    }
  }

  /* A planted body queue error: a single error is corrected and counted once per word, and a double
     error drops the clusters of the word whose code words it hits. Which body clusters of the bus
     share that word is not specified, so the test must give the model clusters whose loss changes
     nothing but the counts, and the model checks that it does. */
  int queue_double = 0;
  for (int layer = 0; layer < HM_LAYERS; layer++) {
    int kind = queue_error_kind[layer];
    if (!kind) continue;
    queue_error_kind[layer] = 0;
    if (kind == 1) {
      counter_inc(0x2D);
      continue;
    }
    counter_inc(0x2E);
    queue_double = 1;
    if (queue_body_drop(xing, layer, queue_error_bus[layer], queue_error_dropped[layer], nclusters,
                        &cstats[layer])) {
      fail("the model cannot tell which clusters the planted body queue error drops");
    }
  }

  /* A planted store error hits the stored cluster with the given center. Every read of its word counts
     it: a bottom word is read once, by its own lane, and a top word once by each lane that reads it,
     which the specification fixes only for the lanes with a bottom that has it in the bend window. */
  int store_sure[2] = {0, 0}, store_possible[2] = {0, 0};
  for (int layer = 0; layer < HM_LAYERS; layer++) {
    int kind = store_error_kind[layer];
    int found = -1, sure = 0, possible = 0;
    if (!kind) continue;
    store_error_kind[layer] = 0;
    for (int index = 0; index < nclusters[layer] && found < 0; index++) {
      if (cluster_buf[layer][index].col_half == store_error_col[layer] &&
          cluster_buf[layer][index].row_half == store_error_row[layer]) {
        found = index;
      }
    }
    if (found < 0) {
      fail("planted store error matches no cluster");
      continue;
    }
    if (!hm_cluster_stored(&cluster_buf[layer][found], layer, &xing->cfg.back)) {
      fail("planted store error hits a cluster that is not stored");
      continue;
    }
    hm_store_reads(cluster_buf[0], nclusters[0], cluster_buf[1], nclusters[1], layer, found, &xing->cfg.back,
                   &sure, &possible);
    printf("model: crossing %d: %s error in the store word of layer %d cluster (%d, %d), read %d to %d times\n",
           xing->number, kind == 1 ? "single" : "double", layer, store_error_col[layer], store_error_row[layer],
           sure, possible);
    store_sure[kind - 1] += sure;
    store_possible[kind - 1] += possible;
    /* Every lane that could pair with a top reads it, so a double error drops it everywhere it matters */
    if (kind == 2) {
      memmove(&cluster_buf[layer][found], &cluster_buf[layer][found + 1],
              sizeof(hm_cluster_t) * (size_t)(nclusters[layer] - found - 1));
      nclusters[layer]--;
    }
  }
  counter_add_range(0x22, store_sure[0], store_possible[0]);
  counter_add_range(0x23, store_sure[1], store_possible[1]);
  store_double = store_sure[1];
  expect.slack[23] = store_possible[1] - store_sure[1];
  expect.store_sure[0] = store_sure[0];
  expect.store_sure[1] = store_sure[1];

  memset(&pstats, 0, sizeof(pstats));
  int passed = hm_correlate(cluster_buf[0], nclusters[0], cluster_buf[1], nclusters[1],
                            &xing->cfg.back, bank_word[xing->bank], bank_double[xing->bank],
                            stub_buf, HM_MAX_STUBS, &pstats);
  if (pstats.stubs_passed != passed) passed = pstats.stubs_passed;
  int kept_limit = xing->cfg.stub_limit < HM_BUFFER_STUBS ? xing->cfg.stub_limit : HM_BUFFER_STUBS;
  int emitted = passed < kept_limit ? passed : kept_limit;
  int truncated = passed - emitted;
  int stored = passed < HM_MAX_STUBS ? passed : HM_MAX_STUBS;
  expect.buffer_double = stub_buffer_error == 2;
  stub_buffer_error = 0;
  /* An error in the code of every stub: each stub is checked once, when it is read for sending */
  int buffer_every_double = 0;
  if (stub_buffer_every == 1) {
    for (int index = 0; index < emitted; index++) counter_inc(0x28);
  } else if (stub_buffer_every == 2) {
    for (int index = 0; index < emitted; index++) counter_inc(0x29);
    buffer_every_double = emitted > 0;
    truncated += emitted;
    emitted = 0;
  }
  stub_buffer_every = 0;

  expect.number = xing->number;
  expect.header = (1u << 28) | ((uint32_t)xing->bank << 21) | ((uint32_t)xing->calibration << 20) |
                  ((uint32_t)(resync != 0) << 19) | ((uint32_t)xing->inserted << 18) |
                  ((uint32_t)xing->late << 17) | ((uint32_t)xing->id_mismatch << 16) |
                  (uint32_t)(xing->number & 0xFFFF);
  for (int layer = 0; layer < HM_LAYERS; layer++) {
    int base = (1 - layer) * 8;
    expect.field[base + 0] = counts[layer].received;
    expect.field[base + 1] = counts[layer].clustered;
    expect.field[base + 2] = counts[layer].masked;
    for (int cause = 0; cause < HM_REJ_CAUSES; cause++) {
      expect.field[base + 3 + cause] = counts[layer].rej[cause];
    }
  }
  expect.field[16] = cstats[1].clusters;
  expect.field[17] = cstats[0].clusters;
  expect.field[18] = cstats[0].fragments_merged + cstats[1].fragments_merged;
  expect.field[19] = cstats[0].wide_clusters + cstats[1].wide_clusters;
  expect.field[20] = cstats[0].table_full_clusters + cstats[1].table_full_clusters;
  expect.field[21] = pstats.clusters_discarded;
  expect.field[22] = pstats.store_region_full;
  expect.field[23] = store_double;
  expect.field[24] = pstats.window_dropped;
  expect.field[25] = 0;
  expect.field[26] = passed;
  expect.field[27] = emitted;
  expect.field[28] = truncated;
  expect.field[29] = pstats.table_double;
  int flags = 0;
  if (truncated) flags |= HM_FLAG_STUB_TRUNCATED;
  if (expect.buffer_double || buffer_every_double) flags |= HM_FLAG_STUB_BUFFER_DOUBLE | HM_FLAG_STUB_TRUNCATED;
  if (mask_double) flags |= HM_FLAG_MASK_DOUBLE;
  if (store_double) flags |= HM_FLAG_STORE_DOUBLE;
  if (pstats.table_double) flags |= HM_FLAG_TABLE_DOUBLE;
  if (pstats.window_dropped) flags |= HM_FLAG_WINDOW_OVERFLOW;
  if (pstats.store_region_full) flags |= HM_FLAG_STORE_REGION_FULL;
  if (expect.field[20]) flags |= HM_FLAG_CLUSTER_TABLE_FULL;
  if (cap_reached) flags |= HM_FLAG_HIT_CAP_REACHED;
  if (fragment_double) flags |= HM_FLAG_FRAGMENT_DOUBLE;
  if (queue_double) flags |= HM_FLAG_QUEUE_DOUBLE;
  if (edge_double) flags |= HM_FLAG_EDGE_DOUBLE;
  expect.field[30] = flags;
  for (int index = 0; index < 31; index++) expect.field[index] = sat16(expect.field[index]);
  expect.nstubs = stored;
  expect.stubs = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)(stored + 1));
  for (int index = 0; index < stored; index++) expect.stubs[index] = stub_buf[index].word;
  expect.buffer_loose = buffer_loose;
  expect.limits = (pstats.store_limited ? LIMIT_STORE : 0) | (pstats.window_limited ? LIMIT_WINDOW : 0) |
                  (tolerant_all ? LIMIT_TEST : 0) | (truncated ? LIMIT_TRUNCATE : 0);
  expect.window_band_max = pstats.window_band_max;
  expect.store_lanes = pstats.store_lanes;
  if (pstats.window_band_max > band_load_max) band_load_max = pstats.window_band_max;
  expect.back = xing->cfg.back;
  expect.table = (unsigned long long *)malloc(sizeof(unsigned long long) * HM_TABLE_WORDS);
  expect.table_double = (unsigned char *)malloc(HM_TABLE_WORDS);
  memcpy(expect.table, bank_word[xing->bank], sizeof(unsigned long long) * HM_TABLE_WORDS);
  memcpy(expect.table_double, bank_double[xing->bank], HM_TABLE_WORDS);
  for (int layer = 0; layer < HM_LAYERS; layer++) {
    int count = nclusters[layer] < HM_MAX_CLUSTERS ? nclusters[layer] : HM_MAX_CLUSTERS;
    expect.nclusters[layer] = count;
    expect.clusters[layer] = (hm_cluster_t *)malloc(sizeof(hm_cluster_t) * (size_t)(count + 1));
    memcpy(expect.clusters[layer], cluster_buf[layer], sizeof(hm_cluster_t) * (size_t)count);
  }
  expect.last_hit_cycle = last_hit >= 0 ? xing->start_cycle + last_hit : xing->start_cycle;
  expect.start_cycle = xing->start_cycle;
  expect.window_end_cycle = xing->start_cycle + end - 1;
  if (passed > passed_max) passed_max = passed;
  closed_history[closed_count % CLOSED_HISTORY].number = expect.number;
  memcpy(closed_history[closed_count % CLOSED_HISTORY].field, expect.field, sizeof(expect.field));
  closed_count++;
  for (int index = 0; index < pstats.table_double; index++) counter_inc(0x25);
  for (int index = 0; index < expect.field[20]; index++) counter_inc(0x2A);
  expect_push(&expect);

  printf("model: crossing %d closed at offset %d: received %d/%d clustered %d/%d clusters %d/%d "
         "passed %d, band load %d of %d%s%s\n",
         xing->number, end, counts[0].received, counts[1].received, counts[0].clustered,
         counts[1].clustered, cstats[0].clusters, cstats[1].clusters, passed, pstats.window_band_max,
         HM_BAND_ENTRIES, pstats.store_limited ? ", store overflow" : "",
         pstats.window_limited ? ", window capacity exceeded" : "");
  fflush(stdout);
  xing->used = 0;
  xing->started = 0;
}

/* Drop a crossing that never started; its words count as out of window while running */
void hm_xing_discard(int handle, int running) {
  xing_t *xing = &xings[handle];
  if (running) {
    for (int lane = 0; lane < HM_LANES; lane++) {
      for (int index = 0; index < xing->n[lane]; index++) counter_inc((lane / HM_BUSES) * 8);
    }
  }
  xing->used = 0;
  xing->started = 0;
}

/* Output checking */

static const char *field_names[TRAILER_FIELDS] = {
    "L1 received", "L1 clustered", "L1 masked", "L1 rej_parity", "L1 rej_range",
    "L1 rej_duplicate", "L1 rej_order", "L1 rej_cap", "L0 received", "L0 clustered",
    "L0 masked", "L0 rej_parity", "L0 rej_range", "L0 rej_duplicate", "L0 rej_order",
    "L0 rej_cap", "L1 clusters", "L0 clusters", "fragments_merged", "wide_clusters",
    "table_full_clusters", "clusters_discarded", "store_region_full", "store_double",
    "window_dropped", "bottoms_unprocessed", "stubs_passed", "stubs_emitted",
    "stubs_truncated", "table_double", "flags", "crc"};

static int cmp_u32(const void *a, const void *b) {
  uint32_t x = *(const uint32_t *)a, y = *(const uint32_t *)b;
  return x < y ? -1 : (x > y ? 1 : 0);
}

static const expect_t *debug_expect;

/* Clusters of the model near a stub word, to make a short failing case */
static void print_neighbourhood(uint32_t word) {
  int col_half = (int)(word >> 22) & 0x3FF;
  int row_half = (int)(word >> 13) & 0x1FF;
  printf("model:   stub col_half %d row_half %d bend %d dt_bin %d rt_bin %d quality %d\n", col_half,
         row_half, ((int)(word >> 8) & 0x1F) - (((word >> 12) & 1) ? 32 : 0), (int)(word >> 5) & 7,
         (int)(word >> 3) & 3, (int)word & 7);
  if (!debug_expect) return;
  for (int layer = 0; layer < HM_LAYERS; layer++) {
    for (int index = 0; index < debug_expect->nclusters[layer]; index++) {
      const hm_cluster_t *c = &debug_expect->clusters[layer][index];
      if (abs(c->col_half - col_half) <= 40 && abs(c->row_half - row_half) <= 12) {
        printf("model:     layer %d cluster cols %d-%d rows %d-%d time %d tot %d wide %d overflow %d "
               "region %d edge %d\n",
               layer, c->col_min, c->col_max, c->row_min, c->row_max, c->time_min, c->tot_sum,
               c->wide, c->overflow, c->region, c->edge);
      }
    }
  }
}

/* Every received stub must be in the expected multiset */
static int stubs_subset(const uint32_t *seen, int nseen, const uint32_t *expected, int nexpected) {
  uint32_t *a = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)(nseen + 1));
  uint32_t *b = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)(nexpected + 1));
  int missing = 0;
  memcpy(a, seen, sizeof(uint32_t) * (size_t)nseen);
  memcpy(b, expected, sizeof(uint32_t) * (size_t)nexpected);
  qsort(a, (size_t)nseen, sizeof(uint32_t), cmp_u32);
  qsort(b, (size_t)nexpected, sizeof(uint32_t), cmp_u32);
  int j = 0;
  for (int i = 0; i < nseen; i++) {
    while (j < nexpected && b[j] < a[i]) j++;
    if (j < nexpected && b[j] == a[i]) {
      j++;
    } else {
      if (missing < 4) {
        printf("model:   stub 0x%08x not matched\n", a[i]);
        print_neighbourhood(a[i]);
      }
      missing++;
    }
  }
  free(a);
  free(b);
  return missing;
}

static int flip_mode;
static int check_flipped_frame(expect_t *expect, const int *field, const uint32_t *stubs, int nstubs,
                               long long cycle, int before);

static void check_frame(long long cycle) {
  int nstubs = frame_len - 1 - 1 - HM_TRAILER_WORDS;
  const uint32_t *stubs = &frame_words[1];
  const uint32_t *body = &frame_words[frame_len - HM_TRAILER_WORDS];
  uint32_t trailer_header = frame_words[frame_len - HM_TRAILER_WORDS - 1];
  int field[TRAILER_FIELDS];
  int before = errors;
  char text[256];

  for (int index = 0; index < HM_TRAILER_WORDS; index++) {
    field[2 * index] = (int)(body[index] >> 16);
    field[2 * index + 1] = (int)(body[index] & 0xFFFF);
  }

  /* Check the frame on its own */
  uint16_t crc = 0xFFFF;
  for (int index = 0; index < frame_len - 1; index++) crc = hm_crc16_bits(crc, frame_words[index], 32);
  crc = hm_crc16_bits(crc, frame_words[frame_len - 1] >> 16, 16);
  if (crc != field[31]) {
    snprintf(text, sizeof(text), "frame %u: CRC 0x%04x, computed 0x%04x", frame_words[0] & 0xFFFF,
             field[31], crc);
    fail(text);
  }
  if ((trailer_header & 0xFFFF) != (frame_words[0] & 0xFFFF) || (trailer_header >> 16) != 0x2000) {
    snprintf(text, sizeof(text), "trailer header 0x%08x does not match header 0x%08x",
             trailer_header, frame_words[0]);
    fail(text);
  }
  for (int layer = 0; layer < 2; layer++) {
    int sum = 0;
    for (int index = 1; index < 8; index++) sum += field[layer * 8 + index];
    if (sum != field[layer * 8]) {
      snprintf(text, sizeof(text), "frame %u: layer field group %d received %d, accounted %d",
               frame_words[0] & 0xFFFF, layer, field[layer * 8], sum);
      fail(text);
    }
  }
  if (field[27] + field[28] != field[26]) {
    snprintf(text, sizeof(text), "frame %u: emitted %d + truncated %d != passed %d",
             frame_words[0] & 0xFFFF, field[27], field[28], field[26]);
    fail(text);
  }
  if (field[27] != nstubs) {
    snprintf(text, sizeof(text), "frame %u: emitted %d but %d stub words",
             frame_words[0] & 0xFFFF, field[27], nstubs);
    fail(text);
  }

  /* Compare with the model */
  if (queue_count == 0) {
    snprintf(text, sizeof(text), "unexpected frame 0x%08x", frame_words[0]);
    fail(text);
    return;
  }
  expect_t *expect = &queue[queue_head];
  debug_expect = expect;
  queue_head = (queue_head + 1) % EXPECT_QUEUE;
  queue_count--;
  frames_checked++;

  if (frame_words[0] != expect->header) {
    snprintf(text, sizeof(text), "frame header 0x%08x, expected 0x%08x", frame_words[0],
             expect->header);
    fail(text);
  }
  if (flip_mode && check_flipped_frame(expect, field, stubs, nstubs, cycle, before)) return;
  int limits = expect->limits;
  if (field[25] > 0) {
    aborted_frames++;
    printf("model: frame %d: correlation aborted with %d bottoms unprocessed\n", expect->number,
           field[25]);
    limits |= LIMIT_ABORT;
  }
  /* A full buffer or a double error in it truncates stubs that the model cannot pick */
  if ((expect->buffer_loose || expect->buffer_double) && field[28] > 0) limits |= LIMIT_TRUNCATE;
  /* A double error drops the unsent stubs of one buffer word, one to four of them */
  if (expect->buffer_double) {
    int dropped = field[28] - expect->field[28];
    if (dropped < 1 || dropped > 4 || field[27] != expect->field[27] - dropped) {
      snprintf(text, sizeof(text), "frame %d: emitted %d truncated %d, expected %d and %d with one to four "
               "stubs of a word dropped", expect->number, field[27], field[28], expect->field[27],
               expect->field[28]);
      fail(text);
    }
    buffer_double_dropped += dropped;
  }
  /* A full buffer may truncate more than the stub limit; the flag is checked with the others below */
  if (expect->buffer_loose) {
    if (field[27] > expect->field[27]) {
      snprintf(text, sizeof(text), "frame %d: emitted %d, more than the %d the stub limit keeps",
               expect->number, field[27], expect->field[27]);
      fail(text);
    }
    if (field[28] > expect->field[28]) buffer_truncated_frames++;
  }
  /* A window-limited crossing may drop tops in any lane, but only a counted drop can cost a
     candidate; a store overflow cuts the lanes that read the full region */
  int lanes_cut = 0;
  if ((limits & LIMIT_TEST) || ((limits & LIMIT_WINDOW) && field[24] > 0)) {
    lanes_cut = 0xFF;
  } else if (limits & LIMIT_STORE) {
    lanes_cut = expect->store_lanes;
  }
  int loose_counts = lanes_cut || (limits & LIMIT_ABORT);
  int window_free = limits & (LIMIT_WINDOW | LIMIT_TEST);

  /* An aborted correlation stops reading the stores, so no store read of a planted error is sure */
  int low[TRAILER_FIELDS], high[TRAILER_FIELDS];
  for (int index = 0; index < TRAILER_FIELDS; index++) {
    low[index] = expect->field[index];
    high[index] = expect->field[index] + expect->slack[index];
  }
  if (limits & LIMIT_ABORT) {
    low[23] = 0;
    for (int kind = 0; kind < 2; kind++) {
      counters[0x22 + kind] -= expect->store_sure[kind];
      counter_slack[0x22 + kind] += expect->store_sure[kind];
    }
  }

  /* Trailer fields; the stub counts are free only where clusters or bottoms may be lost */
  for (int index = 0; index < 31; index++) {
    int got = field[index], want = expect->field[index];
    int loose = 0;
    if (loose_counts && (index == 26 || index == 27 || index == 28 || index == 29)) loose = 1;
    if (index == 24 && window_free) loose = 1;
    if (index == 22 && (limits & LIMIT_TEST)) loose = 1;
    if (index == 25 && (limits & LIMIT_ABORT)) loose = 1;
    if ((expect->buffer_loose || expect->buffer_double) && (index == 27 || index == 28)) loose = 1;
    if (index == 30) {
      int free_bits = 0;
      if (loose_counts) free_bits |= HM_FLAG_STUB_TRUNCATED | HM_FLAG_TABLE_DOUBLE;
      if (window_free) free_bits |= HM_FLAG_WINDOW_OVERFLOW;
      if (limits & LIMIT_TEST) free_bits |= HM_FLAG_STORE_REGION_FULL;
      if (limits & LIMIT_ABORT) free_bits |= HM_FLAG_CORRELATION_ABORTED;
      if (expect->buffer_loose) free_bits |= HM_FLAG_STUB_TRUNCATED;
      if (low[23] == 0 && high[23] > 0) free_bits |= HM_FLAG_STORE_DOUBLE;
      got &= ~free_bits;
      want &= ~free_bits;
    } else if (low[index] < want || high[index] > want) {
      if (!loose && (got < low[index] || got > high[index])) {
        snprintf(text, sizeof(text), "frame %d: trailer %s = %d, expected %d to %d", expect->number,
                 field_names[index], got, low[index], high[index]);
        fail(text);
      }
      continue;
    }
    if (!loose && got != want) {
      if (index == 24) {
        snprintf(text, sizeof(text),
                 "frame %d: window_dropped = %d where no drop is allowed (at most %d tops in one band, "
                 "%d entries)",
                 expect->number, got, expect->window_band_max, HM_BAND_ENTRIES);
      } else {
        snprintf(text, sizeof(text), "frame %d: trailer %s = %d, expected %d", expect->number,
                 field_names[index], got, want);
      }
      fail(text);
    }
  }

  /* Every flag follows its count */
  {
    static const struct {
      int flag, field;
      const char *name;
    } follows[] = {{HM_FLAG_WINDOW_OVERFLOW, 24, "window_overflow"},
                   {HM_FLAG_STORE_REGION_FULL, 22, "store_region_full"},
                   {HM_FLAG_STORE_DOUBLE, 23, "store_double"},
                   {HM_FLAG_CORRELATION_ABORTED, 25, "correlation_aborted"},
                   {HM_FLAG_STUB_TRUNCATED, 28, "stub_truncated"},
                   {HM_FLAG_TABLE_DOUBLE, 29, "table_double"}};
    for (int index = 0; index < (int)(sizeof follows / sizeof follows[0]); index++) {
      int flag = (field[30] & follows[index].flag) != 0;
      int count = field[follows[index].field] != 0;
      if (flag != count) {
        snprintf(text, sizeof(text), "frame %d: flag %s is %d with its count %d", expect->number,
                 follows[index].name, flag, field[follows[index].field]);
        fail(text);
      }
    }
  }
  if (field[24] > 0) {
    window_drop_frames++;
    window_drop_total += field[24];
  }

  /* Stubs, lane by lane of the bottom cluster: exact, a subset where only truncation or an abort
     cut them, and each a real pair in a lane that a store or window limit touches */
  int lost = 0, unexpected = 0, bad = 0, subset_lanes = 0;
  uint32_t *lane_seen = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)(nstubs + 1));
  uint32_t *lane_want = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)(expect->nstubs + 1));
  for (int lane = 0; lane < HM_REGIONS; lane++) {
    int nseen = 0, nwant = 0;
    for (int index = 0; index < nstubs; index++) {
      if ((int)(stubs[index] >> 29) == lane) lane_seen[nseen++] = stubs[index];
    }
    for (int index = 0; index < expect->nstubs; index++) {
      if ((int)(expect->stubs[index] >> 29) == lane) lane_want[nwant++] = expect->stubs[index];
    }
    int lane_lost = stubs_subset(lane_want, nwant, lane_seen, nseen);
    lost += lane_lost;
    if ((lanes_cut >> lane) & 1) {
      for (int index = 0; index < nseen; index++) {
        if (!hm_stub_possible(expect->clusters[0], expect->nclusters[0], expect->clusters[1],
                              expect->nclusters[1], &expect->back, expect->table, expect->table_double,
                              lane_seen[index])) {
          if (bad < 4) {
            printf("model:   stub 0x%08x comes from no stored pair\n", lane_seen[index]);
            print_neighbourhood(lane_seen[index]);
          }
          bad++;
        }
      }
    } else if (limits & (LIMIT_ABORT | LIMIT_TRUNCATE)) {
      subset_lanes |= 1 << lane;
      unexpected += stubs_subset(lane_seen, nseen, lane_want, nwant);
    } else {
      int lane_unexpected = stubs_subset(lane_seen, nseen, lane_want, nwant);
      unexpected += lane_unexpected;
      if (lane_lost || lane_unexpected) {
        snprintf(text, sizeof(text), "frame %d lane %d: %d stubs, expected %d (%d unexpected, %d missing)",
                 expect->number, lane, nseen, nwant, lane_unexpected, lane_lost);
        fail(text);
      }
    }
  }
  free(lane_seen);
  free(lane_want);
  if (bad) {
    snprintf(text, sizeof(text), "frame %d: %d stubs come from no stored pair", expect->number, bad);
    fail(text);
  }
  if (subset_lanes && unexpected) {
    snprintf(text, sizeof(text), "frame %d: %d stubs not in the model's passed set", expect->number,
             unexpected);
    fail(text);
  }
  char mode[64];
  char reasons[96];
  if (lanes_cut == 0xFF) {
    snprintf(mode, sizeof(mode), "as real pairs");
  } else if (lanes_cut) {
    snprintf(mode, sizeof(mode), "as real pairs in lanes 0x%02x", lanes_cut);
  } else {
    snprintf(mode, sizeof(mode), subset_lanes ? "as a subset" : "exactly");
  }
  snprintf(reasons, sizeof(reasons), "%s%s%s%s%s", limits & LIMIT_STORE ? ", store overflow" : "",
           limits & LIMIT_WINDOW ? ", window capacity" : "", limits & LIMIT_ABORT ? ", aborted" : "",
           limits & LIMIT_TRUNCATE ? ", truncated" : "", limits & LIMIT_TEST ? ", loose test" : "");

  /* A lost stub must show in the trailer, unless truncation explains it */
  if (lost && !(limits & (LIMIT_TRUNCATE | LIMIT_TEST)) && field[28] == 0 && field[22] == 0 &&
      field[24] == 0 && field[25] == 0) {
    snprintf(text, sizeof(text), "frame %d: %d of the model's stubs missing with no drop counted",
             expect->number, lost);
    fail(text);
  }

  if (mode[0] == 'e') {
    exact_frames++;
  } else {
    loose_frames++;
    if (exact_required) {
      snprintf(text, sizeof(text), "frame %d: checked %s, but this test requires the exact check",
               expect->number, mode);
      fail(text);
    }
  }

  int latency = (int)(cycle - expect->last_hit_cycle);
  if (field[26] <= 512 && latency > latency_max) latency_max = latency;
  printf("model: frame %d checked %s%s: %d stubs of %d, window_dropped %d, latency %d cycles%s\n",
         expect->number, mode, reasons, nstubs, expect->nstubs, field[24], latency,
         errors == before ? "" : ", MISMATCH");
  fflush(stdout);
  counter_inc(0x17);
  free(expect->stubs);
  expect->stubs = NULL;
}

/* Feed one output word; returns the errors found with it */
int hm_out_word(long long cycle, unsigned int data, int ctrl) {
  int before = errors;
  char text[160];
  if (parse_state == 0) {
    if (!hm_spy_in_segment()) {
      int trig = hm_trig_out_word(cycle, data, ctrl);
      if (trig >= 0) return trig;
    }
    int spy = hm_spy_out_word(cycle, data, ctrl);
    if (spy >= 0) return spy;
  }
  switch (parse_state) {
    case 0:
      if (ctrl && data == HM_IDLE_WORD) break;
      if (ctrl && (data >> 28) == 1) {
        if (((data >> 24) & 0xF) != 0) {
          snprintf(text, sizeof(text), "header 0x%08x has frame type %u", data, (data >> 24) & 0xF);
          fail(text);
        }
        frame_len = 0;
        frame_words[frame_len++] = data;
        parse_state = 1;
      } else {
        snprintf(text, sizeof(text), "cycle %lld: word 0x%08x ctrl %d outside a frame", cycle,
                 data, ctrl);
        fail(text);
      }
      break;
    case 1:
      if (ctrl && data == HM_IDLE_WORD) {
        /* idle words may fill any gap inside a frame and are not part of its CRC */
        idle_fill++;
      } else if (!ctrl) {
        if (frame_len < 1 + HM_MAX_STUBS) {
          frame_words[frame_len++] = data;
        } else {
          fail("frame longer than the model can hold");
          parse_state = 0;
        }
      } else if ((data >> 28) == 2) {
        frame_words[frame_len++] = data;
        body_count = 0;
        parse_state = 2;
      } else {
        snprintf(text, sizeof(text), "cycle %lld: control word 0x%08x inside a frame", cycle, data);
        fail(text);
        parse_state = (data >> 28) == 1 ? 1 : 0;
        frame_len = 0;
        if (parse_state) frame_words[frame_len++] = data;
      }
      break;
    default:
      if (ctrl && data == HM_IDLE_WORD) {
        idle_fill++;
        break;
      }
      if (ctrl) {
        snprintf(text, sizeof(text), "cycle %lld: control word 0x%08x in a trailer body", cycle,
                 data);
        fail(text);
        parse_state = 0;
        break;
      }
      frame_words[frame_len++] = data;
      if (++body_count == HM_TRAILER_WORDS) {
        check_frame(cycle);
        hm_trig_frame_end(cycle);
        parse_state = 0;
      }
      break;
  }
  return errors - before;
}

int hm_frames_pending(void) { return queue_count; }

int hm_frames_checked(void) { return frames_checked; }

int hm_errors(void) { return errors + hm_spy_errors() + hm_trig_errors(); }

int hm_latency_max(void) { return latency_max; }

void hm_latency_clear(void) { latency_max = 0; }

int hm_idle_fill(void) { return idle_fill; }

int hm_aborted_frames(void) { return aborted_frames; }

int hm_passed_max(void) { return passed_max; }

int hm_expected_rej_total(int layer, int cause) { return counters[layer * 8 + cause]; }

void hm_set_tolerant(int on) { tolerant_all = on; }

void hm_mask_error(int layer, int bus, int word, int kind) {
  mask_error[layer & 1][bus & 7][word & 0x3FF] = (unsigned char)kind;
}

void hm_store_error(int layer, int col_half, int row_half, int kind) {
  store_error_kind[layer & 1] = kind;
  store_error_col[layer & 1] = col_half;
  store_error_row[layer & 1] = row_half;
}

void hm_stub_buffer_error(int kind) { stub_buffer_error = kind; }

void hm_queue_error(int layer, int bus, int kind, int dropped) {
  queue_error_kind[layer & 1] = kind;
  queue_error_bus[layer & 1] = bus & 7;
  queue_error_dropped[layer & 1] = dropped;
}

void hm_frag_error(int layer, int boundary, int side, int row, int kind) {
  frag_error_kind[layer & 1] = kind;
  frag_error_boundary[layer & 1] = boundary;
  frag_error_side[layer & 1] = side;
  frag_error_row[layer & 1] = row;
}

/* An edge-column store word of the next crossing closed: bus, last 0 for the bus's first column or 1 for
   its last, row group and kind. Several words of a layer can be named for one crossing. */
void hm_edge_error(int layer, int bus, int last, int group, int kind) {
  int count = edge_error_count[layer & 1];
  if (count == EDGE_ERRORS_MAX) {
    fail("too many edge-column store errors for one crossing");
    return;
  }
  edge_error[layer & 1][count].bus = bus;
  edge_error[layer & 1][count].last = last;
  edge_error[layer & 1][count].group = group;
  edge_error[layer & 1][count].kind = kind;
  edge_error_count[layer & 1] = count + 1;
}

void hm_stub_buffer_error_every(int kind) { stub_buffer_every = kind; }

void hm_readback_running(int on) { readback_running = on; }

void hm_set_buffer_loose(int on) { buffer_loose = on; }

int hm_buffer_truncated_frames(void) { return buffer_truncated_frames; }

int hm_buffer_double_dropped(void) { return buffer_double_dropped; }
void hm_require_exact(int on) { exact_required = on; }

/* Trailer field of the last closed crossing with this number; -1 when none is kept */
int hm_expected_field(int number, int index) {
  int oldest = closed_count > CLOSED_HISTORY ? closed_count - CLOSED_HISTORY : 0;
  if (index < 0 || index >= TRAILER_FIELDS) return -1;
  for (int at = closed_count - 1; at >= oldest; at--) {
    if (closed_history[at % CLOSED_HISTORY].number == (number & 0xFFFF)) {
      return closed_history[at % CLOSED_HISTORY].field[index];
    }
  }
  return -1;
}

int hm_exact_frames(void) { return exact_frames; }

int hm_loose_frames(void) { return loose_frames; }

int hm_window_drop_frames(void) { return window_drop_frames; }

int hm_window_drop_total(void) { return window_drop_total; }

int hm_band_load_max(void) { return band_load_max; }

void hm_note(const char *text) {
  printf("model: %s\n", text);
  fflush(stdout);
}

/* Frame the model expects next, stubs in model order; returns its length */
int hm_expected_frame(unsigned int *words, int max_words) {
  if (queue_count == 0) return 0;
  const expect_t *expect = &queue[queue_head];
  int emitted = expect->field[27];
  int length = 0;
  if (max_words < emitted + 2 + HM_TRAILER_WORDS) return -1;
  words[length++] = expect->header;
  for (int index = 0; index < emitted && index < expect->nstubs; index++) {
    words[length++] = expect->stubs[index];
  }
  words[length++] = (2u << 28) | (uint32_t)(expect->number & 0xFFFF);
  uint16_t crc = 0xFFFF;
  for (int index = 0; index < length; index++) crc = hm_crc16_bits(crc, words[index], 32);
  for (int index = 0; index < HM_TRAILER_WORDS; index++) {
    uint32_t word = ((uint32_t)expect->field[2 * index] << 16);
    if (index < HM_TRAILER_WORDS - 1) {
      word |= (uint32_t)expect->field[2 * index + 1];
      crc = hm_crc16_bits(crc, word, 32);
    } else {
      crc = hm_crc16_bits(crc, word >> 16, 16);
      word |= crc;
    }
    words[length++] = word;
  }
  return length;
}

/* Random double flips in SRAM words

   The testbench notes every flip with its kind and cycle. A frame that carries the uncorrectable-error
   flag of a kind the model did not plant is checked against the flips that could reach it: a word of
   the mask or the table keeps its error until the test flips it back, so it reaches every crossing
   read in between, while a fragment store, edge store, body queue, cluster store or stub buffer word is
   written by its crossing before it is read, so a flip reaches only the crossings that had started and
   not yet been sent. The fields downstream of the earliest stage hit are then free, and every field before it must
   be exact. */

#define FLIP_MAX 65536
#define FLIP_MASK_READ_MARGIN 32
#define FLIP_START_MARGIN 2

static const struct {
  int flag, persistent, first_free;
  const char *name;
} flip_kinds[HM_FLIP_KINDS] = {
    {HM_FLAG_MASK_DOUBLE, 1, 1, "mask"},
    {HM_FLAG_FRAGMENT_DOUBLE, 0, 16, "fragment store"},
    {HM_FLAG_STORE_DOUBLE, 0, 23, "cluster store"},
    {HM_FLAG_TABLE_DOUBLE, 1, 26, "table"},
    {HM_FLAG_STUB_BUFFER_DOUBLE, 0, 27, "stub buffer"},
    {HM_FLAG_QUEUE_DOUBLE, 0, 16, "body queue"},
    {HM_FLAG_EDGE_DOUBLE, 0, 16, "edge store"},
};

static int flip_count;
static int flip_kind[FLIP_MAX];
static long long flip_cycle[FLIP_MAX], flip_until[FLIP_MAX];
static int flip_frames[HM_FLIP_KINDS], flip_excused;
static int flip_mask_empty;
static long long flip_field_sum[TRAILER_FIELDS];

void hm_flip_mode(int on) { flip_mode = on; }

/* With nothing masked, a mask word with a double error masks nothing either, so only its flag moves */
void hm_flip_mask_empty(int on) { flip_mask_empty = on; }

/* Returns the flip's number, which a later repair names */
int hm_flip_note(int kind, long long cycle) {
  if (flip_count == FLIP_MAX) {
    fail("too many SRAM flips for the model");
    return -1;
  }
  flip_kind[flip_count] = kind;
  flip_cycle[flip_count] = cycle;
  flip_until[flip_count] = -1;
  return flip_count++;
}

/* A mask or table flip flipped back: crossings that start later read the word intact */
void hm_flip_repaired(int index, long long cycle) {
  if (index >= 0 && index < flip_count) flip_until[index] = cycle;
}

int hm_flip_frames(int kind) { return kind >= 0 && kind < HM_FLIP_KINDS ? flip_frames[kind] : 0; }

int hm_flip_excused(void) { return flip_excused; }

long long hm_flip_field_sum(int index) {
  return index >= 0 && index < TRAILER_FIELDS ? flip_field_sum[index] : 0;
}

/* Whether a flip of this kind could have reached the crossing of this frame */
static int flip_reaches(int kind, const expect_t *expect, long long frame_end) {
  for (int index = 0; index < flip_count; index++) {
    long long at = flip_cycle[index];
    if (flip_kind[index] != kind || at >= frame_end) continue;
    if (kind == HM_FLIP_MASK && at > expect->window_end_cycle + FLIP_MASK_READ_MARGIN) continue;
    if (!flip_kinds[kind].persistent && expect->start_cycle > at + FLIP_START_MARGIN) continue;
    if (flip_until[index] >= 0 && expect->start_cycle > flip_until[index] + FLIP_START_MARGIN) continue;
    return 1;
  }
  return 0;
}

/* Trailer field that each flag follows, or -1 */
static int flag_field(int flag) {
  switch (flag) {
    case HM_FLAG_CLUSTER_TABLE_FULL: return 20;
    case HM_FLAG_STORE_REGION_FULL: return 22;
    case HM_FLAG_STORE_DOUBLE: return 23;
    case HM_FLAG_WINDOW_OVERFLOW: return 24;
    case HM_FLAG_CORRELATION_ABORTED: return 25;
    case HM_FLAG_STUB_TRUNCATED: return 28;
    case HM_FLAG_TABLE_DOUBLE: return 29;
    default: return -1;
  }
}

/* Returns 1 when the frame carries a double-error flag that the model did not plant, and checks it */
static int check_flipped_frame(expect_t *expect, const int *field, const uint32_t *stubs, int nstubs,
                               long long cycle, int before) {
  char text[256];
  int seen_flags = field[30];
  int first_free = TRAILER_FIELDS;
  int kinds = 0;

  for (int index = 0; index < 31; index++) flip_field_sum[index] += field[index];
  for (int kind = 0; kind < HM_FLIP_KINDS; kind++) {
    if (seen_flags & flip_kinds[kind].flag) flip_frames[kind]++;
    if (!(seen_flags & ~expect->field[30] & flip_kinds[kind].flag)) continue;
    kinds |= 1 << kind;
    if (!flip_reaches(kind, expect, cycle)) {
      snprintf(text, sizeof(text), "frame %d: %s double-error flag set, but no %s flip could reach the crossing",
               expect->number, flip_kinds[kind].name, flip_kinds[kind].name);
      fail(text);
    }
    if (kind == HM_FLIP_MASK && flip_mask_empty) continue;
    if (flip_kinds[kind].first_free < first_free) first_free = flip_kinds[kind].first_free;
  }
  if (!kinds) return 0;

  /* Fields and flags that the earliest stage hit may change */
  int free_field[TRAILER_FIELDS];
  int free_flags = 0;
  for (int index = 0; index < TRAILER_FIELDS; index++) free_field[index] = index >= first_free && index < 30;
  /* A mask error moves hits between masked and clustered, never across the intake's counts */
  if (first_free == flip_kinds[HM_FLIP_MASK].first_free) {
    for (int index = 0; index < 16; index++) free_field[index] = 0;
    free_field[1] = free_field[2] = free_field[9] = free_field[10] = 1;
  }
  for (int kind = 0; kind < HM_FLIP_KINDS; kind++) {
    if (kinds & (1 << kind)) free_flags |= flip_kinds[kind].flag;
  }
  for (int bit = 0; bit < 16; bit++) {
    int follows = flag_field(1 << bit);
    if (follows >= 0 && free_field[follows]) free_flags |= 1 << bit;
  }

  for (int index = 0; index < 31; index++) {
    int got = field[index], want = expect->field[index];
    if (index == 30) {
      got &= ~free_flags;
      want &= ~free_flags;
    } else if (free_field[index]) {
      continue;
    }
    if (got != want && !(got > want && got <= want + expect->slack[index])) {
      snprintf(text, sizeof(text), "frame %d: trailer %s = %d, expected %d, before the stage that a flip hit",
               expect->number, field_names[index], got, want);
      fail(text);
    }
  }

  /* Every flag still follows its count */
  for (int bit = 0; bit < 16; bit++) {
    int follows = flag_field(1 << bit);
    if (follows < 0) continue;
    if (((field[30] >> bit) & 1) != (field[follows] != 0)) {
      snprintf(text, sizeof(text), "frame %d: flag bit %d is %d with its count %s = %d", expect->number, bit,
               (field[30] >> bit) & 1, field_names[follows], field[follows]);
      fail(text);
    }
  }

  /* A flag alone changes no stub, and a stub buffer error only drops stubs */
  if (first_free == TRAILER_FIELDS) {
    int lost = stubs_subset(expect->stubs, expect->nstubs, stubs, nstubs);
    int unexpected = stubs_subset(stubs, nstubs, expect->stubs, expect->nstubs);
    if (lost || unexpected) {
      snprintf(text, sizeof(text), "frame %d: %d stubs, expected %d (%d unexpected, %d missing)", expect->number,
               nstubs, expect->nstubs, unexpected, lost);
      fail(text);
    }
  } else if (first_free == flip_kinds[HM_FLIP_STUB_BUFFER].first_free) {
    int unexpected = stubs_subset(stubs, nstubs, expect->stubs, expect->nstubs);
    if (unexpected || field[27] > expect->field[27]) {
      snprintf(text, sizeof(text), "frame %d: %d stubs emitted, %d not among the model's %d, after a stub "
               "buffer flip", expect->number, field[27], unexpected, expect->field[27]);
      fail(text);
    }
  }

  if (errors == before) flip_excused++;
  printf("model: frame %d checked against double flips in", expect->number);
  for (int kind = 0; kind < HM_FLIP_KINDS; kind++) {
    if (kinds & (1 << kind)) printf(" %s", flip_kinds[kind].name);
  }
  printf(" (%s%s free): %d stubs of %d%s\n", first_free < TRAILER_FIELDS ? "fields from " : "flags",
         first_free < TRAILER_FIELDS ? field_names[first_free] : "", nstubs, expect->nstubs,
         errors == before ? "" : ", MISMATCH");
  fflush(stdout);
  loose_frames++;
  counter_inc(0x17);
  free(expect->stubs);
  expect->stubs = NULL;
  return 1;
}
