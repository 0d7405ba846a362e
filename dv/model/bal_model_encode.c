/* Systematic encoder */

#include "bal_model.h"

int bal_encode(const bal_code_t *code, const uint8_t *user, uint8_t *frame)
{
    uint8_t word[BAL_N_MAX] = {0};
    uint8_t stored[BAL_N_MAX];
    uint8_t sigma[2 * 128] = {0};
    uint8_t chain[2 * 128] = {0};
    uint8_t response[2 * 128] = {0};
    int z = code->z;
    int dc = code->dc;
    int user_symbols = bal_code_k(code) - code->shortening;
    int a = dc - 2;
    int b = dc - 1;

    if (code->z < 1 || code->z > 128 || bal_code_singular(code))
        return -1;

    /* Copy the information, shortened symbols stay zero */
    bal_unpack_symbols(user, user_symbols, word);

    /* Sum each check over the information columns */
    for (int k = 0; k < z; k++) {
        for (int r = 0; r < 2; r++) {
            uint8_t sum = 0;
            for (int column = 0; column < dc - 2; column++)
                sum ^= bal_gf_mul((uint8_t)code->coef[r][column], word[bal_code_symbol(code, r, k, column)]);
            sigma[2 * k + r] = sum;
        }
    }

    /* Solve the open chain and its response to p(-1) = 1 */
    uint8_t previous = 0;
    uint8_t previous_response = 1;
    for (int m = 0; m < 2 * z; m++) {
        int r = m & 1;
        uint8_t f = (uint8_t)(r == 0 ? code->coef[0][a] : code->coef[1][b]);
        uint8_t g = (uint8_t)(r == 0 ? code->coef[0][b] : code->coef[1][a]);
        chain[m] = bal_gf_div(sigma[m] ^ bal_gf_mul(g, previous), f);
        response[m] = bal_gf_div(bal_gf_mul(g, previous_response), f);
        previous = chain[m];
        previous_response = response[m];
    }

    /* Close the staircase */
    uint8_t lambda = bal_gf_div(chain[2 * z - 1], 1 ^ response[2 * z - 1]);
    for (int m = 0; m < 2 * z; m++) {
        uint8_t parity = chain[m] ^ bal_gf_mul(lambda, response[m]);
        int column = (m & 1) ? b : a;
        word[column * z + m / 2] = parity;
    }

    for (int m = 0; m < bal_code_stored(code); m++)
        stored[m] = word[bal_stored_index(code, m)];
    bal_pack_symbols(stored, bal_code_stored(code), frame);
    return 0;
}
