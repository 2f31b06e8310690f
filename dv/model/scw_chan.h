/* ========================================================================== */
/* scw_chan.h                                                                 */
/* BPSK AWGN and burst channel with 6-bit LLRs                                */
/* ========================================================================== */

#ifndef SCW_CHAN_H
#define SCW_CHAN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Quantized LLR = round(SCW_LLR_SCALE * 2y / sigma^2) clipped to +-31, with
   sigma^2 = 1 / (2 R Eb/N0) for code rate R and unit BPSK amplitude. A line
   bit 0 is sent as +1. */
#ifndef SCW_LLR_SCALE
#define SCW_LLR_SCALE 2.0
#endif

typedef struct {
    uint64_t state[2];
} scw_rng_t;

void     scw_rng_seed(scw_rng_t *rng, uint64_t seed);
uint64_t scw_rng_next(scw_rng_t *rng);
double   scw_rng_uniform(scw_rng_t *rng);
double   scw_rng_gauss(scw_rng_t *rng);

/* Burst kinds */
#define SCW_BURST_NONE   0
#define SCW_BURST_ZERO   1
#define SCW_BURST_NOISE  2
#define SCW_BURST_GAP    3

typedef struct scw_chan scw_chan_t;

scw_chan_t *scw_chan_new(int z, double rate, double ebn0_db, uint64_t seed);
void        scw_chan_free(scw_chan_t *ch);
void        scw_chan_set_ebn0(scw_chan_t *ch, double ebn0_db);

/* Next words words of the given kind, heavy noise at ebn0_db */
void        scw_chan_burst(scw_chan_t *ch, int kind, int words, double ebn0_db);

/* When set, every LLR of -31 is sent as -32 */
void        scw_chan_use_minus32(scw_chan_t *ch, int enable);

/* One word of 4z line bits (one per byte) through the channel. llr gets 4z
   quantized LLRs, real_llr (may be NULL) the unquantized scaled LLRs.
   Returns rx_valid. */
int         scw_chan_word(scw_chan_t *ch, const unsigned char *bits, int *llr, double *real_llr);

/* Same for any number of bits, no bursts */
void        scw_chan_bits(scw_chan_t *ch, const unsigned char *bits, int count, int *llr, double *real_llr);

double      scw_chan_sigma2(double rate, double ebn0_db);
int         scw_chan_quantize(double real_llr);

#ifdef __cplusplus
}
#endif

#endif
