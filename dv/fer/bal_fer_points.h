/* Channel points and code of the frame error rate runs */

#ifndef BAL_FER_POINTS_H
#define BAL_FER_POINTS_H

#include <string.h>

#include "bal_channel.h"
#include "bal_model.h"

#define BAL_FER_POINTS 3

/* Fixed-point LLR scale and variable node offset */
#define BAL_FER_LLR_SCALE 4.0
#define BAL_FER_VNP_OFFSET 4
#define BAL_FER_ITER_LIMIT 12

/* Cell voltage spreads of the hard-read channel, one per point */
static const double bal_fer_sigma[BAL_FER_POINTS] = {0.355, 0.365, 0.375};

/* Build the nominal code with seeded shifts and coefficients */
static inline void bal_fer_code(bal_code_t *code, uint64_t *state)
{
    memset(code, 0, sizeof(*code));
    code->valid = 1;
    code->z = 64;
    code->dc = 24;
    code->shortening = 0;
    code->iter_limit = BAL_FER_ITER_LIMIT;
    code->vnp_offset = BAL_FER_VNP_OFFSET;
    code->hard_table = 0;
    do {
        for (int r = 0; r < 2; r++) {
            for (int b = 0; b < code->dc - 2; b++) code->shift[r][b] = (int)(bal_rand_next(state) % 64);
            for (int b = 0; b < code->dc; b++) code->coef[r][b] = 1 + (int)(bal_rand_next(state) % 63);
        }
    } while (bal_code_singular(code));
}

/* Channel of one point, with hard reads at the centre threshold */
static inline bal_channel_t bal_fer_channel(int point)
{
    bal_channel_t channel = {bal_fer_sigma[point], bal_fer_sigma[point], 1, {0.0}};

    return channel;
}

/* Draw one frame of a point: random user data, its codeword and one hard read.
   The subsystem testbench draws its frame error rate frames with this too, so
   that its frames are the first ones of each point of make fer. */
static inline int bal_fer_frame(const bal_code_t *code, const bal_channel_t *channel, uint64_t *state, uint8_t *user,
                                uint8_t *frame, uint8_t *read)
{
    int user_bytes = bal_user_bytes(code);
    int user_bits = 6 * (bal_code_k(code) - code->shortening);
    uint8_t *reads[1] = {read};

    for (int i = 0; i < user_bytes; i++) user[i] = (uint8_t)bal_rand_next(state);
    if (user_bits % 8) user[user_bytes - 1] &= (uint8_t)((1u << (user_bits % 8)) - 1u);
    if (bal_encode(code, user, frame)) return -1;
    bal_channel_read(channel, frame, 6 * bal_code_stored(code), reads, state);
    return 0;
}

#endif
