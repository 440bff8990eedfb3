/* Crossing-level reference model */
#ifndef HSL_MODEL_H
#define HSL_MODEL_H

#include <stdint.h>

#include "hsl_model_automask.h"
#include "hsl_model_cluster.h"
#include "hsl_model_pair.h"

#ifdef __cplusplus
extern "C" {
#endif

#define HM_LAYERS 2
#define HM_LANES 16
#define HM_MASK_WORDS 1024
#define HM_BUFFER_STUBS 1024
#define HM_TRAILER_WORDS 16
#define HM_MAX_STUBS 8192
#define HM_MAX_CLUSTERS 16384
#define HM_IDLE_WORD 0xBCBCBCBCu

/* Reject causes inside the window, in trailer order */
enum { HM_REJ_PARITY, HM_REJ_RANGE, HM_REJ_DUPLICATE, HM_REJ_ORDER, HM_REJ_CAP, HM_REJ_CAUSES };

/* Trailer flag bits */
#define HM_FLAG_STUB_BUFFER_DOUBLE (1 << 15)
#define HM_FLAG_MASK_DOUBLE (1 << 14)
#define HM_FLAG_STUB_TRUNCATED (1 << 13)
#define HM_FLAG_TABLE_DOUBLE (1 << 12)
#define HM_FLAG_CORRELATION_ABORTED (1 << 11)
#define HM_FLAG_WINDOW_OVERFLOW (1 << 10)
#define HM_FLAG_STORE_DOUBLE (1 << 9)
#define HM_FLAG_STORE_REGION_FULL (1 << 8)
#define HM_FLAG_CLUSTER_TABLE_FULL (1 << 7)
#define HM_FLAG_HIT_CAP_REACHED (1 << 6)
#define HM_FLAG_FRAGMENT_DOUBLE (1 << 5)
#define HM_FLAG_QUEUE_DOUBLE (1 << 4)
#define HM_FLAG_EDGE_DOUBLE (1 << 3)

/* Register-visible configuration, taken as a set at each crossing start */
typedef struct {
  int window_length, idle_close, hit_cap, toa_window;
  hm_back_cfg_t back;
  int stub_limit;
  int timewalk[HM_LAYERS][32];
  int offset[HM_LAYERS][64];
  uint16_t mask[HM_LAYERS][HM_BUSES][HM_MASK_WORDS];
  hm_am_config_t automask;
} hm_config_t;

/* Per-layer accounting of one crossing */
typedef struct {
  int received, clustered, masked, rej[HM_REJ_CAUSES];
} hm_layer_counts_t;

/* Configuration and carried state */
void hm_model_reset(int time_walk_enable);
void hm_reg_write(int addr, int data);
int hm_reg_expect(int addr);
int hm_reg_expect_slack(int addr);
void hm_swap_request(int running);
void hm_fcmd_calibration(void);
void hm_fcmd_resync(void);
void hm_fcmd_invalid(void);
void hm_rej_window(int layer);
int hm_bank_select(void);
int hm_swap_pending(void);
void hm_table_set_double(int bank, int word, int value);
unsigned long long hm_table_word(int bank, int word);
int hm_counter(void);

/* Crossings: build, start, close */
int hm_xing_new(void);
void hm_xing_push(int handle, int lane, int offset, unsigned int word);
int hm_xing_lane_count(int handle, int lane);
unsigned int hm_xing_lane_word(int handle, int lane, int index);
int hm_xing_lane_offset(int handle, int lane, int index);
int hm_xing_total(int handle);
int hm_xing_start(int handle, long long cycle, int payload, int inserted);
void hm_xing_late(int handle, int payload, int restart_offset);
void hm_xing_close(int handle, int close_offset, int resync);
void hm_xing_discard(int handle, int running);

/* Output checking */
int hm_out_word(long long cycle, unsigned int data, int ctrl);
int hm_expected_frame(unsigned int *words, int max_words);
int hm_frames_pending(void);
int hm_frames_checked(void);
int hm_errors(void);
int hm_latency_max(void);
void hm_latency_clear(void);
int hm_idle_fill(void);
int hm_aborted_frames(void);
int hm_passed_max(void);
int hm_expected_rej_total(int layer, int cause);
void hm_set_tolerant(int on);
void hm_mask_error(int layer, int bus, int word, int kind);
void hm_store_error(int layer, int col_half, int row_half, int kind);
/* Body queue word error in the next crossing: kind 1 single, 2 double dropping that many body clusters of the bus */
void hm_queue_error(int layer, int bus, int kind, int dropped);
void hm_stub_buffer_error(int kind);
void hm_stub_buffer_error_every(int kind);
void hm_frag_error(int layer, int boundary, int side, int row, int kind);
void hm_edge_error(int layer, int bus, int last, int group, int kind);
void hm_readback_running(int on);
void hm_set_buffer_loose(int on);
int hm_buffer_truncated_frames(void);
int hm_buffer_double_dropped(void);
void hm_require_exact(int on);
int hm_expected_field(int number, int index);
int hm_exact_frames(void);
int hm_loose_frames(void);
int hm_window_drop_frames(void);
int hm_window_drop_total(void);
int hm_band_load_max(void);
void hm_note(const char *text);

/* Random double flips in SRAM words, by kind */
enum {
  HM_FLIP_MASK,
  HM_FLIP_FRAGMENT,
  HM_FLIP_STORE,
  HM_FLIP_TABLE,
  HM_FLIP_STUB_BUFFER,
  HM_FLIP_QUEUE,
  HM_FLIP_EDGE,
  HM_FLIP_KINDS
};
void hm_flip_mode(int on);
int hm_flip_note(int kind, long long cycle);
void hm_flip_repaired(int index, long long cycle);
void hm_flip_mask_empty(int on);
int hm_flip_frames(int kind);
int hm_flip_excused(void);
long long hm_flip_field_sum(int index);

/* Frame helpers */
uint16_t hm_crc16_bits(uint16_t crc, uint32_t value, int bits);
unsigned int hm_hit_word(int col, int row, int toa, int tot);

/* SECDED of the model, written from the general Hamming construction */
int hm_secded_check_bits(int data_bits);
unsigned int hm_secded_encode(unsigned long long data, int data_bits);
int hm_secded_decode(unsigned long long data, unsigned int check, int data_bits,
                     unsigned long long *corrected);
int hm_secded_selftest(int data_bits, int seed);

/* Generator */
void hm_gen_seed(int seed);
void hm_gen_clear(void);
void hm_gen_pixel(int layer, int col, int row, int toa, int tot);
void hm_gen_pairs(int count, int col_low, int col_high, int second);
void hm_gen_fill_bus(int layer, int bus, int count);
int hm_gen_crossing(int handle, int signals, int out_of_time, int steep, int wide, int noise,
                    int fill_per_bus, int spread);
int hm_gen_table(int bend_max);
int hm_gen_table_wide(int bend_max, int region_mask);
int hm_gen_cluster_fill(int hits_per_bus, int signals_per_region);
int hm_gen_even_grid(int per_column, int top_row_shift, int bottom_toa, int dt_min, int dt_span);
int hm_gen_table_count(void);
int hm_gen_table_address(int index);
unsigned int hm_gen_table_half(int index, int half);
int hm_gen_random(int range);

#ifdef __cplusplus
}
#endif

#endif
