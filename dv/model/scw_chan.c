/* ========================================================================== */
/* scw_chan.c                                                                 */
/* BPSK AWGN and burst channel with 6-bit LLRs                                */
/* ========================================================================== */

#include <math.h>
#include <stdlib.h>

#include "scw_chan.h"

/* -------------------------------------------------------------------------- */
/* Random numbers                                                             */
/* -------------------------------------------------------------------------- */

static uint64_t splitmix(uint64_t *x)
{
    uint64_t z = (*x += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

void scw_rng_seed(scw_rng_t *rng, uint64_t seed)
{
    rng->state[0] = splitmix(&seed);
    rng->state[1] = splitmix(&seed);
}

uint64_t scw_rng_next(scw_rng_t *rng)
{
    uint64_t s0 = rng->state[0];
    uint64_t s1 = rng->state[1];
    uint64_t result = s0 + s1;

    s1 ^= s0;
    rng->state[0] = ((s0 << 24) | (s0 >> 40)) ^ s1 ^ (s1 << 16);
    rng->state[1] = (s1 << 37) | (s1 >> 27);
    return result;
}

double scw_rng_uniform(scw_rng_t *rng)
{
    return (double)(scw_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

double scw_rng_gauss(scw_rng_t *rng)
{
    double u1, u2;

    do u1 = scw_rng_uniform(rng); while (u1 <= 0.0);
    u2 = scw_rng_uniform(rng);
    return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* -------------------------------------------------------------------------- */
/* Channel                                                                    */
/* -------------------------------------------------------------------------- */

struct scw_chan {
    int       z;
    double    rate;
    double    sigma2;
    scw_rng_t rng;
    int       burst_kind;
    int       burst_left;
    double    burst_sigma2;
    int       minus32;
};

double scw_chan_sigma2(double rate, double ebn0_db)
{
    return 1.0 / (2.0 * rate * pow(10.0, ebn0_db / 10.0));
}

int scw_chan_quantize(double real_llr)
{
    double v = floor(real_llr + 0.5);

    if (v > 31.0) return 31;
    if (v < -31.0) return -31;
    return (int)v;
}

scw_chan_t *scw_chan_new(int z, double rate, double ebn0_db, uint64_t seed)
{
    scw_chan_t *ch = (scw_chan_t *)calloc(1, sizeof(*ch));

    ch->z = z;
    ch->rate = rate;
    ch->sigma2 = scw_chan_sigma2(rate, ebn0_db);
    scw_rng_seed(&ch->rng, seed);
    return ch;
}

void scw_chan_free(scw_chan_t *ch)
{
    free(ch);
}

void scw_chan_set_ebn0(scw_chan_t *ch, double ebn0_db)
{
    ch->sigma2 = scw_chan_sigma2(ch->rate, ebn0_db);
}

void scw_chan_burst(scw_chan_t *ch, int kind, int words, double ebn0_db)
{
    ch->burst_kind = kind;
    ch->burst_left = words;
    ch->burst_sigma2 = scw_chan_sigma2(ch->rate, ebn0_db);
}

void scw_chan_use_minus32(scw_chan_t *ch, int enable)
{
    ch->minus32 = enable;
}

static void noisy(scw_chan_t *ch, double sigma2, const unsigned char *bits, int count,
                  int *llr, double *real_llr)
{
    double sigma = sqrt(sigma2);

    for (int i = 0; i < count; i++) {
        double y = (bits[i] ? -1.0 : 1.0) + sigma * scw_rng_gauss(&ch->rng);
        double value = SCW_LLR_SCALE * 2.0 * y / sigma2;
        int q = scw_chan_quantize(value);
        if (ch->minus32 && q == -31) q = -32;
        if (llr) llr[i] = q;
        if (real_llr) real_llr[i] = value;
    }
}

void scw_chan_bits(scw_chan_t *ch, const unsigned char *bits, int count, int *llr, double *real_llr)
{
    noisy(ch, ch->sigma2, bits, count, llr, real_llr);
}

int scw_chan_word(scw_chan_t *ch, const unsigned char *bits, int *llr, double *real_llr)
{
    int count = 4 * ch->z;
    int kind = ch->burst_left > 0 ? ch->burst_kind : SCW_BURST_NONE;

    if (ch->burst_left > 0) ch->burst_left--;
    switch (kind) {
    case SCW_BURST_ZERO:
    case SCW_BURST_GAP:
        for (int i = 0; i < count; i++) {
            if (llr) llr[i] = 0;
            if (real_llr) real_llr[i] = 0.0;
        }
        return kind != SCW_BURST_GAP;
    case SCW_BURST_NOISE:
        noisy(ch, ch->burst_sigma2, bits, count, llr, real_llr);
        return 1;
    default:
        noisy(ch, ch->sigma2, bits, count, llr, real_llr);
        return 1;
    }
}
