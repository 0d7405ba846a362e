/* NAND read channel model */

#ifndef BAL_CHANNEL_H
#define BAL_CHANNEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Cell voltages, a 1 bit erased at -1 and a 0 bit programmed at +1 - drift, each with its own spread */
typedef struct {
    double sigma_erased;
    double sigma_programmed;
    int reads;
    double thresholds[7];
    double drift;
} bal_channel_t;

/* Deterministic generator shared by the bench and the FER run */
uint64_t bal_rand_next(uint64_t *state);
double bal_rand_gauss(uint64_t *state);

/* Read a packed frame of nbits through the channel, read r into frames[r] */
void bal_channel_read(const bal_channel_t *channel, const uint8_t *frame, int nbits, uint8_t **frames,
                      uint64_t *state);

/* Draw the cell voltages of one page once, so that every later read sees the same cells */
void bal_channel_draw(const bal_channel_t *channel, const uint8_t *frame, int nbits, double *voltage,
                      uint64_t *state);

/* Sense a drawn page at one threshold, where a cell below it reads 1 */
void bal_channel_sense(const double *voltage, int nbits, double threshold, uint8_t *frame);

/* Exact LLR of each region index (count of reads returning 1) */
void bal_channel_region_llr(const bal_channel_t *channel, double llr[8]);

/* Region LLRs scaled, rounded and clipped to signed 6 bits */
void bal_channel_table(const bal_channel_t *channel, double scale, int8_t table[8]);

#ifdef __cplusplus
}
#endif

#endif
