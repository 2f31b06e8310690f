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

int scw_dpi_prof_memory(int id);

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

/* Profile as the syndrome checker uses it, copied through the DPI calls */
#define TB_MATS 4

typedef struct {
    int rows;
    int memory;
    int nz[TB_MATS][SCW_ROWS_MAX][SCW_COLS];
    int shift[TB_MATS][SCW_ROWS_MAX][SCW_COLS];
} tb_prof_t;

static void prof_from_table(int id, tb_prof_t *p)
{
    memset(p, 0, sizeof(*p));
    p->rows = scw_dpi_prof_rows(id);
    p->memory = scw_dpi_prof_memory(id);
    for (int m = 0; m < TB_MATS; m++)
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
    tb_prof_t      prof[2];
    int            have[2];
    unsigned char *prbs;
    unsigned char *line;
    unsigned char *pos[TB_MATS];
    int            word;
    int            new_chain;
    long long      chain_pos;
    long long      frames;
    long long      positions;
    long long      fails;
    long long      bad_positions;
    long long      aw_errors;
    long long      chains;
    long long      term_bits;
} synd_t;

static synd_t synd;

void tb_synd_init(int z)
{
    int frame_bits = SCW_WORDS_PER_FRAME * 4 * z;

    free(synd.prbs);
    free(synd.line);
    for (int m = 0; m < TB_MATS; m++)
        free(synd.pos[m]);
    memset(&synd, 0, sizeof(synd));
    synd.z = z;
    synd.prbs = (unsigned char *)malloc((size_t)frame_bits);
    synd.line = (unsigned char *)calloc((size_t)frame_bits, 1);
    for (int m = 0; m < TB_MATS; m++)
        synd.pos[m] = (unsigned char *)calloc((size_t)SCW_COLS * z, 1);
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

/* Failing checks of row block t, pos[m] holding position t-m. Check i of
   row j reads bit (i + shift) mod z of every column with an entry in Bm,
   for m up to the memory and no further back than the chain start. */
static int synd_row_block(const tb_prof_t *p, int z, long long chain_pos)
{
    int fails = 0;

    for (int j = 0; j < p->rows; j++)
        for (int i = 0; i < z; i++) {
            int parity = 0;
            for (int m = 0; m <= p->memory && m < TB_MATS && m <= chain_pos; m++)
                for (int c = 0; c < SCW_COLS; c++)
                    if (p->nz[m][j][c])
                        parity ^= synd.pos[m][c * z + (i + p->shift[m][j][c]) % z];
            fails += parity;
        }
    return fails;
}

static void synd_frame(void)
{
    int z = synd.z;
    int wbits = 4 * z;
    int slot, last;
    unsigned long long aw = scw_ref_align_word();
    const tb_prof_t *p;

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
        for (int m = 0; m < TB_MATS; m++)
            memset(synd.pos[m], 0, (size_t)SCW_COLS * z);
    }
    synd.new_chain = last;

    /* Row block of every position */
    for (int pos = 0; pos < SCW_POS_PER_FRAME; pos++) {
        int fails;
        unsigned char *oldest = synd.pos[TB_MATS - 1];

        for (int m = TB_MATS - 1; m > 0; m--)
            synd.pos[m] = synd.pos[m - 1];
        synd.pos[0] = oldest;
        for (int c = 0; c < SCW_COLS; c++)
            for (int b = 0; b < z; b++) {
                int n = (6 * pos + c / 4) * wbits + (c % 4) * z + b;
                synd.pos[0][c * z + b] = synd.line[n];
            }

        /* Termination positions of a last frame carry zero information */
        if (last && pos >= SCW_POS_PER_FRAME - p->memory) {
            for (int c = 0; c < SCW_COLS - p->rows; c++)
                for (int b = 0; b < z; b++)
                    if (synd.pos[0][c * z + b]) {
                        synd.term_bits++;
                        if (synd.term_bits <= 8)
                            fprintf(stderr, "synd: frame %lld termination position %d has a one "
                                    "in column %d\n", synd.frames, pos, c);
                    }
        }

        fails = synd_row_block(p, z, synd.chain_pos);
        if (fails) {
            synd.bad_positions++;
            if (synd.bad_positions <= 8)
                fprintf(stderr, "synd: frame %lld position %d fails %d checks\n",
                        synd.frames, pos, fails);
        }
        synd.fails += fails;
        synd.positions++;
        synd.chain_pos++;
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
   4 AW errors, 5 chains, 6 ones in termination information bits */
long long tb_synd_count(int which)
{
    switch (which) {
    case 0: return synd.frames;
    case 1: return synd.positions;
    case 2: return synd.fails;
    case 3: return synd.bad_positions;
    case 4: return synd.aw_errors;
    case 5: return synd.chains;
    case 6: return synd.term_bits;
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

/* Block slots of a chain's last frame: a slot is usable when it ends at or
   before the CRC, which fills the last 32 information bits of position
   11 - memory */
int tb_last_slots(int rows, int memory, int z)
{
    int k = SCW_COLS - rows;
    int usable = ((SCW_POS_PER_FRAME - memory) * k * z - 32 - SCW_OH_BITS) / SCW_BLOCK_BITS;
    int slots = tb_frame_slots(rows, z);

    return usable < slots ? usable : slots;
}

#ifdef __cplusplus
}
#endif
