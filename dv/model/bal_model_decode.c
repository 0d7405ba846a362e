/* Fixed-point layered EMS decoder */

#include <stdlib.h>
#include <string.h>

#include "bal_model.h"

static int table_entry(const int8_t table[8], int region)
{
    return ((table[region] & 63) ^ 32) - 32;
}

void bal_combine(const bal_code_t *code, int reads, const uint8_t *const *frames, const int8_t table[8],
                 int8_t *bit_llr)
{
    int bits = 6 * bal_code_stored(code);

    for (int j = 0; j < bits; j++) {
        int region = 0;
        for (int r = 0; r < reads; r++)
            region += (frames[r][j / 8] >> (j % 8)) & 1;
        bit_llr[j] = (int8_t)table_entry(table, region);
    }
}

typedef struct {
    bal_couple_t intrinsic[BAL_N_MAX][BAL_NM_MAX];
    bal_couple_t c2v[2][BAL_N_MAX][BAL_NM_MAX];
    uint8_t known_zero[BAL_N_MAX];
    uint8_t channel[BAL_N_MAX];
    uint8_t decision[BAL_N_MAX];
} decoder_state_t;

static void count_corrections(const bal_code_t *code, const uint8_t *channel, const uint8_t *decision,
                              bal_decode_result_t *result)
{
    result->corrected_symbols = 0;
    result->zero_to_one = 0;
    result->one_to_zero = 0;
    for (int m = 0; m < bal_code_stored(code); m++) {
        int n = bal_stored_index(code, m);
        uint8_t before = channel[n];
        uint8_t after = decision[n];
        result->corrected_symbols += before != after;
        for (int i = 0; i < 6; i++) {
            int was = (before >> i) & 1;
            int now = (after >> i) & 1;
            result->zero_to_one += !was && now;
            result->one_to_zero += was && !now;
        }
    }
}

void bal_decode_bits(int nm, const bal_code_t *code, const int8_t *bit_llr, uint8_t *frame_out,
                     bal_decode_result_t *result)
{
    decoder_state_t *state = calloc(1, sizeof *state);
    int n_total = bal_code_n(code);
    int stored = bal_code_stored(code);
    int limit = code->iter_limit < 1 ? 1 : code->iter_limit;

    /* Load intrinsics and channel decisions */
    for (int n = 0; n < n_total; n++) {
        state->known_zero[n] = 1;
        bal_certain_zero(nm, state->intrinsic[n]);
    }
    for (int m = 0; m < stored; m++) {
        int n = bal_stored_index(code, m);
        int hard = 0;
        for (int i = 0; i < 6; i++)
            if (bit_llr[6 * m + i] < 0)
                hard |= 1 << i;
        state->known_zero[n] = 0;
        state->channel[n] = (uint8_t)hard;
        bal_symbol_llr(nm, &bit_llr[6 * m], state->intrinsic[n]);
    }
    memcpy(state->decision, state->channel, sizeof state->decision);

    result->status = BAL_UNCORRECTABLE;
    result->iterations = limit;
    for (int iteration = 1; iteration <= limit; iteration++) {
        int settled = 1;

        for (int r = 0; r < 2; r++) {
            for (int k = 0; k < code->z; k++) {
                bal_couple_t in[BAL_DC_MAX][BAL_NM_MAX];
                bal_couple_t out[BAL_DC_MAX][BAL_NM_MAX];
                uint8_t coef[BAL_DC_MAX];
                uint8_t cz[BAL_DC_MAX];
                int symbol[BAL_DC_MAX];
                uint8_t parity;

                /* Read the variable nodes */
                for (int b = 0; b < BAL_DC_MAX; b++) {
                    if (b >= code->dc) {
                        bal_certain_zero(nm, in[b]);
                        coef[b] = 1;
                        cz[b] = 1;
                        continue;
                    }
                    int n = bal_code_symbol(code, r, k, b);
                    const bal_couple_t *c2v = (r == 0 && iteration == 1) ? NULL : state->c2v[1 - r][n];
                    uint8_t decision;
                    symbol[b] = n;
                    coef[b] = (uint8_t)code->coef[r][b];
                    cz[b] = state->known_zero[n];
                    bal_vnp(nm, state->intrinsic[n], c2v, code->vnp_offset, state->known_zero[n], in[b], &decision);
                    if (decision != state->decision[n])
                        settled = 0;
                    state->decision[n] = decision;
                }

                /* Run the check node and write back */
                bal_cnp(nm, in, coef, cz, out, &parity);
                if (parity != 0)
                    settled = 0;
                for (int b = 0; b < code->dc; b++)
                    memcpy(state->c2v[r][symbol[b]], out[b], sizeof(bal_couple_t) * (size_t)nm);
            }
        }

        if (settled) {
            result->status = BAL_OK;
            result->iterations = iteration;
            break;
        }
    }

    count_corrections(code, state->channel, state->decision, result);
    if (frame_out) {
        uint8_t symbols[BAL_N_MAX];
        for (int m = 0; m < stored; m++)
            symbols[m] = state->decision[bal_stored_index(code, m)];
        bal_pack_symbols(symbols, stored, frame_out);
    }
    free(state);
}

void bal_decode(int nm, const bal_code_t *code, int reads, const uint8_t *const *frames, const int8_t table[8],
                uint8_t *user_out, bal_decode_result_t *result)
{
    int8_t *bit_llr = malloc((size_t)(6 * bal_code_stored(code)));
    uint8_t frame[BAL_N_MAX];
    uint8_t symbols[BAL_N_MAX];
    int user_symbols = bal_code_k(code) - code->shortening;

    bal_combine(code, reads, frames, table, bit_llr);
    bal_decode_bits(nm, code, bit_llr, frame, result);

    /* Take the user data from the first K-S stored symbols */
    bal_unpack_symbols(frame, user_symbols, symbols);
    bal_pack_symbols(symbols, user_symbols, user_out);
    free(bit_llr);
}
