/* Code geometry and packing */

#include "bal_model.h"

int bal_code_n(const bal_code_t *code)
{
    return code->dc * code->z;
}

int bal_code_k(const bal_code_t *code)
{
    return (code->dc - 2) * code->z;
}

int bal_code_stored(const bal_code_t *code)
{
    return bal_code_n(code) - code->shortening;
}

int bal_frame_bytes(const bal_code_t *code)
{
    return (6 * bal_code_stored(code) + 7) / 8;
}

int bal_user_bytes(const bal_code_t *code)
{
    return (6 * (bal_code_k(code) - code->shortening) + 7) / 8;
}

int bal_code_shift(const bal_code_t *code, int r, int b)
{
    if (b < code->dc - 2)
        return code->shift[r][b] % code->z;
    if (b == code->dc - 1 && r == 0)
        return code->z - 1;
    return 0;
}

int bal_code_symbol(const bal_code_t *code, int r, int k, int b)
{
    return b * code->z + (k + bal_code_shift(code, r, b)) % code->z;
}

int bal_stored_index(const bal_code_t *code, int m)
{
    int first_shortened = bal_code_k(code) - code->shortening;

    return m < first_shortened ? m : m + code->shortening;
}

uint8_t bal_code_rho(const bal_code_t *code)
{
    int a = code->dc - 2;
    int b = code->dc - 1;
    uint8_t top = bal_gf_mul((uint8_t)code->coef[1][a], (uint8_t)code->coef[0][b]);
    uint8_t bottom = bal_gf_mul((uint8_t)code->coef[0][a], (uint8_t)code->coef[1][b]);

    return bal_gf_div(top, bottom);
}

/* A zero staircase coefficient leaves the chain unsolvable, so it counts as singular */
int bal_code_singular(const bal_code_t *code)
{
    int a = code->dc - 2;
    int b = code->dc - 1;

    if (code->coef[0][a] == 0 || code->coef[1][a] == 0 || code->coef[0][b] == 0 || code->coef[1][b] == 0)
        return 1;
    return bal_gf_pow(bal_code_rho(code), code->z) == 1;
}

int bal_code_valid(const bal_code_t *code)
{
    if (code->dc < 12 || code->dc > BAL_DC_MAX)
        return 0;
    if (code->z < 16 || code->z > 128 || code->z % 16 != 0)
        return 0;
    if (bal_code_n(code) > BAL_N_MAX)
        return 0;
    if (code->shortening < 0 || code->shortening > bal_code_k(code))
        return 0;
    for (int r = 0; r < 2; r++) {
        for (int b = 0; b < code->dc; b++) {
            if (code->coef[r][b] < 1 || code->coef[r][b] > 63)
                return 0;
            if (b < code->dc - 2 && (code->shift[r][b] < 0 || code->shift[r][b] >= code->z))
                return 0;
        }
    }
    return 1;
}

void bal_pack_symbols(const uint8_t *sym, int count, uint8_t *bytes)
{
    int total = (6 * count + 7) / 8;

    for (int j = 0; j < total; j++)
        bytes[j] = 0;
    for (int m = 0; m < count; m++)
        for (int i = 0; i < 6; i++)
            if ((sym[m] >> i) & 1) {
                int bit = 6 * m + i;
                bytes[bit / 8] |= (uint8_t)(1u << (bit % 8));
            }
}

void bal_unpack_symbols(const uint8_t *bytes, int count, uint8_t *sym)
{
    for (int m = 0; m < count; m++) {
        uint8_t value = 0;
        for (int i = 0; i < 6; i++) {
            int bit = 6 * m + i;
            value |= (uint8_t)(((bytes[bit / 8] >> (bit % 8)) & 1) << i);
        }
        sym[m] = value;
    }
}

int bal_syndrome_weight(const bal_code_t *code, const uint8_t *frame)
{
    uint8_t stored[BAL_N_MAX];
    uint8_t word[BAL_N_MAX] = {0};
    int weight = 0;

    /* Place stored symbols, shortened ones stay zero */
    bal_unpack_symbols(frame, bal_code_stored(code), stored);
    for (int m = 0; m < bal_code_stored(code); m++)
        word[bal_stored_index(code, m)] = stored[m];

    for (int r = 0; r < 2; r++) {
        for (int k = 0; k < code->z; k++) {
            uint8_t sum = 0;
            for (int b = 0; b < code->dc; b++)
                sum ^= bal_gf_mul((uint8_t)code->coef[r][b], word[bal_code_symbol(code, r, k, b)]);
            weight += sum != 0;
        }
    }
    return weight;
}
