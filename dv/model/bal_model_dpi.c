/* DPI-C wrappers of the reference model */

#include <string.h>

#include "bal_model.h"

#define DPI_STRIDE BAL_NM_MAX

static void code_from_words(const int *words, bal_code_t *code)
{
    memset(code, 0, sizeof *code);
    code->valid = words[0];
    code->z = words[1];
    code->dc = words[2];
    code->shortening = words[3];
    code->iter_limit = words[4];
    code->vnp_offset = words[5];
    code->hard_table = words[6];
    for (int r = 0; r < 2; r++) {
        for (int b = 0; b < BAL_INFO_COLS_MAX; b++)
            code->shift[r][b] = words[7 + r * BAL_INFO_COLS_MAX + b];
        for (int b = 0; b < BAL_DC_MAX; b++)
            code->coef[r][b] = words[7 + 2 * BAL_INFO_COLS_MAX + r * BAL_DC_MAX + b];
    }
}

static void couples_from_words(int count, const int *llr, const int *sym, bal_couple_t *msg)
{
    for (int n = 0; n < count; n++) {
        msg[n].llr = (uint8_t)(llr[n] & 63);
        msg[n].sym = (uint8_t)(sym[n] & 63);
    }
}

static void couples_to_words(int count, const bal_couple_t *msg, int *llr, int *sym)
{
    for (int n = 0; n < count; n++) {
        llr[n] = msg[n].llr;
        sym[n] = msg[n].sym;
    }
}

int bal_dpi_gf_mul(int a, int b)
{
    return bal_gf_mul((uint8_t)a, (uint8_t)b);
}

int bal_dpi_gf_inv(int a)
{
    return bal_gf_inv((uint8_t)a);
}

void bal_dpi_cnp(int nm, const int *in_llr, const int *in_sym, const int *coef, const int *cz, int *out_llr,
                 int *out_sym, int *parity)
{
    bal_couple_t in[BAL_DC_MAX][BAL_NM_MAX];
    bal_couple_t out[BAL_DC_MAX][BAL_NM_MAX];
    uint8_t coefficient[BAL_DC_MAX];
    uint8_t certain_zero[BAL_DC_MAX];
    uint8_t sum;

    memset(out, 0, sizeof out);
    for (int k = 0; k < BAL_DC_MAX; k++) {
        couples_from_words(nm, &in_llr[k * DPI_STRIDE], &in_sym[k * DPI_STRIDE], in[k]);
        coefficient[k] = (uint8_t)(coef[k] & 63);
        certain_zero[k] = cz[k] != 0;
    }
    bal_cnp(nm, in, coefficient, certain_zero, out, &sum);
    for (int k = 0; k < BAL_DC_MAX; k++)
        couples_to_words(nm, out[k], &out_llr[k * DPI_STRIDE], &out_sym[k * DPI_STRIDE]);
    *parity = sum;
}

void bal_dpi_vnp(int nm, const int *intrinsic_llr, const int *intrinsic_sym, const int *c2v_llr, const int *c2v_sym,
                 int no_message, int offset, int known_zero, int *v2c_llr, int *v2c_sym, int *decision)
{
    bal_couple_t intrinsic[BAL_NM_MAX] = {{0, 0}};
    bal_couple_t c2v[BAL_NM_MAX] = {{0, 0}};
    bal_couple_t v2c[BAL_NM_MAX];
    uint8_t hard;

    couples_from_words(nm, intrinsic_llr, intrinsic_sym, intrinsic);
    couples_from_words(nm, c2v_llr, c2v_sym, c2v);
    bal_vnp(nm, intrinsic, no_message ? NULL : c2v, offset & 63, known_zero, v2c, &hard);
    couples_to_words(nm, v2c, v2c_llr, v2c_sym);
    *decision = hard;
}

/* bit_llr holds six signed values, bit i of the symbol first */
void bal_dpi_symbol_llr(int nm, const int *bit_llr, int *llr, int *sym)
{
    int8_t bits[6];
    bal_couple_t intrinsic[BAL_NM_MAX] = {{0, 0}};

    for (int i = 0; i < 6; i++)
        bits[i] = (int8_t)(((bit_llr[i] & 63) ^ 32) - 32);
    bal_symbol_llr(nm, bits, intrinsic);
    couples_to_words(nm, intrinsic, llr, sym);
}

int bal_dpi_code_words(void)
{
    return 7 + 2 * BAL_INFO_COLS_MAX + 2 * BAL_DC_MAX;
}

int bal_dpi_frame_bytes(const int *code_words)
{
    bal_code_t code;

    code_from_words(code_words, &code);
    return bal_frame_bytes(&code);
}

int bal_dpi_user_bytes(const int *code_words)
{
    bal_code_t code;

    code_from_words(code_words, &code);
    return bal_user_bytes(&code);
}

int bal_dpi_code_singular(const int *code_words)
{
    bal_code_t code;

    code_from_words(code_words, &code);
    return bal_code_singular(&code);
}

/* Byte arrays are passed one byte per int */
int bal_dpi_encode(const int *code_words, const int *user, int *frame)
{
    bal_code_t code;
    uint8_t user_bytes[BAL_N_MAX];
    uint8_t frame_bytes[BAL_N_MAX];
    int status;

    code_from_words(code_words, &code);
    for (int j = 0; j < bal_user_bytes(&code); j++)
        user_bytes[j] = (uint8_t)user[j];
    status = bal_encode(&code, user_bytes, frame_bytes);
    if (status == 0)
        for (int j = 0; j < bal_frame_bytes(&code); j++)
            frame[j] = frame_bytes[j];
    return status;
}

int bal_dpi_syndrome_weight(const int *code_words, const int *frame)
{
    bal_code_t code;
    uint8_t frame_bytes[BAL_N_MAX];

    code_from_words(code_words, &code);
    for (int j = 0; j < bal_frame_bytes(&code); j++)
        frame_bytes[j] = (uint8_t)frame[j];
    return bal_syndrome_weight(&code, frame_bytes);
}

/* frames holds read r at offset r * BAL_N_MAX, and result receives the
   status, iterations, corrected symbols, 0-to-1 and 1-to-0 counts */
void bal_dpi_decode(int nm, const int *code_words, int reads, const int *frames, const int *llr_table, int *user_out,
                    int *result)
{
    static uint8_t frame_bytes[BAL_READS_MAX][BAL_N_MAX];
    const uint8_t *read_ptr[BAL_READS_MAX];
    uint8_t user_bytes[BAL_N_MAX];
    int8_t entries[8];
    bal_decode_result_t outcome;
    bal_code_t code;

    code_from_words(code_words, &code);
    for (int r = 0; r < reads && r < BAL_READS_MAX; r++) {
        for (int j = 0; j < bal_frame_bytes(&code); j++)
            frame_bytes[r][j] = (uint8_t)frames[r * BAL_N_MAX + j];
        read_ptr[r] = frame_bytes[r];
    }
    for (int e = 0; e < 8; e++)
        entries[e] = (int8_t)llr_table[e];
    bal_decode(nm, &code, reads, read_ptr, entries, user_bytes, &outcome);
    for (int j = 0; j < bal_user_bytes(&code); j++)
        user_out[j] = user_bytes[j];
    result[0] = outcome.status;
    result[1] = outcome.iterations;
    result[2] = outcome.corrected_symbols;
    result[3] = outcome.zero_to_one;
    result[4] = outcome.one_to_zero;
}
