/* Variable node and symbol LLRs */

#include <stdlib.h>

#include "bal_model.h"

void bal_symbol_llr(int nm, const int8_t bit_llr[6], bal_couple_t *intrinsic)
{
    int llr[64];
    int hard = 0;
    int count = 0;

    for (int i = 0; i < 6; i++)
        if (bit_llr[i] < 0)
            hard |= 1 << i;

    /* Sum the distance at full width, then saturate */
    for (int x = 0; x < 64; x++) {
        int sum = 0;
        for (int i = 0; i < 6; i++)
            if (((x ^ hard) >> i) & 1)
                sum += abs(bit_llr[i]);
        llr[x] = sum > BAL_LLR_MAX ? BAL_LLR_MAX : sum;
    }

    /* List by ascending (LLR, symbol) */
    for (int value = 0; value <= BAL_LLR_MAX && count < nm; value++) {
        for (int x = 0; x < 64 && count < nm; x++) {
            if (llr[x] != value)
                continue;
            intrinsic[count].llr = (uint8_t)value;
            intrinsic[count].sym = (uint8_t)x;
            count++;
        }
    }
}

void bal_vnp(int nm, const bal_couple_t *intrinsic, const bal_couple_t *c2v, int offset, int known_zero,
             bal_couple_t *v2c, uint8_t *decision)
{
    int from_intrinsic[64];
    int from_c2v[64];
    int sum[64];
    int order[64];
    int count = 0;

    if (known_zero) {
        bal_certain_zero(nm, v2c);
        *decision = 0;
        return;
    }
    if (c2v == NULL) {
        for (int n = 0; n < nm; n++)
            v2c[n] = intrinsic[n];
        *decision = intrinsic[0].sym;
        return;
    }

    /* Look up both lists by symbol */
    for (int x = 0; x < 64; x++) {
        from_intrinsic[x] = -1;
        from_c2v[x] = -1;
    }
    for (int n = nm - 1; n >= 0; n--) {
        from_intrinsic[intrinsic[n].sym & 63] = intrinsic[n].llr;
        from_c2v[c2v[n].sym & 63] = c2v[n].llr;
    }

    /* Sum over the union at full width, absent symbols at last plus offset */
    for (int x = 0; x < 64; x++) {
        if (from_intrinsic[x] < 0 && from_c2v[x] < 0)
            continue;
        int li = from_intrinsic[x] >= 0 ? from_intrinsic[x] : intrinsic[nm - 1].llr + offset;
        int lc = from_c2v[x] >= 0 ? from_c2v[x] : c2v[nm - 1].llr + offset;
        sum[x] = li + lc;

        /* Insert by (sum, symbol), symbols arriving in ascending order */
        int q = count;
        while (q > 0 && sum[order[q - 1]] > sum[x]) {
            order[q] = order[q - 1];
            q--;
        }
        order[q] = x;
        count++;
    }

    /* Normalize, then saturate */
    int base = sum[order[0]];
    for (int n = 0; n < nm; n++) {
        int value = sum[order[n]] - base;
        v2c[n].llr = (uint8_t)(value > BAL_LLR_MAX ? BAL_LLR_MAX : value);
        v2c[n].sym = (uint8_t)order[n];
    }
    *decision = v2c[0].sym;
}
