/* Spy readout reference model */
#ifndef HSL_MODEL_SPY_H
#define HSL_MODEL_SPY_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define HM_SPY_CAPTURE_WORDS 512
#define HM_SPY_SEGMENT_WORDS 16
#define HM_SPY_FLAG_DOUBLE_ERROR (1 << 15)
#define HM_SPY_FLAG_TRUNCATED (1 << 14)

/* Build option and carried state */
void hm_spy_build(int spy_enable);
void hm_spy_reset(void);
void hm_spy_reg_write(int addr, int data);
int hm_spy_reg_expect(int addr);

/* Crossing hooks of the crossing model */
void hm_spy_xing_start(int handle, int number, long long cycle);
void hm_spy_xing_late(int handle, int number);
void hm_spy_xing_close(int handle, int end);

/* Output stream: returns -1 when the word is not part of a spy segment, else the errors found */
int hm_spy_out_word(long long cycle, unsigned int data, int ctrl);
int hm_spy_in_segment(void);

/* Checks for the testbench */
int hm_spy_outstanding(void);
int hm_spy_finish(void);
int hm_spy_errors(void);
int hm_spy_segments_seen(void);
int hm_spy_captures_seen(void);
int hm_spy_skips_seen(void);
int hm_spy_sampled(void);
void hm_spy_allow_double(int on);
int hm_spy_double_segments(void);
void hm_spy_word_error(int word, int kind);

#ifdef __cplusplus
}
#endif

#endif
