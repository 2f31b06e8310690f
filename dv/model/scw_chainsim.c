/* ========================================================================== */
/* scw_chainsim.c                                                             */
/* Coded chains through the channel and both decoders                         */
/* ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "scw_chainsim.h"
#include "scw_chan.h"
#include "scw_win.h"

#define FLOAT_KNOWN_ZERO 1.0e4

typedef struct {
    long long      chain;
    int            index;
    int            valid;
    unsigned char *bits;
} sent_t;

static void tally(const scw_chainsim_cfg_t *cfg, const scw_exit_t *out, const sent_t *sent,
                  scw_chainsim_result_t *res)
{
    int k = SCW_COLS - cfg->prof->rows;
    int z = cfg->z;
    int errors = 0;

    if (out->desc.valid && !out->desc.skip) {
        res->row_blocks++;
        res->reads += out->reads;
        res->updates += out->updates;
    }
    if (!out->tag.valid || !sent->valid || out->tag.term) return;
    for (int b = 0; b < k * z; b++) errors += out->hard[b] != sent->bits[b];
    res->bits += k * z;
    res->errors += errors;
    res->failed_positions += errors > 0;
    if (sent->index < SCW_CHAINSIM_MAX_LEN) {
        res->bits_at[sent->index] += k * z;
        res->errors_at[sent->index] += errors;
    }
}

void scw_chainsim_run(const scw_chainsim_cfg_t *cfg, scw_chainsim_result_t *fixed,
                      scw_chainsim_result_t *floating)
{
    const scw_prof_t *p = cfg->prof;
    int z = cfg->z;
    int k = SCW_COLS - p->rows;
    int size = SCW_COLS * z;
    int memory = p->memory == 3 ? 3 : 2;
    int ring = 3 * cfg->n_proc + 9;
    long long total = (long long)cfg->chain_len * cfg->chains;
    long long flush = 3 * cfg->n_proc + 5;
    scw_win_t *win_fixed = fixed ? scw_win_new(z, cfg->n_proc, 0) : NULL;
    scw_win_t *win_float = floating ? scw_win_new(z, cfg->n_proc, 1) : NULL;
    scw_chan_t *chan = scw_chan_new(z, (double)k / SCW_COLS, cfg->ebn0_db, cfg->seed);
    scw_rng_t rng;
    sent_t *sent = (sent_t *)calloc((size_t)ring, sizeof(sent_t));
    unsigned char *prev[3];
    int *llr = (int *)malloc(sizeof(int) * size);
    double *real = (double *)malloc(sizeof(double) * size);

    scw_rng_seed(&rng, cfg->seed ^ 0x5A5A5A5A12345678ull);
    if (fixed) memset(fixed, 0, sizeof(*fixed));
    if (floating) memset(floating, 0, sizeof(*floating));
    if (win_fixed) scw_win_set_prof(win_fixed, 0, p);
    if (win_float) scw_win_set_prof(win_float, 0, p);
    if (win_fixed && cfg->stop_run) scw_win_set_stop_run(win_fixed, cfg->stop_run);
    if (win_float && cfg->stop_run) scw_win_set_stop_run(win_float, cfg->stop_run);
    for (int i = 0; i < ring; i++) sent[i].bits = (unsigned char *)calloc((size_t)size, 1);
    for (int m = 0; m < 3; m++) prev[m] = (unsigned char *)calloc((size_t)size, 1);

    for (long long t = 0; t < total + flush; t++) {
        sent_t *now = &sent[t % ring];
        scw_tag_t tag;
        scw_desc_t desc;
        scw_exit_t out;

        memset(&tag, 0, sizeof(tag));
        memset(&desc, 0, sizeof(desc));
        now->valid = t < total;
        if (now->valid) {
            int index = (int)(t % cfg->chain_len);
            int term = index >= cfg->chain_len - memory;

            /* Encoder */
            now->chain = t / cfg->chain_len;
            now->index = index;
            memset(now->bits, 0, (size_t)size);
            if (!term)
                for (int b = 0; b < k * z; b++) now->bits[b] = (unsigned char)(scw_rng_next(&rng) >> 63);
            if (index == 0)
                for (int m = 0; m < 3; m++) memset(prev[m], 0, (size_t)size);
            scw_ref_encode(p, z, index > 3 ? 3 : index, (const unsigned char *const *)prev, now->bits);
            {
                unsigned char *oldest = prev[2];
                prev[2] = prev[1];
                prev[1] = prev[0];
                prev[0] = oldest;
                memcpy(prev[0], now->bits, (size_t)size);
            }

            /* Channel and entry values */
            scw_chan_bits(chan, now->bits, size, llr, real);
            if (term)
                for (int b = 0; b < k * z; b++) {
                    llr[b] = SCW_POST_MAX;
                    real[b] = FLOAT_KNOWN_ZERO;
                }
            tag.valid = 1;
            tag.term = term;
            desc.valid = 1;
            desc.mask_b1 = index == 0;
            desc.mask_b2 = index <= 1;
            desc.mask_b3 = index <= 2;
            desc.iters = cfg->iters;
            desc.offset = cfg->offset;
        }

        desc.early_stop = desc.valid && cfg->early_stop;
        if (win_fixed && scw_win_step(win_fixed, &tag, &desc, llr, NULL, llr, &out))
            tally(cfg, &out, &sent[out.number % ring], fixed);
        desc.early_stop = desc.valid && cfg->early_stop_float;
        if (win_float && scw_win_step(win_float, &tag, &desc, NULL, real, llr, &out))
            tally(cfg, &out, &sent[out.number % ring], floating);
    }

    for (int i = 0; i < ring; i++) free(sent[i].bits);
    free(sent);
    for (int m = 0; m < 3; m++) free(prev[m]);
    free(llr);
    free(real);
    scw_chan_free(chan);
    scw_win_free(win_fixed);
    scw_win_free(win_float);
}
