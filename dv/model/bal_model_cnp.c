/* Check node */

#include <string.h>

#include "bal_model.h"

void bal_certain_zero(int nm, bal_couple_t *msg)
{
    msg[0].llr = 0;
    msg[0].sym = 0;
    for (int n = 1; n < nm; n++) {
        msg[n].llr = BAL_LLR_MAX;
        msg[n].sym = (uint8_t)n;
    }
}

int bal_message_valid(int nm, const bal_couple_t *msg)
{
    uint64_t seen = 0;

    if (msg[0].llr != 0)
        return 0;
    for (int n = 0; n < nm; n++) {
        if (msg[n].llr > BAL_LLR_MAX || msg[n].sym > 63)
            return 0;
        if (n > 0 && msg[n].llr < msg[n - 1].llr)
            return 0;
        if ((seen >> msg[n].sym) & 1)
            return 0;
        seen |= 1ull << msg[n].sym;
    }
    return 1;
}

void bal_ecn_bubbles(int kind, int p, int *rows, int *cols)
{
    static const int last_22[3] = {3, 5, 6};
    static const int last_12[3] = {10, 12, 14};

    if (p <= last_22[kind]) {
        *rows = 2;
        *cols = 2;
    } else if (p <= last_12[kind]) {
        *rows = 1;
        *cols = 2;
    } else {
        *rows = 1;
        *cols = 1;
    }
}

void bal_ecn(int t, int rows, int cols, const bal_stream_t *a, const bal_stream_t *b, bal_stream_t *out)
{
    bal_stream_t result;
    int head[4] = {0, 0, 0, 0};
    int lines = rows + cols;
    uint8_t used[64];
    int kept_llr[2 * BAL_T_MAX];
    int kept_sym[2 * BAL_T_MAX];
    int kept_cycle[2 * BAL_T_MAX];
    int kept = 0;

    /* Pass a certain-zero operand through */
    if (a->cz) {
        *out = *b;
        return;
    }
    if (b->cz) {
        *out = *a;
        return;
    }

    memset(used, 0, sizeof used);
    for (int c = 0; c < t; c++) {
        for (int n = 0; n < 2; n++) {
            int best = -1;
            int best_sum = 0;
            int best_i = 0;
            int best_j = 0;
            int blocked = 0;

            /* Require an available head on every line with cells */
            for (int line = 0; line < lines; line++) {
                int i = line < rows ? line : rows + head[line];
                int j = line < rows ? head[line] : line - rows;
                if (i >= t || j >= t)
                    continue;
                if (i > c || j > c) {
                    blocked = 1;
                    break;
                }
                int sum = a->pos[i].llr + b->pos[j].llr;
                if (best < 0 || sum < best_sum) {
                    best = line;
                    best_sum = sum;
                    best_i = i;
                    best_j = j;
                }
            }
            if (blocked || best < 0)
                break;
            head[best]++;

            /* Keep valid cells with a new symbol */
            uint8_t sym = a->pos[best_i].sym ^ b->pos[best_j].sym;
            if (a->pos[best_i].valid && b->pos[best_j].valid && !used[sym]) {
                used[sym] = 1;
                kept_llr[kept] = best_sum > BAL_LLR_MAX ? BAL_LLR_MAX : best_sum;
                kept_sym[kept] = sym;
                kept_cycle[kept] = c;
                kept++;
            }
        }
    }

    /* Fill positions with kept cells in order, each once kept by cycle k+a */
    memset(&result, 0, sizeof result);
    int placed = 0;
    for (int k = 0; k < t; k++) {
        if (placed < kept && kept_cycle[placed] <= k + rows) {
            result.pos[k].valid = 1;
            result.pos[k].llr = (uint8_t)kept_llr[placed];
            result.pos[k].sym = (uint8_t)kept_sym[placed];
            placed++;
        } else {
            result.pos[k].valid = 0;
            result.pos[k].llr = k ? result.pos[k - 1].llr : 0;
            result.pos[k].sym = 0;
        }
    }
    result.cz = 0;
    *out = result;
}

void bal_cnp_presort(int nm, const bal_couple_t in[BAL_DC_MAX][BAL_NM_MAX], const uint8_t cz[BAL_DC_MAX],
                     int pi[BAL_DC_MAX])
{
    int key[BAL_DC_MAX];

    (void)nm;
    for (int k = 0; k < BAL_DC_MAX; k++)
        key[k] = cz[k] ? 64 : in[k][1].llr;

    /* Sort stably, so lower inputs stay first on ties */
    for (int p = 0; p < BAL_DC_MAX; p++) {
        int k = p;
        int q = p;
        while (q > 0 && key[pi[q - 1]] > key[k]) {
            pi[q] = pi[q - 1];
            q--;
        }
        pi[q] = k;
    }
}

static void make_stream(int nm, const bal_couple_t *msg, uint8_t coef, int cz, bal_stream_t *stream)
{
    bal_couple_t zero[BAL_NM_MAX];
    int t = nm + 4;

    if (cz) {
        bal_certain_zero(nm, zero);
        msg = zero;
        coef = 1;
    }
    memset(stream, 0, sizeof *stream);
    stream->cz = cz;
    for (int n = 0; n < t; n++) {
        if (n < nm) {
            stream->pos[n].valid = 1;
            stream->pos[n].llr = msg[n].llr;
            stream->pos[n].sym = bal_gf_mul(msg[n].sym, coef);
        } else {
            stream->pos[n].valid = 0;
            stream->pos[n].llr = BAL_LLR_MAX;
            stream->pos[n].sym = 0;
        }
    }
}

static void stream_to_message(int nm, const bal_stream_t *stream, uint8_t coef, bal_couple_t *msg)
{
    uint64_t used = 0;
    int count = 0;
    int t = nm + 4;

    if (stream->cz) {
        bal_certain_zero(nm, msg);
    } else {
        /* Keep valid positions in order, up to the cut at the fifth invalid one */
        int invalid = 0;
        for (int n = 0; n < t && count < nm; n++) {
            if (!stream->pos[n].valid) {
                if (++invalid > t - nm)
                    break;
                continue;
            }
            msg[count].llr = stream->pos[n].llr;
            msg[count].sym = stream->pos[n].sym;
            used |= 1ull << stream->pos[n].sym;
            count++;
        }

        /* Pad with the smallest unused symbols */
        for (int x = 0; x < 64 && count < nm; x++) {
            if ((used >> x) & 1)
                continue;
            msg[count].llr = BAL_LLR_MAX;
            msg[count].sym = (uint8_t)x;
            count++;
        }
    }

    /* Divide out the edge coefficient */
    uint8_t inverse = bal_gf_inv(coef);
    for (int n = 0; n < nm; n++)
        msg[n].sym = bal_gf_mul(msg[n].sym, inverse);
}

void bal_cnp(int nm, const bal_couple_t in[BAL_DC_MAX][BAL_NM_MAX], const uint8_t coef[BAL_DC_MAX],
             const uint8_t cz[BAL_DC_MAX], bal_couple_t out[BAL_DC_MAX][BAL_NM_MAX], uint8_t *parity)
{
    static bal_stream_t input[BAL_DC_MAX];
    static bal_stream_t forward[BAL_DC_MAX];
    static bal_stream_t backward[BAL_DC_MAX];
    static bal_stream_t merged[BAL_DC_MAX];
    int pi[BAL_DC_MAX];
    int t = nm + 4;
    int rows, cols;
    uint8_t sum = 0;

    /* Weight inputs and form parity */
    for (int k = 0; k < BAL_DC_MAX; k++) {
        if (!cz[k])
            sum ^= bal_gf_mul(in[k][0].sym, coef[k]);
    }
    *parity = sum;

    /* Pre-sort and switch in */
    bal_cnp_presort(nm, in, cz, pi);
    for (int p = 0; p < BAL_DC_MAX; p++)
        make_stream(nm, in[pi[p]], coef[pi[p]], cz[pi[p]] != 0, &input[p]);

    /* Run the forward chain */
    forward[0] = input[0];
    for (int p = 1; p <= BAL_DC_MAX - 2; p++) {
        bal_ecn_bubbles(0, p, &rows, &cols);
        bal_ecn(t, rows, cols, &forward[p - 1], &input[p], &forward[p]);
    }

    /* Run the backward chain */
    backward[BAL_DC_MAX - 1] = input[BAL_DC_MAX - 1];
    for (int p = BAL_DC_MAX - 2; p >= 1; p--) {
        bal_ecn_bubbles(1, p, &rows, &cols);
        bal_ecn(t, rows, cols, &backward[p + 1], &input[p], &backward[p]);
    }

    /* Merge both chains */
    merged[0] = backward[1];
    merged[BAL_DC_MAX - 1] = forward[BAL_DC_MAX - 2];
    for (int p = 1; p <= BAL_DC_MAX - 2; p++) {
        bal_ecn_bubbles(2, p, &rows, &cols);
        bal_ecn(t, rows, cols, &forward[p - 1], &backward[p + 1], &merged[p]);
    }

    /* Switch out and divide */
    for (int p = 0; p < BAL_DC_MAX; p++)
        stream_to_message(nm, &merged[p], coef[pi[p]], out[pi[p]]);
}
