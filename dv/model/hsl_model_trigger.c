/* Triggered readout reference model */
#include "hsl_model_trigger.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hsl_model.h"

#define TRIG_FRAME_TYPE 2
#define COUNT_WORDS 8
#define SEGMENT_MAX_WORDS (1 + HM_TRIG_SEGMENT_WORDS + COUNT_WORDS + 3)
#define TRIG_COUNTERS 9
#define MAX_HANDLES 32
#define HISTORY 8
#define WINDOW_ENDS 64

/*
 * A segment header may leave the output up to this many cycles after the last
 * cycle of a window, for a decision taken in that cycle, and still keep the
 * cutoff rule.
 */
#define CUTOFF_MARGIN 10

/*
 * The model sees a release when the last word leaves the output, a few cycles
 * after the design releases the slot. A start or trigger this close to a
 * release may be resolved either way, so a test must keep them apart.
 */
#define RELEASE_MARGIN 12

enum {
  COUNT_RECEIVED,
  COUNT_SERVED,
  COUNT_REFUSED_OFF,
  COUNT_REFUSED_GONE,
  COUNT_REFUSED_BUSY,
  COUNT_DROPPED,
  COUNT_SEGMENTS,
  COUNT_SINGLE,
  COUNT_DOUBLE
};

/* Crossing kept in one ring slot */
typedef struct {
  long long generation;
  int number;
  int closed;
  int kept[HM_LANES];
  int truncated[HM_LANES];
  uint32_t words[HM_LANES][HM_TRIG_SLOT_WORDS];
  unsigned long long flip[HM_LANES][HM_TRIG_SLOT_WORDS];
} slot_t;

static int trig_build = 1;
static int reg_enable, reg_latency;
static int counters[TRIG_COUNTERS];

static slot_t slots[HM_TRIG_SLOTS];
static int write_slot;
static int slot_held[HM_TRIG_SLOTS], slot_matching[HM_TRIG_SLOTS];
static long long generation_next;
static int handle_slot[MAX_HANDLES];
static long long handle_generation[MAX_HANDLES];

/* Starts since reset or the last resync, newest last, as slot and generation */
static int starts_since;
static int history_slot[HISTORY];
static long long history_generation[HISTORY];

/* Starts since reset, for planting errors */
static int recent_count;
static int recent_slot[HISTORY];
static long long recent_generation[HISTORY];

/* Readout: slot being sent and slot waiting, -1 when none */
static int sending, waiting;
static int send_round, send_lane, send_total, send_done;

/* Window ends whose stub frame has not yet ended */
static long long window_ends[WINDOW_ENDS];
static int window_head, window_count;

/* Segment parser */
static int parse_state; /* 0 outside, 1 hit and count words, 2 trailer body */
static uint32_t seen_words[SEGMENT_MAX_WORDS + 4];
static int seen_len, seen_body, body_count;
static long long header_cycle;

static int errors, segments_seen, served_seen, double_segments;
static long long last_start_cycle = -1000000, last_trigger_cycle = -1000000;

static void fail(const char *text) {
  errors++;
  printf("model: ERROR trigger: %s\n", text);
  fflush(stdout);
}

static void counter_add(int index, int amount) {
  int value = counters[index] + amount;
  counters[index] = value > 65535 ? 65535 : value;
}

void hm_trig_build(int trigger_enable) { trig_build = trigger_enable; }

void hm_trig_reset(void) {
  reg_enable = 0;
  reg_latency = 1;
  memset(counters, 0, sizeof(counters));
  for (int slot = 0; slot < HM_TRIG_SLOTS; slot++) {
    slots[slot].generation = -1;
    slots[slot].closed = 0;
    slot_held[slot] = slot_matching[slot] = 0;
  }
  write_slot = HM_TRIG_SLOTS - 1;
  last_start_cycle = last_trigger_cycle = -1000000;
  for (int handle = 0; handle < MAX_HANDLES; handle++) handle_slot[handle] = -1;
  starts_since = recent_count = 0;
  sending = waiting = -1;
  window_head = window_count = 0;
  parse_state = 0;
  seen_len = seen_body = body_count = 0;
}

void hm_trig_reg_write(int addr, int data) {
  data &= 0xFFFF;
  if (addr == 0x0002 && (data & 8)) memset(counters, 0, sizeof(counters));
  if (!trig_build) return;
  if (addr == 0x0710) reg_enable = data & 1;
  if (addr == 0x0711) reg_latency = data & 3;
}

int hm_trig_held(void) {
  int held = 0;
  for (int slot = 0; slot < HM_TRIG_SLOTS; slot++) held += slot_held[slot];
  return held;
}

/* Register value the design must read back; -1 when the model does not know it */
int hm_trig_reg_expect(int addr) {
  if (addr >= 0x0840 && addr < 0x0840 + TRIG_COUNTERS) {
    return trig_build ? counters[addr - 0x0840] : 0;
  }
  if (addr < 0x0710 || addr > 0x0712) return -1;
  if (!trig_build) return 0;
  switch (addr) {
    case 0x0710: return reg_enable;
    case 0x0711: return reg_latency;
    default: return hm_trig_held() | ((sending >= 0) << 2);
  }
}

/* Segments of a crossing: round k holds segment k of every lane with more than 16k words */
static int segments_of(const slot_t *slot) {
  int total = 0;
  for (int lane = 0; lane < HM_LANES; lane++) {
    total += (slot->kept[lane] + HM_TRIG_SEGMENT_WORDS - 1) / HM_TRIG_SEGMENT_WORDS;
  }
  return total > 0 ? total : 1;
}

static void begin_sending(int slot) {
  sending = slot;
  send_round = 0;
  send_lane = -1;
  send_total = segments_of(&slots[slot]);
  send_done = 0;
}

/* Move to the next lane of the current round that has a segment, or to the next round */
static void next_segment(int *round, int *lane) {
  const slot_t *slot = &slots[sending];
  int empty = 1;
  for (int index = 0; index < HM_LANES; index++) empty &= slot->kept[index] == 0;
  if (empty) {
    *round = 0;
    *lane = 0;
    return;
  }
  int next_round = send_round, next_lane = send_lane;
  for (int step = 0; step < HM_LANES * (HM_TRIG_SLOT_WORDS / HM_TRIG_SEGMENT_WORDS + 1); step++) {
    next_lane++;
    if (next_lane == HM_LANES) {
      next_lane = 0;
      next_round++;
    }
    if (slot->kept[next_lane] > HM_TRIG_SEGMENT_WORDS * next_round) break;
  }
  *round = next_round;
  *lane = next_lane;
}

/* A counted crossing start moves the write slot to the next slot that is not held */
void hm_trig_xing_start(int handle, int number, long long cycle) {
  handle_slot[handle % MAX_HANDLES] = -1;
  if (!trig_build) return;
  int slot = write_slot;
  for (int step = 0; step < HM_TRIG_SLOTS; step++) {
    slot = (slot + 1) % HM_TRIG_SLOTS;
    if (!slot_held[slot]) break;
  }
  if (slot_held[slot]) {
    fail("every slot is held at a crossing start");
    return;
  }
  write_slot = slot;
  last_start_cycle = cycle;
  slot_t *record = &slots[slot];
  memset(record, 0, sizeof(*record));
  record->generation = generation_next++;
  record->number = number & 0xFFFF;
  slot_matching[slot] = 1;
  handle_slot[handle % MAX_HANDLES] = slot;
  handle_generation[handle % MAX_HANDLES] = record->generation;

  memmove(history_slot, history_slot + 1, sizeof(int) * (HISTORY - 1));
  memmove(history_generation, history_generation + 1, sizeof(long long) * (HISTORY - 1));
  history_slot[HISTORY - 1] = slot;
  history_generation[HISTORY - 1] = record->generation;
  starts_since++;
  memmove(recent_slot, recent_slot + 1, sizeof(int) * (HISTORY - 1));
  memmove(recent_generation, recent_generation + 1, sizeof(long long) * (HISTORY - 1));
  recent_slot[HISTORY - 1] = slot;
  recent_generation[HISTORY - 1] = record->generation;
  recent_count++;
}

/* A late real start renumbers the crossing and leaves the slot where it is */
void hm_trig_xing_late(int handle, int number) {
  int slot = handle_slot[handle % MAX_HANDLES];
  if (slot < 0 || slots[slot].generation != handle_generation[handle % MAX_HANDLES]) return;
  slots[slot].number = number & 0xFFFF;
}

/* Keep the words each bus received inside the window, the first 512 of them */
void hm_trig_xing_close(int handle, int end, long long end_cycle) {
  if (window_count < WINDOW_ENDS) {
    window_ends[(window_head + window_count++) % WINDOW_ENDS] = end_cycle;
  } else {
    fail("too many window ends in flight for the model");
  }
  int slot = handle_slot[handle % MAX_HANDLES];
  handle_slot[handle % MAX_HANDLES] = -1;
  if (slot < 0 || slots[slot].generation != handle_generation[handle % MAX_HANDLES]) return;
  slot_t *record = &slots[slot];
  for (int lane = 0; lane < HM_LANES; lane++) {
    int count = hm_xing_lane_count(handle, lane);
    for (int index = 0; index < count; index++) {
      if (hm_xing_lane_offset(handle, lane, index) >= end) break;
      if (record->kept[lane] < HM_TRIG_SLOT_WORDS) {
        record->words[lane][record->kept[lane]++] = hm_xing_lane_word(handle, lane, index);
      } else {
        record->truncated[lane] = 1;
      }
    }
  }
  record->closed = 1;
}

/* Every slot leaves matching; the crossing being sent stays held and a waiting one is dropped */
void hm_trig_resync(void) {
  if (!trig_build) return;
  for (int slot = 0; slot < HM_TRIG_SLOTS; slot++) slot_matching[slot] = 0;
  starts_since = 0;
  if (waiting >= 0) {
    slot_held[waiting] = 0;
    counter_add(COUNT_DROPPED, 1);
    printf("model: trigger: crossing %d dropped at a resync\n", slots[waiting].number);
    fflush(stdout);
    waiting = -1;
  }
}

void hm_trig_frame_end(long long cycle) {
  (void)cycle;
  if (window_count > 0) {
    window_head = (window_head + 1) % WINDOW_ENDS;
    window_count--;
  }
}

int hm_trig_command(long long cycle, int running) {
  static const char *names[] = {"held", "refused off", "refused gone", "refused busy"};
  int latency = reg_latency == 0 ? 1 : reg_latency;
  int outcome;
  int slot = -1;
  if (!running) return HM_TRIG_IGNORED;
  if (!trig_build) {
    hm_fcmd_invalid();
    return HM_TRIG_INVALID;
  }
  counter_add(COUNT_RECEIVED, 1);
  last_trigger_cycle = cycle;
  if (!reg_enable) {
    outcome = HM_TRIG_OFF;
  } else if (starts_since <= latency) {
    outcome = HM_TRIG_GONE;
  } else {
    slot = history_slot[HISTORY - 1 - latency];
    if (!slot_matching[slot] || slots[slot].generation != history_generation[HISTORY - 1 - latency]) {
      outcome = HM_TRIG_GONE;
    } else if (slot_held[slot] || hm_trig_held() >= 2) {
      outcome = HM_TRIG_BUSY;
    } else {
      outcome = HM_TRIG_HELD;
    }
  }
  if (slot >= 0 && slot == write_slot && outcome == HM_TRIG_HELD) {
    fail("the model would hold the slot being written");
  }
  switch (outcome) {
    case HM_TRIG_OFF: counter_add(COUNT_REFUSED_OFF, 1); break;
    case HM_TRIG_GONE: counter_add(COUNT_REFUSED_GONE, 1); break;
    case HM_TRIG_BUSY: counter_add(COUNT_REFUSED_BUSY, 1); break;
    default:
      slot_held[slot] = 1;
      if (sending < 0) {
        begin_sending(slot);
      } else {
        waiting = slot;
      }
      break;
  }
  printf("model: trigger at cycle %lld, latency %d: %s", cycle, latency, names[outcome]);
  if (outcome == HM_TRIG_HELD) {
    printf(", crossing %d in slot %d, %d segments%s", slots[slot].number, slot,
           segments_of(&slots[slot]), sending == slot ? "" : ", waiting");
  }
  printf("\n");
  fflush(stdout);
  return outcome;
}

/* Expected words of one segment with the flags and counts of planted errors; returns the length */
static int segment_words(const slot_t *slot, int round, int lane, int last, uint32_t *words,
                         int *single, int *dual) {
  int first = round * HM_TRIG_SEGMENT_WORDS;
  int count = slot->kept[lane] - first;
  int length = 0;
  uint32_t flags = slot->truncated[lane] ? HM_TRIG_FLAG_TRUNCATED : 0;
  if (count > HM_TRIG_SEGMENT_WORDS) count = HM_TRIG_SEGMENT_WORDS;
  if (count < 0) count = 0;
  *single = *dual = 0;
  words[length++] = (1u << 28) | ((uint32_t)TRIG_FRAME_TYPE << 24) | ((uint32_t)last << 23) |
                    ((uint32_t)(lane / HM_BUSES) << 22) | ((uint32_t)(lane % HM_BUSES) << 19) |
                    (uint32_t)(slot->number & 0xFFFF);
  for (int index = first; index < first + count; index++) {
    uint32_t data = slot->words[lane][index];
    unsigned long long flip = slot->flip[lane][index];
    if (flip) {
      unsigned long long corrected;
      unsigned int check = hm_secded_encode(data, 32) ^ (unsigned int)(flip >> 32);
      uint32_t read = data ^ (uint32_t)flip;
      int status = hm_secded_decode(read, check & 0x7F, 32, &corrected);
      if (status == 1) {
        (*single)++;
        data = (uint32_t)corrected;
      } else if (status == 2) {
        (*dual)++;
        flags |= HM_TRIG_FLAG_DOUBLE_ERROR;
        data = read;
      } else {
        data = read;
      }
    }
    words[length++] = data;
  }
  if (last) {
    for (int index = 0; index < COUNT_WORDS; index++) {
      words[length++] = ((uint32_t)slot->kept[2 * index] << 16) | (uint32_t)slot->kept[2 * index + 1];
    }
  }
  words[length++] = (2u << 28) | (uint32_t)(slot->number & 0xFFFF);
  words[length++] = ((uint32_t)(round & 0x1F) << 24) | ((uint32_t)count << 16) |
                    (uint32_t)slot->kept[lane];
  uint16_t crc = 0xFFFF;
  for (int index = 0; index < length; index++) crc = hm_crc16_bits(crc, words[index], 32);
  crc = hm_crc16_bits(crc, flags, 16);
  words[length++] = (flags << 16) | crc;
  return length;
}

/* Release the crossing being sent and start the waiting one */
static void crossing_served(long long cycle) {
  char text[200];
  /* Starts and triggers carry a cycle two after the one in which the model resolves them */
  if ((cycle >= last_start_cycle - 2 && cycle <= last_start_cycle + RELEASE_MARGIN) ||
      (cycle >= last_trigger_cycle - 2 && cycle <= last_trigger_cycle + RELEASE_MARGIN)) {
    snprintf(text, sizeof(text),
             "crossing %d released at cycle %lld, too close to the start at %lld or trigger at %lld for the "
             "testbench to know the outcome",
             slots[sending].number, cycle, last_start_cycle, last_trigger_cycle);
    fail(text);
  }
  printf("model: trigger: crossing %d served at cycle %lld, %d segments\n", slots[sending].number,
         cycle, send_total);
  fflush(stdout);
  counter_add(COUNT_SERVED, 1);
  served_seen++;
  slot_held[sending] = 0;
  sending = -1;
  if (waiting >= 0) {
    int next = waiting;
    waiting = -1;
    begin_sending(next);
  }
}

static void check_segment(long long cycle) {
  uint32_t expected[SEGMENT_MAX_WORDS + 4];
  char text[240];
  int before = errors;
  uint32_t header = seen_words[0];
  uint32_t flags = seen_words[seen_len - 1] >> 16;
  int round, lane, single, dual;

  /* Check the segment on its own */
  uint16_t crc = 0xFFFF;
  for (int index = 0; index < seen_len - 1; index++) crc = hm_crc16_bits(crc, seen_words[index], 32);
  crc = hm_crc16_bits(crc, flags, 16);
  if (crc != (seen_words[seen_len - 1] & 0xFFFF)) {
    snprintf(text, sizeof(text), "segment 0x%08x at cycle %lld: CRC 0x%04x, computed 0x%04x", header,
             header_cycle, seen_words[seen_len - 1] & 0xFFFF, crc);
    fail(text);
  }
  if ((seen_words[seen_len - 3] & 0xFFFF) != (header & 0xFFFF)) {
    snprintf(text, sizeof(text), "segment trailer header 0x%08x does not match header 0x%08x",
             seen_words[seen_len - 3], header);
    fail(text);
  }
  segments_seen++;
  counter_add(COUNT_SEGMENTS, 1);

  /* Compare with the next segment of the crossing being sent */
  if (sending < 0) {
    snprintf(text, sizeof(text), "cycle %lld: trigger segment 0x%08x while no crossing is held",
             header_cycle, header);
    fail(text);
    return;
  }
  const slot_t *slot = &slots[sending];
  next_segment(&round, &lane);
  int last = send_done + 1 == send_total;
  int length = segment_words(slot, round, lane, last, expected, &single, &dual);
  counter_add(COUNT_SINGLE, single);
  counter_add(COUNT_DOUBLE, dual);
  if (flags & HM_TRIG_FLAG_DOUBLE_ERROR) double_segments++;
  if (length != seen_len) {
    snprintf(text, sizeof(text),
             "crossing %d lane %d segment %d: %d words (header 0x%08x), expected %d (header 0x%08x)",
             slot->number, lane, round, seen_len, header, length, expected[0]);
    fail(text);
  } else {
    int shown = 0;
    for (int index = 0; index < length; index++) {
      if (seen_words[index] != expected[index] && shown++ < 4) {
        snprintf(text, sizeof(text), "crossing %d lane %d segment %d: word %d is 0x%08x, expected 0x%08x",
                 slot->number, lane, round, index, seen_words[index], expected[index]);
        fail(text);
      }
    }
  }
  send_round = round;
  send_lane = lane;
  send_done++;
  if (send_done < 4 || last || errors != before) {
    printf("model: trigger segment %d of %d (lane %d, index %d) of crossing %d checked at cycle %lld%s\n",
           send_done, send_total, lane, round, slot->number, cycle, errors == before ? "" : ", MISMATCH");
    fflush(stdout);
  }
  if (last) crossing_served(cycle);
}

int hm_trig_out_word(long long cycle, unsigned int data, int ctrl) {
  int before = errors;
  char text[160];
  switch (parse_state) {
    case 0:
      if (!(ctrl && (data >> 28) == 1 && ((data >> 24) & 0xF) == TRIG_FRAME_TYPE)) return -1;
      if (!trig_build) fail("trigger segment from a build without the trigger option");
      if ((data >> 16) & 7) {
        snprintf(text, sizeof(text), "trigger header 0x%08x has non-zero reserved bits", data);
        fail(text);
      }
      /* No segment starts from the last cycle of a window until that crossing's frame has ended */
      if (window_count > 0 && cycle > window_ends[window_head] + CUTOFF_MARGIN) {
        snprintf(text, sizeof(text),
                 "trigger segment header at cycle %lld, after the window end at %lld and before its frame",
                 cycle, window_ends[window_head]);
        fail(text);
      }
      seen_len = 0;
      seen_body = 0;
      seen_words[seen_len++] = data;
      header_cycle = cycle;
      parse_state = 1;
      break;
    case 1:
      if (ctrl && data == HM_IDLE_WORD) break;
      if (!ctrl) {
        if (seen_body == HM_TRIG_SEGMENT_WORDS + COUNT_WORDS) {
          fail("trigger segment with more than 24 words between header and trailer");
          parse_state = 0;
          break;
        }
        seen_words[seen_len++] = data;
        seen_body++;
      } else if ((data >> 28) == 2 && (data >> 16) == 0x2000) {
        seen_words[seen_len++] = data;
        body_count = 0;
        parse_state = 2;
      } else {
        snprintf(text, sizeof(text), "cycle %lld: control word 0x%08x inside a trigger segment", cycle,
                 data);
        fail(text);
        parse_state = 0;
      }
      break;
    default:
      if (ctrl && data == HM_IDLE_WORD) break;
      if (ctrl) {
        snprintf(text, sizeof(text), "cycle %lld: control word 0x%08x in a trigger trailer", cycle,
                 data);
        fail(text);
        parse_state = 0;
        break;
      }
      seen_words[seen_len++] = data;
      if (++body_count == 2) {
        check_segment(cycle);
        parse_state = 0;
      }
      break;
  }
  return errors - before;
}

int hm_trig_in_segment(void) { return parse_state != 0; }

int hm_trig_outstanding(void) { return hm_trig_held() + (parse_state != 0); }

int hm_trig_finish(void) {
  int before = errors;
  char text[160];
  if (parse_state != 0) fail("output ended inside a trigger segment");
  if (sending >= 0) {
    snprintf(text, sizeof(text), "crossing %d: %d of %d trigger segments not sent", slots[sending].number,
             send_total - send_done, send_total);
    fail(text);
  }
  if (waiting >= 0) {
    snprintf(text, sizeof(text), "crossing %d still waits to be sent", slots[waiting].number);
    fail(text);
  }
  printf("model: trigger: %d received, %d served, %d refused (off %d, gone %d, busy %d), %d dropped, "
         "%d segments\n",
         counters[COUNT_RECEIVED], counters[COUNT_SERVED],
         counters[COUNT_REFUSED_OFF] + counters[COUNT_REFUSED_GONE] + counters[COUNT_REFUSED_BUSY],
         counters[COUNT_REFUSED_OFF], counters[COUNT_REFUSED_GONE], counters[COUNT_REFUSED_BUSY],
         counters[COUNT_DROPPED], segments_seen);
  fflush(stdout);
  return errors - before;
}

int hm_trig_errors(void) { return errors; }

int hm_trig_segments_seen(void) { return segments_seen; }

int hm_trig_served_seen(void) { return served_seen; }

int hm_trig_sending(void) { return sending >= 0; }

int hm_trig_sending_segments_left(void) { return sending >= 0 ? send_total - send_done : 0; }

int hm_trig_double_segments(void) { return double_segments; }

/* Slot, number and kept count of the crossing that started back starts before the newest one */
static int recent_index(int back) {
  if (back < 0 || back >= HISTORY || back >= recent_count) return -1;
  int slot = recent_slot[HISTORY - 1 - back];
  if (slots[slot].generation != recent_generation[HISTORY - 1 - back]) return -1;
  return slot;
}

int hm_trig_newest_slot(int back) { return recent_index(back); }

int hm_trig_newest_number(int back) {
  int slot = recent_index(back);
  return slot < 0 ? -1 : slots[slot].number;
}

int hm_trig_newest_kept(int back, int lane) {
  int slot = recent_index(back);
  return slot < 0 ? -1 : slots[slot].kept[lane & 15];
}

/*
 * Record bits flipped in a stored ring word: bits 31 to 0 are data and bits
 * 38 to 32 check bits. Returns the word's ring address, or -1 when that
 * crossing is no longer in the ring or the word was not kept.
 */
int hm_trig_word_error(int back, int lane, int word, unsigned long long flip) {
  int slot = recent_index(back);
  if (slot < 0 || lane < 0 || lane >= HM_LANES || word < 0 || word >= slots[slot].kept[lane]) {
    fail("trigger ring error planted in a word that the model does not keep");
    return -1;
  }
  slots[slot].flip[lane][word] ^= flip & 0x7FFFFFFFFFull;
  return slot * HM_TRIG_SLOT_WORDS + word;
}
