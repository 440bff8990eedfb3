/* Spy readout reference model */
#include "hsl_model_spy.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hsl_model.h"

#define MAX_CAPTURES 256
#define MAX_HANDLES 32
#define SEGMENT_MAX_WORDS (1 + HM_SPY_SEGMENT_WORDS + 3)
#define SPY_COUNTERS 8
#define SPY_FRAME_TYPE 1

/*
 * A capture's last word seen up to HOLD_AFTER_START cycles after a crossing
 * start (in the testbench's numbering, where the start command is on the pin
 * in cycle start - 1) frees its place for that start. A decision within
 * HOLD_MARGIN cycles of that edge is accepted either way.
 */
#define HOLD_AFTER_START 4
#define HOLD_MARGIN 2

enum { CAPTURE_UNDECIDED, CAPTURE_TAKEN, CAPTURE_DONE, CAPTURE_SKIPPED };
enum { COUNT_CAPTURES, COUNT_SKIPPED, COUNT_DROPPED, COUNT_SEGMENTS, COUNT_SINGLE, COUNT_DOUBLE };

/* Sampled crossing */
typedef struct {
  int state;
  int handle;
  int number;
  int layer, bus;
  long long start_cycle;
  long long close_cycle;
  int closed;
  int kept, dropped;
  uint32_t words[HM_SPY_CAPTURE_WORDS];
  unsigned char word_error[HM_SPY_CAPTURE_WORDS];
  int next_segment;
  long long end_seen;
} capture_t;

static int spy_build = 1;
static int reg_enable, reg_select, reg_ratio;
static int counters[SPY_COUNTERS];

static capture_t captures[MAX_CAPTURES];
static long long capture_total, capture_head;
static int handle_capture[MAX_HANDLES];

/* Segment parser */
static int parse_state; /* 0 outside, 1 hit words, 2 trailer body */
static uint32_t seen_words[SEGMENT_MAX_WORDS + 4];
static int seen_len, seen_hits, body_count;
static long long header_cycle;

static int errors, segments_seen, captures_seen, skips_seen, sampled, double_segments;
static int allow_double;

static void fail(const char *text) {
  errors++;
  printf("model: ERROR spy: %s\n", text);
  fflush(stdout);
}

static void counter_add(int index, int amount) {
  int value = counters[index] + amount;
  counters[index] = value > 65535 ? 65535 : value;
}

static capture_t *capture_at(long long index) { return &captures[index % MAX_CAPTURES]; }

void hm_spy_build(int spy_enable) { spy_build = spy_enable; }

void hm_spy_reset(void) {
  reg_enable = reg_select = reg_ratio = 0;
  memset(counters, 0, sizeof(counters));
  capture_total = capture_head = 0;
  for (int handle = 0; handle < MAX_HANDLES; handle++) handle_capture[handle] = -1;
  parse_state = 0;
  seen_len = seen_hits = body_count = 0;
}

void hm_spy_reg_write(int addr, int data) {
  data &= 0xFFFF;
  if (addr == 0x0002 && (data & 8)) memset(counters, 0, sizeof(counters));
  if (!spy_build) return;
  if (addr == 0x0700) reg_enable = data & 1;
  if (addr == 0x0701) reg_select = data & 0xF;
  if (addr == 0x0702) reg_ratio = data & 0xF;
}

static int captures_held(void) {
  int held = 0;
  for (long long index = capture_head; index < capture_total; index++) {
    if (capture_at(index)->state == CAPTURE_TAKEN) held++;
  }
  return held;
}

/* Register value the design must read back; -1 when the model does not know it */
int hm_spy_reg_expect(int addr) {
  if (addr >= 0x0838 && addr < 0x0840) return spy_build ? counters[addr - 0x0838] : 0;
  if (addr < 0x0700 || addr >= 0x0800) return -1;
  if (!spy_build) return 0;
  switch (addr) {
    case 0x0700: return reg_enable;
    case 0x0701: return reg_select;
    case 0x0702: return reg_ratio;
    case 0x0703: return captures_held();
    default: return 0;
  }
}

/* Sampling decision at the crossing start, with the number after the id check */
void hm_spy_xing_start(int handle, int number, long long cycle) {
  handle_capture[handle % MAX_HANDLES] = -1;
  if (!spy_build || !reg_enable) return;
  if ((number & ((1 << reg_ratio) - 1)) != 0) return;
  if (capture_total - capture_head >= MAX_CAPTURES) {
    fail("too many captures in flight for the model");
    return;
  }
  capture_t *capture = capture_at(capture_total);
  memset(capture, 0, sizeof(*capture));
  capture->state = CAPTURE_UNDECIDED;
  capture->handle = handle;
  capture->number = number & 0xFFFF;
  capture->layer = (reg_select >> 3) & 1;
  capture->bus = reg_select & 7;
  capture->start_cycle = cycle;
  capture->end_seen = -1;
  handle_capture[handle % MAX_HANDLES] = (int)(capture_total % MAX_CAPTURES);
  capture_total++;
  sampled++;
}

/* A late real start renumbers the crossing but keeps the decision */
void hm_spy_xing_late(int handle, int number) {
  int slot = handle_capture[handle % MAX_HANDLES];
  if (slot >= 0) captures[slot].number = number & 0xFFFF;
}

/* Copy the words the spied bus received inside the window */
void hm_spy_xing_close(int handle, int end) {
  int slot = handle_capture[handle % MAX_HANDLES];
  if (slot < 0) return;
  capture_t *capture = &captures[slot];
  int lane = capture->layer * HM_BUSES + capture->bus;
  int count = hm_xing_lane_count(handle, lane);
  for (int index = 0; index < count; index++) {
    if (hm_xing_lane_offset(handle, lane, index) >= end) break;
    if (capture->kept < HM_SPY_CAPTURE_WORDS) {
      capture->words[capture->kept++] = hm_xing_lane_word(handle, lane, index);
    } else {
      capture->dropped++;
    }
  }
  capture->close_cycle = capture->start_cycle + end;
  capture->closed = 1;
  handle_capture[handle % MAX_HANDLES] = -1;
  printf("model: spy capture of crossing %d, layer %d bus %d: %d words kept, %d dropped\n",
         capture->number, capture->layer, capture->bus, capture->kept, capture->dropped);
  fflush(stdout);
}

static int segment_total(const capture_t *capture) {
  int segments = (capture->kept + HM_SPY_SEGMENT_WORDS - 1) / HM_SPY_SEGMENT_WORDS;
  return segments > 0 ? segments : 1;
}

/* Expected words of one segment; returns the length */
static int segment_words(const capture_t *capture, int segment, uint32_t *words) {
  int total = segment_total(capture);
  int first = segment * HM_SPY_SEGMENT_WORDS;
  int count = capture->kept - first;
  int last = segment == total - 1;
  int length = 0;
  if (count > HM_SPY_SEGMENT_WORDS) count = HM_SPY_SEGMENT_WORDS;
  if (count < 0) count = 0;
  words[length++] = (1u << 28) | ((uint32_t)SPY_FRAME_TYPE << 24) | ((uint32_t)last << 23) |
                    ((uint32_t)capture->layer << 22) | ((uint32_t)capture->bus << 19) |
                    (uint32_t)(capture->number & 0xFFFF);
  for (int index = 0; index < count; index++) words[length++] = capture->words[first + index];
  words[length++] = (2u << 28) | (uint32_t)(capture->number & 0xFFFF);
  words[length++] = ((uint32_t)(segment & 0x1F) << 24) | ((uint32_t)count << 16) |
                    (uint32_t)(capture->dropped > 65535 ? 65535 : capture->dropped);
  uint32_t flags = capture->dropped ? HM_SPY_FLAG_TRUNCATED : 0;
  for (int index = 0; index < count; index++) {
    if (capture->word_error[first + index] == 2) flags |= HM_SPY_FLAG_DOUBLE_ERROR;
  }
  uint16_t crc = 0xFFFF;
  for (int index = 0; index < length; index++) crc = hm_crc16_bits(crc, words[index], 32);
  crc = hm_crc16_bits(crc, flags, 16);
  words[length++] = (flags << 16) | crc;
  return length;
}

/* Captures before this one that may still hold their places at its start */
static void places_held(long long index, int *held_min, int *held_max) {
  long long start = capture_at(index)->start_cycle;
  *held_min = *held_max = 0;
  for (long long earlier = index - 1; earlier >= 0 && earlier >= capture_total - MAX_CAPTURES;
       earlier--) {
    const capture_t *capture = capture_at(earlier);
    if (capture->state == CAPTURE_SKIPPED || capture->state == CAPTURE_UNDECIDED) continue;
    if (capture->start_cycle >= start) continue;
    long long edge = start + HOLD_AFTER_START;
    if (capture->end_seen < 0 || capture->end_seen > edge + HOLD_MARGIN) (*held_min)++;
    if (capture->end_seen < 0 || capture->end_seen > edge - HOLD_MARGIN) (*held_max)++;
  }
}

static void decide(long long index, int taken) {
  capture_t *capture = capture_at(index);
  int held_min, held_max;
  char text[200];
  places_held(index, &held_min, &held_max);
  if (taken) {
    if (held_min >= 2) {
      snprintf(text, sizeof(text),
               "crossing %d was captured while %d earlier captures held their places",
               capture->number, held_min);
      fail(text);
    }
    capture->state = CAPTURE_TAKEN;
    captures_seen++;
    counter_add(COUNT_CAPTURES, 1);
    counter_add(COUNT_DROPPED, capture->dropped);
  } else {
    if (held_max < 2) {
      snprintf(text, sizeof(text),
               "crossing %d was skipped although at most %d earlier capture held its place",
               capture->number, held_max);
      fail(text);
    }
    capture->state = CAPTURE_SKIPPED;
    skips_seen++;
    counter_add(COUNT_SKIPPED, 1);
    printf("model: spy capture of crossing %d skipped (%d to %d places held at its start)\n",
           capture->number, held_min, held_max);
    fflush(stdout);
  }
}

/* The capture that a segment with this header belongs to, deciding skips on the way */
static capture_t *segment_owner(uint32_t header) {
  int number = (int)(header & 0xFFFF);
  int layer = (int)(header >> 22) & 1;
  int bus = (int)(header >> 19) & 7;
  while (capture_head < capture_total) {
    capture_t *capture = capture_at(capture_head);
    if (capture->state == CAPTURE_DONE || capture->state == CAPTURE_SKIPPED) {
      capture_head++;
      continue;
    }
    if (capture->state == CAPTURE_TAKEN) return capture;
    if (capture->closed && capture->number == number && capture->layer == layer &&
        capture->bus == bus) {
      decide(capture_head, 1);
      return capture;
    }
    decide(capture_head, 0);
    capture_head++;
  }
  return NULL;
}

static void check_segment(long long cycle) {
  uint32_t expected[SEGMENT_MAX_WORDS + 4];
  char text[240];
  int before = errors;
  uint32_t header = seen_words[0];
  capture_t *capture = segment_owner(header);
  int segment = (int)(seen_words[seen_len - 2] >> 24) & 0x1F;
  int count = (int)(seen_words[seen_len - 2] >> 16) & 0x1F;
  uint32_t flags = seen_words[seen_len - 1] >> 16;

  /* Check the segment on its own */
  uint16_t crc = 0xFFFF;
  for (int index = 0; index < seen_len - 1; index++) crc = hm_crc16_bits(crc, seen_words[index], 32);
  crc = hm_crc16_bits(crc, flags, 16);
  if (crc != (seen_words[seen_len - 1] & 0xFFFF)) {
    snprintf(text, sizeof(text), "segment %d of crossing %u: CRC 0x%04x, computed 0x%04x", segment,
             header & 0xFFFF, seen_words[seen_len - 1] & 0xFFFF, crc);
    fail(text);
  }
  if (count != seen_hits) {
    snprintf(text, sizeof(text), "segment %d of crossing %u: count %d but %d hit words", segment,
             header & 0xFFFF, count, seen_hits);
    fail(text);
  }
  if ((seen_words[seen_len - 3] & 0xFFFF) != (header & 0xFFFF)) {
    snprintf(text, sizeof(text), "segment trailer header 0x%08x does not match header 0x%08x",
             seen_words[seen_len - 3], header);
    fail(text);
  }
  segments_seen++;

  /* Compare with the model */
  if (!capture) {
    snprintf(text, sizeof(text), "cycle %lld: unexpected spy segment 0x%08x", header_cycle, header);
    fail(text);
    return;
  }
  if (capture->next_segment == 0 && header_cycle + 2 < capture->close_cycle) {
    snprintf(text, sizeof(text), "crossing %d: first segment at cycle %lld, window closes at %lld",
             capture->number, header_cycle, capture->close_cycle);
    fail(text);
  }
  counter_add(COUNT_SEGMENTS, 1);
  int length = segment_words(capture, capture->next_segment, expected);
  int first = capture->next_segment * HM_SPY_SEGMENT_WORDS;
  int planted_double = 0;
  for (int index = first; index < first + HM_SPY_SEGMENT_WORDS && index < capture->kept; index++) {
    if (capture->word_error[index] == 1) counter_add(COUNT_SINGLE, 1);
    if (capture->word_error[index] == 2) {
      counter_add(COUNT_DOUBLE, 1);
      planted_double = 1;
    }
  }
  int loose = 0;
  if (flags & HM_SPY_FLAG_DOUBLE_ERROR) {
    double_segments++;
    if (!allow_double && !planted_double) {
      snprintf(text, sizeof(text), "segment %d of crossing %d has the double_error flag", segment,
               capture->number);
      fail(text);
    }
    /* A double error sends the data as read, so hit words and the CRC are left free */
    loose = 1;
    if (!planted_double) expected[length - 1] |= (uint32_t)HM_SPY_FLAG_DOUBLE_ERROR << 16;
  } else if (planted_double) {
    /* The flag is missing: compare the words, which a double error leaves free, loosely */
    loose = 1;
  }
  if (length != seen_len) {
    snprintf(text, sizeof(text), "segment %d of crossing %d: %d words, expected %d",
             capture->next_segment, capture->number, seen_len, length);
    fail(text);
  } else {
    int shown = 0;
    for (int index = 0; index < length; index++) {
      int hit_word = index > 0 && index < length - 3;
      uint32_t want = expected[index], got = seen_words[index];
      int free_word = hit_word && (!planted_double || capture->word_error[first + index - 1] == 2);
      if (loose && (free_word || index == length - 1)) {
        if (index == length - 1 && (got >> 16) != (want >> 16)) {
          snprintf(text, sizeof(text), "segment %d of crossing %d: flags 0x%04x, expected 0x%04x",
                   capture->next_segment, capture->number, got >> 16, want >> 16);
          fail(text);
        }
        continue;
      }
      if (got != want && shown++ < 4) {
        snprintf(text, sizeof(text), "segment %d of crossing %d: word %d is 0x%08x, expected 0x%08x",
                 capture->next_segment, capture->number, index, got, want);
        fail(text);
      }
    }
  }
  capture->next_segment++;
  printf("model: spy segment %d of crossing %d checked at cycle %lld: %d words%s\n", segment,
         capture->number, cycle, seen_hits, errors == before ? "" : ", MISMATCH");
  fflush(stdout);
  if (capture->next_segment >= segment_total(capture)) {
    capture->state = CAPTURE_DONE;
    capture->end_seen = cycle;
    capture_head++;
  }
}

int hm_spy_out_word(long long cycle, unsigned int data, int ctrl) {
  int before = errors;
  char text[160];
  switch (parse_state) {
    case 0:
      if (!(ctrl && (data >> 28) == 1 && ((data >> 24) & 0xF) == SPY_FRAME_TYPE)) return -1;
      if (!spy_build) fail("spy segment from a build without the spy option");
      if ((data >> 16) & 7) {
        snprintf(text, sizeof(text), "spy header 0x%08x has non-zero reserved bits", data);
        fail(text);
      }
      seen_len = 0;
      seen_hits = 0;
      seen_words[seen_len++] = data;
      header_cycle = cycle;
      parse_state = 1;
      break;
    case 1:
      if (ctrl && data == HM_IDLE_WORD) break;
      if (!ctrl) {
        if (seen_hits == HM_SPY_SEGMENT_WORDS) {
          fail("spy segment with more than 16 hit words");
          parse_state = 0;
          break;
        }
        seen_words[seen_len++] = data;
        seen_hits++;
      } else if ((data >> 28) == 2 && (data >> 16) == 0x2000) {
        seen_words[seen_len++] = data;
        body_count = 0;
        parse_state = 2;
      } else {
        snprintf(text, sizeof(text), "cycle %lld: control word 0x%08x inside a spy segment", cycle,
                 data);
        fail(text);
        parse_state = 0;
      }
      break;
    default:
      if (ctrl && data == HM_IDLE_WORD) break;
      if (ctrl) {
        snprintf(text, sizeof(text), "cycle %lld: control word 0x%08x in a spy trailer", cycle,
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

int hm_spy_in_segment(void) { return parse_state != 0; }

/* Captures that must still be sent: taken ones, and undecided ones that may not be skipped */
int hm_spy_outstanding(void) {
  int outstanding = 0;
  for (long long index = capture_head; index < capture_total; index++) {
    const capture_t *capture = capture_at(index);
    if (capture->state == CAPTURE_TAKEN) {
      outstanding++;
    } else if (capture->state == CAPTURE_UNDECIDED) {
      int held_min, held_max;
      places_held(index, &held_min, &held_max);
      if (held_max < 2) outstanding++;
    }
  }
  return outstanding + (parse_state != 0);
}

/* At the end of traffic every undecided capture that sent nothing was skipped */
int hm_spy_finish(void) {
  int before = errors;
  char text[160];
  if (parse_state != 0) fail("output ended inside a spy segment");
  while (capture_head < capture_total) {
    capture_t *capture = capture_at(capture_head);
    if (capture->state == CAPTURE_UNDECIDED) {
      decide(capture_head, 0);
    } else if (capture->state == CAPTURE_TAKEN) {
      snprintf(text, sizeof(text), "crossing %d: %d of %d spy segments not sent", capture->number,
               segment_total(capture) - capture->next_segment, segment_total(capture));
      fail(text);
      capture->state = CAPTURE_DONE;
    }
    capture_head++;
  }
  printf("model: spy: %d sampled, %d captured, %d skipped, %d segments\n", sampled, captures_seen,
         skips_seen, segments_seen);
  fflush(stdout);
  return errors - before;
}

int hm_spy_errors(void) { return errors; }

int hm_spy_segments_seen(void) { return segments_seen; }

int hm_spy_captures_seen(void) { return captures_seen; }

int hm_spy_skips_seen(void) { return skips_seen; }

int hm_spy_sampled(void) { return sampled; }

void hm_spy_allow_double(int on) { allow_double = on; }

int hm_spy_double_segments(void) { return double_segments; }

/* An error planted in a word of the newest capture: 1 corrected, 2 detected */
void hm_spy_word_error(int word, int kind) {
  if (capture_total == 0 || word < 0 || word >= HM_SPY_CAPTURE_WORDS) {
    fail("spy word error planted with no capture");
    return;
  }
  capture_at(capture_total - 1)->word_error[word] = (unsigned char)kind;
}
