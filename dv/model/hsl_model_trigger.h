/* Triggered readout reference model */
#ifndef HSL_MODEL_TRIGGER_H
#define HSL_MODEL_TRIGGER_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define HM_TRIG_SLOTS 4
#define HM_TRIG_SLOT_WORDS 512
#define HM_TRIG_SEGMENT_WORDS 16
#define HM_TRIG_FLAG_DOUBLE_ERROR (1 << 15)
#define HM_TRIG_FLAG_TRUNCATED (1 << 14)

/* Outcome of a trigger command */
enum { HM_TRIG_HELD, HM_TRIG_OFF, HM_TRIG_GONE, HM_TRIG_BUSY, HM_TRIG_IGNORED, HM_TRIG_INVALID };

/* Build option and carried state */
void hm_trig_build(int trigger_enable);
void hm_trig_reset(void);
void hm_trig_reg_write(int addr, int data);
int hm_trig_reg_expect(int addr);

/* Crossing and fast-command hooks of the crossing model */
void hm_trig_xing_start(int handle, int number, long long cycle);
void hm_trig_xing_late(int handle, int number);
void hm_trig_xing_close(int handle, int end, long long end_cycle);
void hm_trig_resync(void);
void hm_trig_frame_end(long long cycle);

/* A trigger command decoded in the given cycle; returns the outcome */
int hm_trig_command(long long cycle, int running);

/* Output stream: returns -1 when the word is not part of a trigger segment, else the errors found */
int hm_trig_out_word(long long cycle, unsigned int data, int ctrl);
int hm_trig_in_segment(void);

/* Checks for the testbench */
int hm_trig_outstanding(void);
int hm_trig_finish(void);
int hm_trig_errors(void);
int hm_trig_segments_seen(void);
int hm_trig_served_seen(void);
int hm_trig_sending(void);
int hm_trig_sending_segments_left(void);
int hm_trig_held(void);
int hm_trig_newest_slot(int back);
int hm_trig_newest_number(int back);
int hm_trig_newest_kept(int back, int lane);
int hm_trig_word_error(int back, int lane, int word, unsigned long long flip);
int hm_trig_double_segments(void);

#ifdef __cplusplus
}
#endif

#endif
