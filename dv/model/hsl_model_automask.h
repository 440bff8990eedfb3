/* Auto-mask reference model */
#ifndef HSL_MODEL_AUTOMASK_H
#define HSL_MODEL_AUTOMASK_H

#ifdef __cplusplus
extern "C" {
#endif

#define HM_AM_ENTRIES 8
#define HM_AM_SLOTS 8

/* Auto-mask part of the configuration set */
typedef struct {
  int enable, n, t;
} hm_am_config_t;

/* Carried state and registers */
void hm_am_reset(void);
void hm_am_reg_write(int addr, int data);
int hm_am_reg_expect(int addr);
void hm_am_clear_counters(void);
void hm_am_now(long long cycle);

/* Crossing hooks */
void hm_am_take_config(hm_am_config_t *cfg, long long start_cycle);
void hm_am_window(long long last_cycle);
int hm_am_hit(const hm_am_config_t *cfg, int layer, int bus, int local_col, int row);
void hm_am_end(const hm_am_config_t *cfg, int layer, int bus);

/* Queries for the tests */
int hm_am_pixel_state(int layer, int col, int row);
int hm_am_used(int layer);
int hm_am_candidates(int layer);
int hm_am_counter(int index);
int hm_am_clear_pending(void);
int hm_am_clear_undecided(void);

#ifdef __cplusplus
}
#endif

#endif
