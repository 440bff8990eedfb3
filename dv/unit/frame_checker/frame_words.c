/* Expected frame words for the frame checker test */
#include "../../model/hsl_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static unsigned int words[2 + HM_MAX_STUBS + HM_TRAILER_WORDS];

/* Copy the next expected frame; returns its length */
int fc_frame_length(void) { return hm_expected_frame(words, (int)(sizeof(words) / sizeof(words[0]))); }

unsigned int fc_frame_word(int index) { return words[index]; }

#ifdef __cplusplus
}
#endif
