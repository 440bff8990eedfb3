/* Occupancy histogram reference model */
#ifndef HSL_MODEL_HIST_H
#define HSL_MODEL_HIST_H

#ifdef __cplusplus
extern "C" {
#endif

#define HM_HIST_BINS 1024

/* Build option and carried state */
void hm_hist_build(int histogram_enable);
void hm_hist_reset(void);
void hm_hist_reg_write(int addr, int data);
int hm_hist_reg_expect(int addr);

/* Crossing hooks of the crossing model */
void hm_hist_xing_start(int handle);
void hm_hist_lane(int handle, int layer, const int *columns, int count);

/* Bins for the testbench */
int hm_hist_bin(int index);
int hm_hist_data_read(void);
int hm_hist_counted(void);

#ifdef __cplusplus
}
#endif

#endif
