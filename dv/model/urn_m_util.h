/* ============================================================================
 * urn_m_util.h
 * Fixed-point helpers of the reference model
 * ============================================================================
 */

#ifndef URN_M_UTIL_H
#define URN_M_UTIL_H

#include <stdint.h>

/* two's complement wrap to w bits, signed result */
static inline int64_t urn_wrap(int64_t x, int w)
{
    uint64_t mask = (w >= 64) ? ~0ULL : ((1ULL << w) - 1ULL);
    uint64_t u = (uint64_t)x & mask;
    if (w < 64 && (u >> (w - 1)) & 1ULL)
        u |= ~mask;
    return (int64_t)u;
}

/* wrap to w bits, unsigned result */
static inline uint64_t urn_wrapu(int64_t x, int w)
{
    uint64_t mask = (w >= 64) ? ~0ULL : ((1ULL << w) - 1ULL);
    return (uint64_t)x & mask;
}

/* saturate to the signed range of w bits */
static inline int64_t urn_sat(int64_t x, int w)
{
    int64_t hi = ((int64_t)1 << (w - 1)) - 1;
    int64_t lo = -((int64_t)1 << (w - 1));
    return x > hi ? hi : (x < lo ? lo : x);
}

/* saturate to [lo, hi] */
static inline int64_t urn_clamp(int64_t x, int64_t lo, int64_t hi)
{
    return x > hi ? hi : (x < lo ? lo : x);
}

/* arithmetic right shift, floor */
static inline int64_t urn_asr(int64_t x, int s)
{
    if (s <= 0)
        return x * ((int64_t)1 << (-s));
    /* right shift of a negative value is arithmetic with gcc, kept explicit */
    return x >= 0 ? (x >> s) : -(((-x) - 1) >> s) - 1;
}

/* right shift with rounding to nearest, half up */
static inline int64_t urn_round_half_up(int64_t x, int s)
{
    if (s <= 0)
        return urn_asr(x, s);
    return urn_asr(x + ((int64_t)1 << (s - 1)), s);
}

/* right shift with rounding to nearest, half away from zero */
static inline int64_t urn_round_half_away(int64_t x, int s)
{
    if (s <= 0)
        return urn_asr(x, s);
    if (x >= 0)
        return urn_asr(x + ((int64_t)1 << (s - 1)), s);
    return -urn_asr(-x + ((int64_t)1 << (s - 1)), s);
}

/* right shift with rounding to nearest, half to even */
static inline int64_t urn_round_half_even(int64_t x, int s)
{
    int64_t q, r, half;
    if (s <= 0)
        return urn_asr(x, s);
    q = urn_asr(x, s);
    r = x - q * ((int64_t)1 << s);
    half = (int64_t)1 << (s - 1);
    if (r > half || (r == half && (q & 1)))
        q++;
    return q;
}

/* field of a word */
static inline uint32_t urn_bits(uint64_t x, int lsb, int w)
{
    return (uint32_t)((x >> lsb) & ((1ULL << w) - 1ULL));
}

/* sign-extended field of a word */
static inline int32_t urn_sbits(uint64_t x, int lsb, int w)
{
    return (int32_t)urn_wrap((int64_t)urn_bits(x, lsb, w), w);
}

#endif
