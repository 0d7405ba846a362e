/* Recovery ladder model */

#ifndef BAL_MODEL_RECOVER_H
#define BAL_MODEL_RECOVER_H

#include <stdint.h>

#include "bal_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define BAL_RUNGS_MAX 8

/* Ladder table, cumulative reads and LLR table per rung and threshold set per read */
typedef struct {
    int reads[BAL_RUNGS_MAX];
    int table[BAL_RUNGS_MAX];
    int thresh[BAL_READS_MAX];
} bal_ladder_t;

/* Run the ladder on one page up to last_rung. frames[i] is the page read at
   the threshold set of read i. frame_out receives the decoded frame of the
   last attempt made. Returns the rung of that attempt. */
int bal_recover(int nm, const bal_code_t *code, const bal_ladder_t *ladder, int last_rung,
                const uint8_t *const *frames, const int8_t tables[][8], uint8_t *frame_out,
                bal_decode_result_t *result);

#ifdef __cplusplus
}
#endif

#endif
