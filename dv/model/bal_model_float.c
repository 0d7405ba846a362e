/* Floating-point layered EMS decoder */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "bal_model.h"

static void float_certain_zero(int nm, bal_fcouple_t *msg)
{
    msg[0].llr = 0.0;
    msg[0].sym = 0;
    for (int n = 1; n < nm; n++) {
        msg[n].llr = HUGE_VAL;
        msg[n].sym = (uint8_t)n;
    }
}

/* Order candidates by ascending (LLR, symbol) and keep the first nm */
static void keep_smallest(int nm, const double value[64], const uint8_t present[64], bal_fcouple_t *msg)
{
    int order[64];
    int count = 0;

    for (int x = 0; x < 64; x++) {
        if (!present[x])
            continue;
        int q = count;
        while (q > 0 && value[order[q - 1]] > value[x]) {
            order[q] = order[q - 1];
            q--;
        }
        order[q] = x;
        count++;
    }
    for (int n = 0; n < nm; n++) {
        if (n < count) {
            msg[n].llr = value[order[n]];
            msg[n].sym = (uint8_t)order[n];
        } else {
            msg[n].llr = HUGE_VAL;
            msg[n].sym = 0;
        }
    }
}

void bal_float_symbol_llr(int nm, const double bit_llr[6], bal_fcouple_t *intrinsic)
{
    double value[64];
    uint8_t present[64];
    int hard = 0;

    for (int i = 0; i < 6; i++)
        if (bit_llr[i] < 0)
            hard |= 1 << i;
    for (int x = 0; x < 64; x++) {
        value[x] = 0.0;
        present[x] = 1;
        for (int i = 0; i < 6; i++)
            if (((x ^ hard) >> i) & 1)
                value[x] += fabs(bit_llr[i]);
    }
    keep_smallest(nm, value, present, intrinsic);
}

void bal_float_vnp(int nm, const bal_fcouple_t *intrinsic, const bal_fcouple_t *c2v, double offset, int known_zero,
                   bal_fcouple_t *v2c, uint8_t *decision)
{
    double from_intrinsic[64];
    double from_c2v[64];
    double value[64];
    uint8_t in_intrinsic[64] = {0};
    uint8_t in_c2v[64] = {0};
    uint8_t present[64];

    if (known_zero) {
        float_certain_zero(nm, v2c);
        *decision = 0;
        return;
    }
    if (c2v == NULL) {
        memcpy(v2c, intrinsic, sizeof(bal_fcouple_t) * (size_t)nm);
        *decision = intrinsic[0].sym;
        return;
    }

    for (int n = nm - 1; n >= 0; n--) {
        from_intrinsic[intrinsic[n].sym] = intrinsic[n].llr;
        in_intrinsic[intrinsic[n].sym] = 1;
        from_c2v[c2v[n].sym] = c2v[n].llr;
        in_c2v[c2v[n].sym] = 1;
    }
    for (int x = 0; x < 64; x++) {
        present[x] = in_intrinsic[x] || in_c2v[x];
        if (!present[x])
            continue;
        double li = in_intrinsic[x] ? from_intrinsic[x] : intrinsic[nm - 1].llr + offset;
        double lc = in_c2v[x] ? from_c2v[x] : c2v[nm - 1].llr + offset;
        value[x] = li + lc;
    }
    keep_smallest(nm, value, present, v2c);

    /* Normalize to the first couple */
    double base = v2c[0].llr;
    for (int n = 0; n < nm; n++)
        v2c[n].llr -= base;
    *decision = v2c[0].sym;
}

/* Elementary node over the full sum matrix */
static void float_ecn(int nm, const bal_fcouple_t *a, const bal_fcouple_t *b, bal_fcouple_t *out)
{
    double value[64];
    uint8_t present[64] = {0};

    for (int i = 0; i < nm; i++) {
        for (int j = 0; j < nm; j++) {
            int x = a[i].sym ^ b[j].sym;
            double sum = a[i].llr + b[j].llr;
            if (!present[x] || sum < value[x]) {
                value[x] = sum;
                present[x] = 1;
            }
        }
    }
    keep_smallest(nm, value, present, out);
}

void bal_float_cnp(int nm, int dc, const bal_fcouple_t in[BAL_DC_MAX][BAL_NM_MAX], const uint8_t coef[BAL_DC_MAX],
                   const uint8_t cz[BAL_DC_MAX], bal_fcouple_t out[BAL_DC_MAX][BAL_NM_MAX], uint8_t *parity)
{
    bal_fcouple_t input[BAL_DC_MAX][BAL_NM_MAX];
    bal_fcouple_t forward[BAL_DC_MAX][BAL_NM_MAX];
    bal_fcouple_t backward[BAL_DC_MAX][BAL_NM_MAX];
    bal_fcouple_t merged[BAL_NM_MAX];
    int index[BAL_DC_MAX];
    int count = 0;
    uint8_t sum = 0;

    /* Weight the inputs that are not certain zero */
    for (int k = 0; k < dc; k++) {
        if (cz[k]) {
            float_certain_zero(nm, out[k]);
            continue;
        }
        for (int n = 0; n < nm; n++) {
            input[count][n].llr = in[k][n].llr;
            input[count][n].sym = bal_gf_mul(in[k][n].sym, coef[k]);
        }
        sum ^= input[count][0].sym;
        index[count++] = k;
    }
    *parity = sum;

    /* Run the forward and backward chains */
    if (count > 0) {
        memcpy(forward[0], input[0], sizeof forward[0]);
        memcpy(backward[count - 1], input[count - 1], sizeof backward[0]);
    }
    for (int q = 1; q < count; q++)
        float_ecn(nm, forward[q - 1], input[q], forward[q]);
    for (int q = count - 2; q >= 0; q--)
        float_ecn(nm, backward[q + 1], input[q], backward[q]);

    /* Merge and divide */
    for (int q = 0; q < count; q++) {
        if (count == 1)
            float_certain_zero(nm, merged);
        else if (q == 0)
            memcpy(merged, backward[1], sizeof merged);
        else if (q == count - 1)
            memcpy(merged, forward[count - 2], sizeof merged);
        else
            float_ecn(nm, forward[q - 1], backward[q + 1], merged);
        uint8_t inverse = bal_gf_inv(coef[index[q]]);
        for (int n = 0; n < nm; n++) {
            out[index[q]][n].llr = merged[n].llr;
            out[index[q]][n].sym = bal_gf_mul(merged[n].sym, inverse);
        }
    }
}

typedef struct {
    bal_fcouple_t intrinsic[BAL_N_MAX][BAL_NM_MAX];
    bal_fcouple_t c2v[2][BAL_N_MAX][BAL_NM_MAX];
    uint8_t known_zero[BAL_N_MAX];
    uint8_t channel[BAL_N_MAX];
    uint8_t decision[BAL_N_MAX];
} float_state_t;

void bal_float_decode_frame(int nm, const bal_code_t *code, const double *bit_llr, double offset,
                            uint8_t *frame_out, bal_decode_result_t *result)
{
    float_state_t *state = calloc(1, sizeof *state);
    int n_total = bal_code_n(code);
    int stored = bal_code_stored(code);
    int limit = code->iter_limit < 1 ? 1 : code->iter_limit;

    /* Load intrinsics and channel decisions */
    for (int n = 0; n < n_total; n++) {
        state->known_zero[n] = 1;
        float_certain_zero(nm, state->intrinsic[n]);
    }
    for (int m = 0; m < stored; m++) {
        int n = bal_stored_index(code, m);
        int hard = 0;
        for (int i = 0; i < 6; i++)
            if (bit_llr[6 * m + i] < 0)
                hard |= 1 << i;
        state->known_zero[n] = 0;
        state->channel[n] = (uint8_t)hard;
        bal_float_symbol_llr(nm, &bit_llr[6 * m], state->intrinsic[n]);
    }
    memcpy(state->decision, state->channel, sizeof state->decision);

    result->status = BAL_UNCORRECTABLE;
    result->iterations = limit;
    for (int iteration = 1; iteration <= limit; iteration++) {
        int settled = 1;

        for (int r = 0; r < 2; r++) {
            for (int k = 0; k < code->z; k++) {
                bal_fcouple_t in[BAL_DC_MAX][BAL_NM_MAX];
                bal_fcouple_t out[BAL_DC_MAX][BAL_NM_MAX];
                uint8_t coef[BAL_DC_MAX];
                uint8_t cz[BAL_DC_MAX];
                int symbol[BAL_DC_MAX];
                uint8_t parity;

                for (int b = 0; b < code->dc; b++) {
                    int n = bal_code_symbol(code, r, k, b);
                    const bal_fcouple_t *c2v = (r == 0 && iteration == 1) ? NULL : state->c2v[1 - r][n];
                    uint8_t decision;
                    symbol[b] = n;
                    coef[b] = (uint8_t)code->coef[r][b];
                    cz[b] = state->known_zero[n];
                    bal_float_vnp(nm, state->intrinsic[n], c2v, offset, state->known_zero[n], in[b], &decision);
                    if (decision != state->decision[n])
                        settled = 0;
                    state->decision[n] = decision;
                }

                bal_float_cnp(nm, code->dc, in, coef, cz, out, &parity);
                if (parity != 0)
                    settled = 0;
                for (int b = 0; b < code->dc; b++)
                    memcpy(state->c2v[r][symbol[b]], out[b], sizeof(bal_fcouple_t) * (size_t)nm);
            }
        }

        if (settled) {
            result->status = BAL_OK;
            result->iterations = iteration;
            break;
        }
    }

    /* Count corrections over the stored symbols */
    result->corrected_symbols = 0;
    result->zero_to_one = 0;
    result->one_to_zero = 0;
    for (int m = 0; m < stored; m++) {
        int n = bal_stored_index(code, m);
        int before = state->channel[n];
        int after = state->decision[n];
        result->corrected_symbols += before != after;
        for (int i = 0; i < 6; i++) {
            result->zero_to_one += !((before >> i) & 1) && ((after >> i) & 1);
            result->one_to_zero += ((before >> i) & 1) && !((after >> i) & 1);
        }
    }
    if (frame_out) {
        uint8_t symbols[BAL_N_MAX];
        for (int m = 0; m < stored; m++)
            symbols[m] = state->decision[bal_stored_index(code, m)];
        bal_pack_symbols(symbols, stored, frame_out);
    }
    free(state);
}

void bal_float_decode(int nm, const bal_code_t *code, const double *bit_llr, double offset, uint8_t *user_out,
                      bal_decode_result_t *result)
{
    uint8_t frame[BAL_N_MAX];
    uint8_t symbols[BAL_N_MAX];
    int user_symbols = bal_code_k(code) - code->shortening;

    bal_float_decode_frame(nm, code, bit_llr, offset, frame, result);
    bal_unpack_symbols(frame, user_symbols, symbols);
    bal_pack_symbols(symbols, user_symbols, user_out);
}
