/* Core testbench bridge to the reference model */

#include <string.h>

#include "bal_model.h"
#include "svdpi.h"

/* Code parameters as the testbench passes them: coef[2][24], shift[2][22] */
static void load_code(bal_code_t *code, const int *param, const int *coef, const int *shift)
{
    memset(code, 0, sizeof(*code));
    code->valid = 1;
    code->z = param[0];
    code->dc = param[1];
    code->shortening = param[2];
    code->iter_limit = param[3];
    code->vnp_offset = param[4];
    code->hard_table = param[5];
    for (int r = 0; r < 2; r++) {
        for (int b = 0; b < BAL_DC_MAX; b++)
            code->coef[r][b] = coef[r * BAL_DC_MAX + b];
        for (int b = 0; b < BAL_INFO_COLS_MAX; b++)
            code->shift[r][b] = shift[r * BAL_INFO_COLS_MAX + b];
    }
}

/* Encode user bytes into a packed frame, -1 for a singular staircase */
int bal_core_tb_encode(const svOpenArrayHandle param, const svOpenArrayHandle coef, const svOpenArrayHandle shift,
                       const svOpenArrayHandle user, const svOpenArrayHandle frame)
{
    bal_code_t code;

    load_code(&code, (const int *)svGetArrayPtr(param), (const int *)svGetArrayPtr(coef),
              (const int *)svGetArrayPtr(shift));
    return bal_encode(&code, (const uint8_t *)svGetArrayPtr(user), (uint8_t *)svGetArrayPtr(frame));
}

/* Decode R reads, each frame_stride bytes apart in frames, with an LLR table.
   result receives status, iterations, corrected, 0-to-1 and 1-to-0. */
void bal_core_tb_decode(int nm, const svOpenArrayHandle param, const svOpenArrayHandle coef,
                        const svOpenArrayHandle shift, int reads, int frame_stride,
                        const svOpenArrayHandle frames, const svOpenArrayHandle table,
                        const svOpenArrayHandle user, const svOpenArrayHandle result)
{
    bal_code_t code;
    bal_decode_result_t outcome;
    const uint8_t *read_frames[BAL_READS_MAX];
    int8_t llr_table[8];
    const int *table_values = (const int *)svGetArrayPtr(table);
    const uint8_t *frame_bytes = (const uint8_t *)svGetArrayPtr(frames);
    int *result_values = (int *)svGetArrayPtr(result);

    load_code(&code, (const int *)svGetArrayPtr(param), (const int *)svGetArrayPtr(coef),
              (const int *)svGetArrayPtr(shift));
    for (int i = 0; i < 8; i++)
        llr_table[i] = (int8_t)table_values[i];
    for (int r = 0; r < reads && r < BAL_READS_MAX; r++)
        read_frames[r] = frame_bytes + (size_t)r * (size_t)frame_stride;
    bal_decode(nm, &code, reads, read_frames, llr_table, (uint8_t *)svGetArrayPtr(user), &outcome);
    result_values[0] = outcome.status;
    result_values[1] = outcome.iterations;
    result_values[2] = outcome.corrected_symbols;
    result_values[3] = outcome.zero_to_one;
    result_values[4] = outcome.one_to_zero;
}

/* Nonzero when the staircase of the slot is singular */
int bal_core_tb_singular(const svOpenArrayHandle param, const svOpenArrayHandle coef,
                         const svOpenArrayHandle shift)
{
    bal_code_t code;

    load_code(&code, (const int *)svGetArrayPtr(param), (const int *)svGetArrayPtr(coef),
              (const int *)svGetArrayPtr(shift));
    return bal_code_singular(&code);
}
