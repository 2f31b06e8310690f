/* ========================================================================== */
/* tb_enc.c                                                                   */
/* Encoder testbench stimulus and checks against the model                   */
/* ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "scw_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

#define COLS        24
#define WORDS       6
#define POSITIONS   12
#define QUEUE       256
#define MAX_Z       160

typedef struct {
    unsigned char bits[4 * MAX_Z];
    int phase, pos, slot, chain_start, term;
} word_t;

static int z;
static scw_prof_t prof[2];
static scw_lane_t lanes[2][6][16];
static unsigned long long rng;

/* Stimulus */
static int slot;
static int frames_left;
static int pos_in_frame;
static int word_in_pos;
static long long chain_pos;
static int switch_every;
static unsigned char prev1[COLS * MAX_Z], prev2[COLS * MAX_Z], coded[COLS * MAX_Z];

/* Expected words in order */
static word_t queue[QUEUE];
static int head, tail;

/* Output side, for the syndrome check */
static unsigned char out_pos[COLS * MAX_Z];
static unsigned char out_prev1[COLS * MAX_Z], out_prev2[COLS * MAX_Z];
static long long out_chain_pos;
static int out_slot;

static int passed, failed, reported;

static unsigned long long next_random(void)
{
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
}

static void fail(const char *what, int pos, int phase)
{
    failed++;
    if (reported++ < 20)
        fprintf(stderr, "FAIL %s at position %d word %d\n", what, pos, phase);
}

/* -------------------------------------------------------------------------- */
/* Setup                                                                      */
/* -------------------------------------------------------------------------- */

void tb_enc_init(int zz, int seed, int every)
{
    z = zz;
    rng = 0x9E3779B97F4A7C15ULL ^ (unsigned long long)seed;
    switch_every = every;
    for (int s = 0; s < 2; s++) {
        if (scw_ref_prof_reference(s, z, &prof[s]) != 0 ||
            scw_ref_load(&prof[s], z, lanes[s]) != SCW_CAUSE_LEGAL) {
            fprintf(stderr, "FAIL reference profile %d is not legal\n", s);
            failed++;
        }
    }
    slot = 0;
    frames_left = 0;
    head = tail = 0;
}

int tb_enc_rows(int s)
{
    return prof[s & 1].rows;
}

void tb_enc_lane(int s, int group, int lane, int *valid, int *mat, int *row,
                 int *shift)
{
    const scw_lane_t *l = &lanes[s & 1][group][lane];
    *valid = l->valid;
    *mat = l->mat;
    *row = l->row;
    *shift = l->shift;
}

/* -------------------------------------------------------------------------- */
/* Stimulus                                                                   */
/* -------------------------------------------------------------------------- */

static void begin_position(void)
{
    const scw_prof_t *p = &prof[slot];
    int k = COLS - p->rows;
    int term = frames_left == 1 && pos_in_frame >= POSITIONS - 2;

    memset(coded, 0, sizeof(coded));
    if (!term)
        for (int i = 0; i < k * z; i++) coded[i] = (unsigned char)(next_random() & 1);
    scw_ref_encode(p, z, chain_pos > 2 ? 2 : (int)chain_pos, prev1, prev2, coded);
}

static void begin_chain(void)
{
    if (switch_every && (next_random() % (unsigned)switch_every) == 0) slot ^= 1;
    frames_left = 1 + (int)(next_random() % 3);
    pos_in_frame = 0;
    word_in_pos = 0;
    chain_pos = 0;
    memset(prev1, 0, sizeof(prev1));
    memset(prev2, 0, sizeof(prev2));
    begin_position();
}

/* Drops the expected words in flight and starts a new chain */
void tb_enc_restart(void)
{
    head = tail = 0;
    frames_left = 0;
}

void tb_enc_word(svBitVecVal *data, int *phase, int *pos, int *s, int *chain_start,
                 int *term)
{
    word_t *w;

    if (frames_left == 0) begin_chain();
    if ((tail + 1) % QUEUE == head) {
        fprintf(stderr, "FAIL expected queue overflow, the output has stopped\n");
        failed++;
        head = (head + 1) % QUEUE;
    }
    w = &queue[tail];
    tail = (tail + 1) % QUEUE;

    w->phase = word_in_pos;
    w->pos = pos_in_frame;
    w->slot = slot;
    w->chain_start = chain_pos == 0;
    w->term = frames_left == 1 && pos_in_frame >= POSITIONS - 2;
    for (int i = 0; i < 4 * z; i++) w->bits[i] = coded[(4 * word_in_pos + i / z) * z + i % z];

    /* Information only, parity columns zero */
    {
        int k = COLS - prof[slot].rows;
        for (int i = 0; i < (4 * z + 31) / 32; i++) data[i] = 0;
        for (int i = 0; i < 4 * z; i++) {
            int col = 4 * word_in_pos + i / z;
            if (col < k && w->bits[i]) data[i / 32] |= 1u << (i % 32);
        }
    }
    *phase = w->phase;
    *pos = w->pos;
    *s = w->slot;
    *chain_start = w->chain_start;
    *term = w->term;

    /* Advance */
    if (++word_in_pos == WORDS) {
        word_in_pos = 0;
        memcpy(prev2, prev1, sizeof(prev1));
        memcpy(prev1, coded, sizeof(coded));
        chain_pos++;
        if (++pos_in_frame == POSITIONS) {
            pos_in_frame = 0;
            frames_left--;
        }
        if (frames_left > 0) begin_position();
    }
}

/* -------------------------------------------------------------------------- */
/* Checks                                                                     */
/* -------------------------------------------------------------------------- */

static void check_syndrome(void)
{
    const scw_prof_t *p = &prof[out_slot];
    int cp = out_chain_pos > 2 ? 2 : (int)out_chain_pos;
    int fails = scw_ref_syndrome(p, z, cp, out_prev1, out_prev2, out_pos);

    if (fails) fail("syndrome", (int)out_chain_pos, 5);
    memcpy(out_prev2, out_prev1, sizeof(out_prev1));
    memcpy(out_prev1, out_pos, sizeof(out_pos));
    out_chain_pos++;
}

void tb_enc_check(const svBitVecVal *data, int phase, int pos, int s, int chain_start,
                  int term)
{
    word_t *w;
    int bad = 0;

    if (head == tail) {
        fail("unexpected output word", pos, phase);
        return;
    }
    w = &queue[head];
    head = (head + 1) % QUEUE;

    if (w->phase != phase || w->pos != pos || w->slot != s ||
        w->chain_start != chain_start || w->term != term) {
        fail("tags", w->pos, w->phase);
        return;
    }
    for (int i = 0; i < 4 * z; i++) {
        int bit = (data[i / 32] >> (i % 32)) & 1;
        if (bit != w->bits[i]) bad++;
        out_pos[(4 * phase + i / z) * z + i % z] = (unsigned char)bit;
    }

    /* Syndrome of the received position, chained on the received ones */
    if (phase == 0 && chain_start && pos == 0) {
        out_chain_pos = 0;
        memset(out_prev1, 0, sizeof(out_prev1));
        memset(out_prev2, 0, sizeof(out_prev2));
        out_slot = s;
    }
    if (bad) fail("coded bits differ from the model", pos, phase);
    if (phase == WORDS - 1) {
        check_syndrome();
        if (!bad) passed++;
    }
}

int tb_enc_pending(void)
{
    return (tail - head + QUEUE) % QUEUE;
}

void tb_enc_report(int *p, int *f)
{
    *p = passed;
    *f = failed;
}

#ifdef __cplusplus
}
#endif
