/* Encoder testbench bridge to the reference model */

#include <string.h>

#include "bal_model.h"
#include "svdpi.h"

static void load_code(bal_code_t *code, int z, int dc, int shortening, const int *coef, const int *shift)
{
    memset(code, 0, sizeof(*code));
    code->valid = 1;
    code->z = z;
    code->dc = dc;
    code->shortening = shortening;
    for (int r = 0; r < 2; r++) {
        for (int b = 0; b < BAL_DC_MAX; b++)
            code->coef[r][b] = coef[r * BAL_DC_MAX + b];
        for (int b = 0; b < BAL_INFO_COLS_MAX; b++)
            code->shift[r][b] = shift[r * BAL_INFO_COLS_MAX + b];
    }
}

/* Encode user bytes into a frame, returns -1 for a singular slot */
int bal_encoder_tb_encode(int z, int dc, int shortening, const svOpenArrayHandle coef,
                          const svOpenArrayHandle shift, const svOpenArrayHandle user,
                          const svOpenArrayHandle frame)
{
    bal_code_t code;

    load_code(&code, z, dc, shortening, (const int *)svGetArrayPtr(coef), (const int *)svGetArrayPtr(shift));
    return bal_encode(&code, (const uint8_t *)svGetArrayPtr(user), (uint8_t *)svGetArrayPtr(frame));
}

/* Number of unsatisfied checks of a packed frame */
int bal_encoder_tb_syndrome(int z, int dc, int shortening, const svOpenArrayHandle coef,
                            const svOpenArrayHandle shift, const svOpenArrayHandle frame)
{
    bal_code_t code;

    load_code(&code, z, dc, shortening, (const int *)svGetArrayPtr(coef), (const int *)svGetArrayPtr(shift));
    return bal_syndrome_weight(&code, (const uint8_t *)svGetArrayPtr(frame));
}

/* Whether the staircase of a slot is singular */
int bal_encoder_tb_singular(int z, int dc, const svOpenArrayHandle coef, const svOpenArrayHandle shift)
{
    bal_code_t code;

    load_code(&code, z, dc, 0, (const int *)svGetArrayPtr(coef), (const int *)svGetArrayPtr(shift));
    return bal_code_singular(&code);
}
