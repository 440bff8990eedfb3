/* Occupancy histogram reference model */
#include "hsl_model_hist.h"

#include <string.h>

#define MAX_HANDLES 32

static int hist_build = 1;
static int reg_enable, reg_crossings, hist_count, hist_addr;
static unsigned short bins[HM_HIST_BINS];
static unsigned char handle_counted[MAX_HANDLES];
static int counted_total;

void hm_hist_build(int histogram_enable) { hist_build = histogram_enable; }

void hm_hist_reset(void) {
  reg_enable = reg_crossings = hist_count = hist_addr = 0;
  memset(bins, 0, sizeof(bins));
  memset(handle_counted, 0, sizeof(handle_counted));
  counted_total = 0;
}

void hm_hist_reg_write(int addr, int data) {
  data &= 0xFFFF;
  if (!hist_build) return;
  if (addr == 0x0600) {
    reg_enable = data & 1;
    if (data & 2) {
      memset(bins, 0, sizeof(bins));
      hist_count = 0;
    }
  } else if (addr == 0x0601) {
    reg_crossings = data;
  } else if (addr == 0x0604) {
    hist_addr = data & (HM_HIST_BINS - 1);
  }
}

/* Register value the design must read back; HIST_DATA is read through hm_hist_data_read */
int hm_hist_reg_expect(int addr) {
  if (addr < 0x0600 || addr >= 0x0700) return -1;
  if (!hist_build) return 0;
  switch (addr) {
    case 0x0600: return reg_enable;
    case 0x0601: return reg_crossings;
    case 0x0602: return hist_count;
    case 0x0603: return (reg_crossings != 0 && hist_count >= reg_crossings) ? 2 : 0;
    case 0x0604: return hist_addr;
    default: break;
  }
  return addr >= 0x0680 ? -1 : 0;
}

/* Counting decision at the crossing start */
void hm_hist_xing_start(int handle) {
  int counted = hist_build && reg_enable && (reg_crossings == 0 || hist_count < reg_crossings);
  handle_counted[handle % MAX_HANDLES] = (unsigned char)counted;
  if (counted) {
    if (hist_count < 65535) hist_count++;
    counted_total++;
  }
}

/* Columns of the words that one lane's intake accepted */
void hm_hist_lane(int handle, int layer, const int *columns, int count) {
  if (!handle_counted[handle % MAX_HANDLES]) return;
  for (int index = 0; index < count; index++) {
    int bin = ((layer & 1) << 9) | (columns[index] & 0x1FF);
    if (bins[bin] < 65535) bins[bin]++;
  }
}

int hm_hist_bin(int index) { return bins[index & (HM_HIST_BINS - 1)]; }

/* Value of one HIST_DATA read, which then advances HIST_ADDR */
int hm_hist_data_read(void) {
  int value = hist_build ? bins[hist_addr] : 0;
  if (hist_build) hist_addr = (hist_addr + 1) & (HM_HIST_BINS - 1);
  return value;
}

int hm_hist_counted(void) { return counted_total; }
