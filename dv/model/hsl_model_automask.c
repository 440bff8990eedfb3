/* Auto-mask reference model */
#include "hsl_model_automask.h"

#include <stdio.h>
#include <string.h>

#define LAYERS 2
#define BUSES 8
#define COLS_PER_BUS 64
#define MISSED_LIMIT 3
#define CLEAR_AFTER_WINDOW 24
#define CLEAR_HELD_AFTER_WINDOW 16
#define CLEAR_BEFORE_START 8
#define READ_SETTLE 40

enum { ENTRY_FREE, ENTRY_PENDING, ENTRY_ACTIVE };

typedef struct {
  int state, col, row;
} entry_t;

typedef struct {
  int used, col, row;
  int needed, slack, missed, repeat, fired;
} slot_t;

typedef struct {
  entry_t entry[HM_AM_ENTRIES];
  slot_t slot[HM_AM_SLOTS];
  int pointer_set, pointer_col, pointer_row;
} lane_t;

static lane_t lanes[LAYERS][BUSES];
static int reg_enable, reg_n, reg_t;
static int count_full[LAYERS], count_entered[LAYERS], count_masked[LAYERS];
static int clear_pending;
static long long clear_write_cycle;
static long long clear_write_window;
static long long window_last = -1000000;
static long long now_cycle;
static int clear_undecided;

static void counter_inc(int *counter) {
  if (*counter < 65535) (*counter)++;
}

static void clear_state(void) {
  memset(lanes, 0, sizeof(lanes));
}

void hm_am_reset(void) {
  clear_state();
  reg_enable = 0;
  reg_n = 1000;
  reg_t = 500;
  hm_am_clear_counters();
  clear_pending = 0;
  window_last = -1000000;
  clear_undecided = 0;
}

void hm_am_clear_counters(void) {
  memset(count_full, 0, sizeof(count_full));
  memset(count_entered, 0, sizeof(count_entered));
  memset(count_masked, 0, sizeof(count_masked));
}

void hm_am_now(long long cycle) { now_cycle = cycle; }

/* Earliest crossing start from which a held clear applies */
static long long clear_due(void) {
  long long due = window_last + CLEAR_AFTER_WINDOW;
  if (clear_write_cycle + CLEAR_BEFORE_START > due) due = clear_write_cycle + CLEAR_BEFORE_START;
  return due;
}

static void apply_clear(const char *when) {
  clear_state();
  clear_pending = 0;
  printf("model: auto-mask cleared %s, written %lld cycles after the last window cycle\n", when,
         clear_write_cycle - clear_write_window);
  fflush(stdout);
}

void hm_am_reg_write(int addr, int data) {
  data &= 0xFFFF;
  if (addr == 0x0500) {
    reg_enable = data & 1;
    if (data & 2) {
      clear_pending = 1;
      clear_write_cycle = now_cycle;
      clear_write_window = window_last;
    }
  } else if (addr == 0x0502) {
    reg_n = data & 0x3FF;
  } else if (addr == 0x0503) {
    reg_t = data & 0x3FF;
  }
}

/* Registers read back once the state has settled; -1 for an address the model does not know */
int hm_am_reg_expect(int addr) {
  if (clear_pending && now_cycle >= clear_due() + READ_SETTLE) apply_clear("before a register read");
  switch (addr) {
    case 0x0500: return reg_enable;
    case 0x0501: return clear_pending;
    case 0x0502: return reg_n;
    case 0x0503: return reg_t;
    case 0x0504: return hm_am_used(0);
    case 0x0505: return hm_am_used(1);
    case 0x0506: return hm_am_candidates(0);
    case 0x0507: return hm_am_candidates(1);
    case 0x0830: return count_full[0];
    case 0x0831: return count_full[1];
    case 0x0832: return count_entered[0];
    case 0x0833: return count_entered[1];
    case 0x0834: return count_masked[0];
    case 0x0835: return count_masked[1];
    case 0x0836:
    case 0x0837: return 0;
    default: break;
  }
  if (addr >= 0x0580 && addr <= 0x05FF) {
    int layer = (addr >> 6) & 1;
    const entry_t *entry = &lanes[layer][(addr >> 3) & 7].entry[addr & 7];
    if (entry->state == ENTRY_FREE) return 0;
    return 0x8000 | (entry->state == ENTRY_ACTIVE ? 0x4000 : 0) | (entry->col << 8) | entry->row;
  }
  if (addr >= 0x0500 && addr <= 0x05FF) return 0;
  return -1;
}

/* Take the crossing's settings and apply a clear that is due */
void hm_am_take_config(hm_am_config_t *cfg, long long start_cycle) {
  if (clear_pending) {
    if (start_cycle >= clear_due()) {
      apply_clear("at a crossing start");
    } else if (start_cycle < clear_write_cycle + CLEAR_BEFORE_START ||
               start_cycle > window_last + CLEAR_HELD_AFTER_WINDOW) {
      /* the specification leaves this start free to see the clear or not */
      clear_undecided++;
      printf("model: auto-mask clear written %lld cycles before a crossing start that begins %lld "
             "cycles after the window before it, where the outcome is free\n",
             start_cycle - clear_write_cycle, start_cycle - window_last);
    } else {
      printf("model: auto-mask clear is held over a crossing start %lld cycles after the window before it\n",
             start_cycle - window_last);
    }
  }
  cfg->enable = reg_enable;
  cfg->n = reg_n == 0 ? 1 : reg_n;
  cfg->t = reg_t == 0 ? 1 : reg_t;
  if (cfg->t > cfg->n) cfg->t = cfg->n;
}

void hm_am_window(long long last_cycle) { window_last = last_cycle; }

static int pixel_after(int col_a, int row_a, int col_b, int row_b) {
  return col_a > col_b || (col_a == col_b && row_a > row_b);
}

static void qualify(lane_t *lane, int layer, int col, int row) {
  for (int index = 0; index < HM_AM_ENTRIES; index++) {
    if (lane->entry[index].state == ENTRY_FREE) {
      lane->entry[index].state = ENTRY_PENDING;
      lane->entry[index].col = col;
      lane->entry[index].row = row;
      counter_inc(&count_entered[layer]);
      return;
    }
  }
  counter_inc(&count_full[layer]);
}

/* One accepted, unmasked hit; returns 1 when an active entry masks it */
int hm_am_hit(const hm_am_config_t *cfg, int layer, int bus, int local_col, int row) {
  lane_t *lane = &lanes[layer][bus];
  if (!cfg->enable) return 0;

  /* Match an active entry */
  for (int index = 0; index < HM_AM_ENTRIES; index++) {
    const entry_t *entry = &lane->entry[index];
    if (entry->state == ENTRY_ACTIVE && entry->col == local_col && entry->row == row) {
      counter_inc(&count_masked[layer]);
      return 1;
    }
  }

  /* Count for a candidate in use */
  for (int index = 0; index < HM_AM_SLOTS; index++) {
    slot_t *slot = &lane->slot[index];
    if (slot->used && slot->col == local_col && slot->row == row) {
      slot->needed--;
      slot->fired = 1;
      slot->repeat = 1;
      if (slot->needed <= 0) {
        slot->used = 0;
        qualify(lane, layer, local_col, row);
      }
      return 0;
    }
  }

  /* Take a free slot past the pointer */
  if (lane->pointer_set && !pixel_after(local_col, row, lane->pointer_col, lane->pointer_row)) {
    return 0;
  }
  for (int index = 0; index < HM_AM_SLOTS; index++) {
    slot_t *slot = &lane->slot[index];
    if (slot->used) continue;
    lane->pointer_set = 1;
    lane->pointer_col = local_col;
    lane->pointer_row = row;
    if (cfg->t <= 1) {
      qualify(lane, layer, local_col, row);
      return 0;
    }
    slot->used = 1;
    slot->col = local_col;
    slot->row = row;
    slot->needed = cfg->t - 1;
    slot->slack = cfg->n - cfg->t;
    slot->missed = 0;
    slot->repeat = 0;
    slot->fired = 1;
    return 0;
  }
  return 0;
}

/* End-of-crossing step of one lane */
void hm_am_end(const hm_am_config_t *cfg, int layer, int bus) {
  lane_t *lane = &lanes[layer][bus];
  if (!cfg->enable) return;

  /* Restart the sweep when a slot was left over */
  for (int index = 0; index < HM_AM_SLOTS; index++) {
    if (!lane->slot[index].used) {
      lane->pointer_set = 0;
      break;
    }
  }

  /* Activate pending entries */
  for (int index = 0; index < HM_AM_ENTRIES; index++) {
    if (lane->entry[index].state == ENTRY_PENDING) lane->entry[index].state = ENTRY_ACTIVE;
  }

  /* Age the candidates */
  for (int index = 0; index < HM_AM_SLOTS; index++) {
    slot_t *slot = &lane->slot[index];
    if (!slot->used) continue;
    if (slot->fired) {
      slot->missed = 0;
    } else if (!slot->repeat || slot->slack == 0 || slot->missed == MISSED_LIMIT) {
      slot->used = 0;
    } else {
      slot->slack--;
      slot->missed++;
    }
    slot->fired = 0;
  }
}

/* 2 when an active entry holds the pixel, 1 when only a pending one does, else 0 */
int hm_am_pixel_state(int layer, int col, int row) {
  const lane_t *lane = &lanes[layer & 1][(col / COLS_PER_BUS) & 7];
  int state = 0;
  for (int index = 0; index < HM_AM_ENTRIES; index++) {
    const entry_t *entry = &lane->entry[index];
    if (entry->state != ENTRY_FREE && entry->col == col % COLS_PER_BUS && entry->row == row) {
      int value = entry->state == ENTRY_ACTIVE ? 2 : 1;
      if (value > state) state = value;
    }
  }
  return state;
}

int hm_am_used(int layer) {
  int used = 0;
  for (int bus = 0; bus < BUSES; bus++) {
    for (int index = 0; index < HM_AM_ENTRIES; index++) {
      if (lanes[layer & 1][bus].entry[index].state != ENTRY_FREE) used++;
    }
  }
  return used;
}

int hm_am_candidates(int layer) {
  int used = 0;
  for (int bus = 0; bus < BUSES; bus++) {
    for (int index = 0; index < HM_AM_SLOTS; index++) used += lanes[layer & 1][bus].slot[index].used;
  }
  return used;
}

/* Counters in register order: full, entered, masked, each for layer 0 then 1 */
int hm_am_counter(int index) {
  const int *group = index < 2 ? count_full : (index < 4 ? count_entered : count_masked);
  return group[index & 1];
}

int hm_am_clear_pending(void) { return clear_pending; }

int hm_am_clear_undecided(void) { return clear_undecided; }
