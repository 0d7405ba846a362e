/* NAND read channel model */

#include "bal_channel.h"

#include <math.h>
#include <string.h>

uint64_t bal_rand_next(uint64_t *state)
{
    /* Step splitmix64 */
    uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

double bal_rand_gauss(uint64_t *state)
{
    double u1 = ((double)(bal_rand_next(state) >> 11) + 0.5) / 9007199254740992.0;
    double u2 = ((double)(bal_rand_next(state) >> 11) + 0.5) / 9007199254740992.0;
    return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

void bal_channel_read(const bal_channel_t *channel, const uint8_t *frame, int nbits, uint8_t **frames,
                      uint64_t *state)
{
    int bytes = (nbits + 7) / 8;
    for (int r = 0; r < channel->reads; r++) memset(frames[r], 0, (size_t)bytes);

    /* Draw each cell once and compare it with every threshold */
    for (int bit = 0; bit < nbits; bit++) {
        int value = (frame[bit / 8] >> (bit % 8)) & 1;
        double voltage = value ? -1.0 + channel->sigma_erased * bal_rand_gauss(state)
                               : 1.0 - channel->drift + channel->sigma_programmed * bal_rand_gauss(state);
        for (int r = 0; r < channel->reads; r++) {
            if (voltage < channel->thresholds[r]) frames[r][bit / 8] |= (uint8_t)(1u << (bit % 8));
        }
    }
}

void bal_channel_draw(const bal_channel_t *channel, const uint8_t *frame, int nbits, double *voltage,
                      uint64_t *state)
{
    for (int bit = 0; bit < nbits; bit++) {
        int value = (frame[bit / 8] >> (bit % 8)) & 1;
        voltage[bit] = value ? -1.0 + channel->sigma_erased * bal_rand_gauss(state)
                             : 1.0 - channel->drift + channel->sigma_programmed * bal_rand_gauss(state);
    }
}

void bal_channel_sense(const double *voltage, int nbits, double threshold, uint8_t *frame)
{
    memset(frame, 0, (size_t)((nbits + 7) / 8));
    for (int bit = 0; bit < nbits; bit++) {
        if (voltage[bit] < threshold) frame[bit / 8] |= (uint8_t)(1u << (bit % 8));
    }
}

static double normal_cdf(double x) { return 0.5 * erfc(-x / sqrt(2.0)); }

void bal_channel_region_llr(const bal_channel_t *channel, double llr[8])
{
    double sorted[7];
    int reads = channel->reads;
    memcpy(sorted, channel->thresholds, sizeof(double) * (size_t)reads);
    for (int i = 0; i < reads; i++) {
        for (int j = i + 1; j < reads; j++) {
            if (sorted[j] < sorted[i]) {
                double swap = sorted[i];
                sorted[i] = sorted[j];
                sorted[j] = swap;
            }
        }
    }

    /* Region k holds voltages between the (reads-k)th and (reads-k+1)th thresholds */
    for (int region = 0; region < 8; region++) {
        if (region > reads) {
            llr[region] = 0.0;
            continue;
        }
        double low = (region == reads) ? -INFINITY : sorted[reads - region - 1];
        double high = (region == 0) ? INFINITY : sorted[reads - region];
        double programmed = 1.0 - channel->drift;
        double p0 = normal_cdf((high - programmed) / channel->sigma_programmed) -
                    normal_cdf((low - programmed) / channel->sigma_programmed);
        double p1 = normal_cdf((high + 1.0) / channel->sigma_erased) -
                    normal_cdf((low + 1.0) / channel->sigma_erased);
        if (p0 < 1e-300) p0 = 1e-300;
        if (p1 < 1e-300) p1 = 1e-300;
        llr[region] = log(p0 / p1);
    }
}

void bal_channel_table(const bal_channel_t *channel, double scale, int8_t table[8])
{
    double llr[8];
    bal_channel_region_llr(channel, llr);
    for (int region = 0; region < 8; region++) {
        double value = nearbyint(llr[region] * scale);
        if (value > 31.0) value = 31.0;
        if (value < -32.0) value = -32.0;
        table[region] = (int8_t)value;
    }
}
