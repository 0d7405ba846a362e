/* GF(64) arithmetic */

#include "bal_model.h"

uint8_t bal_gf_mul(uint8_t a, uint8_t b)
{
    unsigned product = 0;

    /* Multiply without carries */
    for (int i = 0; i < 6; i++)
        if ((b >> i) & 1)
            product ^= (unsigned)(a & 63) << i;

    /* Reduce by x^6 + x + 1 */
    for (int i = 10; i >= 6; i--)
        if ((product >> i) & 1)
            product ^= 0x43u << (i - 6);
    return (uint8_t)(product & 63);
}

uint8_t bal_gf_pow(uint8_t a, int e)
{
    uint8_t result = 1;
    uint8_t base = a & 63;

    e %= 63;
    if (e < 0)
        e += 63;
    while (e > 0) {
        if (e & 1)
            result = bal_gf_mul(result, base);
        base = bal_gf_mul(base, base);
        e >>= 1;
    }
    return result;
}

/* Zero maps to zero, as in the shared package */
uint8_t bal_gf_inv(uint8_t a)
{
    if ((a & 63) == 0)
        return 0;
    return bal_gf_pow(a, 62);
}

uint8_t bal_gf_div(uint8_t a, uint8_t b)
{
    return bal_gf_mul(a, bal_gf_inv(b));
}
