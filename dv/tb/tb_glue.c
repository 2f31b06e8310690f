/* ========================================================================== */
/* tb_glue.c                                                                  */
/* Testbench C helpers: profile words and syndrome checker                    */
/* ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "scw_dpi.h"
#include "scw_frame.h"
#include "scw_ref.h"

/* Verilator builds this file as C++, and the imports expect C names */
#ifdef __cplusplus
extern "C" {
#endif

/* -------------------------------------------------------------------------- */
/* Profile words for the slot windows                                         */
/* -------------------------------------------------------------------------- */

/* Entry word as written to a slot window, taken from model profile id */
int tb_prof_entry(int id, int m, int j, int c)
{
    int nz = 0, shift = 0;

    scw_dpi_prof_get(id, m, j, c, &nz, &shift);
    return (nz ? 1 << 16 : 0) | (shift & 0xFF);
}

static void prof_from_table(int id, scw_prof_t *p)
{
    memset(p, 0, sizeof(*p));
    p->rows = scw_dpi_prof_rows(id);
    for (int m = 0; m < SCW_MATS; m++)
        for (int j = 0; j < SCW_ROWS_MAX; j++)
            for (int c = 0; c < SCW_COLS; c++)
                scw_dpi_prof_get(id, m, j, c, &p->nz[m][j][c], &p->shift[m][j][c]);
}

long long tb_align_word(void)
{
    return (long long)scw_ref_align_word();
}

/* -------------------------------------------------------------------------- */
/* Syndrome checker on tx_data                                                */
/* -------------------------------------------------------------------------- */

/* Frames are cut from tx_data from the first valid word after a restart.
   The frame's own slot bit picks the profile, and a chain restarts after a
   frame with the last-frame flag. */
typedef struct {
    int            z;
    scw_prof_t     prof[2];
    int            have[2];
    unsigned char *prbs;
    unsigned char *line;
    unsigned char *pos;
    unsigned char *prev1;
    unsigned char *prev2;
    int            word;
    int            new_chain;
    long long      chain_pos;
    long long      frames;
    long long      positions;
    long long      fails;
    long long      bad_positions;
    long long      aw_errors;
    long long      chains;
} synd_t;

static synd_t synd;

void tb_synd_init(int z)
{
    int frame_bits = SCW_WORDS_PER_FRAME * 4 * z;

    free(synd.prbs);
    free(synd.line);
    free(synd.pos);
    free(synd.prev1);
    free(synd.prev2);
    memset(&synd, 0, sizeof(synd));
    synd.z = z;
    synd.prbs = (unsigned char *)malloc((size_t)frame_bits);
    synd.line = (unsigned char *)calloc((size_t)frame_bits, 1);
    synd.pos = (unsigned char *)calloc((size_t)SCW_COLS * z, 1);
    synd.prev1 = (unsigned char *)calloc((size_t)SCW_COLS * z, 1);
    synd.prev2 = (unsigned char *)calloc((size_t)SCW_COLS * z, 1);
    scw_frame_prbs(synd.prbs, frame_bits);
    synd.new_chain = 1;
}

void tb_synd_set_slot(int slot, int id)
{
    prof_from_table(id, &synd.prof[slot & 1]);
    synd.have[slot & 1] = 1;
}

/* TX path restarted: the next valid word is word 0 of a chain's first frame */
void tb_synd_restart(void)
{
    synd.word = 0;
    synd.new_chain = 1;
}

static void synd_frame(void)
{
    int z = synd.z;
    int wbits = 4 * z;
    int slot, last;
    unsigned long long aw = scw_ref_align_word();
    const scw_prof_t *p;

    /* Descramble, AW bits excepted */
    for (int n = SCW_AW_BITS; n < SCW_WORDS_PER_FRAME * wbits; n++)
        synd.line[n] ^= synd.prbs[n];

    slot = synd.line[SCW_OH_SLOT];
    last = synd.line[SCW_OH_LAST];
    for (int i = 0; i < SCW_AW_BITS; i++) {
        if (synd.line[i] != (((aw >> i) & 1u) ^ (unsigned)slot)) {
            synd.aw_errors++;
            break;
        }
    }
    if (!synd.have[slot]) {
        synd.fails++;
        synd.bad_positions += SCW_POS_PER_FRAME;
        fprintf(stderr, "synd: frame %lld under unloaded slot %d\n", synd.frames, slot);
        return;
    }
    p = &synd.prof[slot];

    if (synd.new_chain) {
        synd.chain_pos = 0;
        synd.chains++;
        memset(synd.prev1, 0, (size_t)SCW_COLS * z);
        memset(synd.prev2, 0, (size_t)SCW_COLS * z);
    }
    synd.new_chain = last;

    /* Row block of every position */
    for (int pos = 0; pos < SCW_POS_PER_FRAME; pos++) {
        int fails;
        for (int c = 0; c < SCW_COLS; c++)
            for (int b = 0; b < z; b++) {
                int n = (6 * pos + c / 4) * wbits + (c % 4) * z + b;
                synd.pos[c * z + b] = synd.line[n];
            }
        fails = scw_ref_syndrome(p, z, synd.chain_pos > 2 ? 2 : (int)synd.chain_pos,
                                 synd.prev1, synd.prev2, synd.pos);
        if (fails) {
            synd.bad_positions++;
            if (synd.bad_positions <= 8)
                fprintf(stderr, "synd: frame %lld position %d fails %d checks\n",
                        synd.frames, pos, fails);
        }
        synd.fails += fails;
        synd.positions++;
        synd.chain_pos++;
        memcpy(synd.prev2, synd.prev1, (size_t)SCW_COLS * z);
        memcpy(synd.prev1, synd.pos, (size_t)SCW_COLS * z);
    }
    synd.frames++;
}

/* One valid tx_data word */
void tb_synd_word(const svBitVecVal *data)
{
    int wbits = 4 * synd.z;
    unsigned char *dst = synd.line + (size_t)synd.word * wbits;

    for (int i = 0; i < wbits; i++) dst[i] = (unsigned char)((data[i / 32] >> (i % 32)) & 1u);
    synd.word++;
    if (synd.word == SCW_WORDS_PER_FRAME) {
        synd_frame();
        synd.word = 0;
    }
}

/* which: 0 frames, 1 positions, 2 failing checks, 3 failing positions,
   4 AW errors, 5 chains */
long long tb_synd_count(int which)
{
    switch (which) {
    case 0: return synd.frames;
    case 1: return synd.positions;
    case 2: return synd.fails;
    case 3: return synd.bad_positions;
    case 4: return synd.aw_errors;
    case 5: return synd.chains;
    default: return -1;
    }
}

/* -------------------------------------------------------------------------- */
/* Frame geometry                                                             */
/* -------------------------------------------------------------------------- */

int tb_frame_slots(int rows, int z)
{
    return scw_frame_slots(SCW_COLS - rows, z);
}

#ifdef __cplusplus
}
#endif
