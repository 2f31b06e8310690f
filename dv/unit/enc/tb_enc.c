/* ========================================================================== */
/* tb_enc.c                                                                   */
/* Encoder testbench stimulus, bench encoder, model and checks                */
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
#define MATS        4
#define ROWS        4
#define MAX_EDGES   80
#define QUEUE       256
#define MAX_Z       160

/* -------------------------------------------------------------------------- */
/* Profiles of the bench                                                      */
/* -------------------------------------------------------------------------- */

/* Indexed [matrix][row][column], up to B3 */
typedef struct {
    int memory;
    int rows;
    int nz[MATS][ROWS][COLS];
    int shift[MATS][ROWS][COLS];
} bench_prof_t;

typedef struct {
    int valid, mat, row, shift;
} bench_lane_t;

typedef struct {
    unsigned char bits[4 * MAX_Z];
    int phase, pos, slot, chain_start, term;
} word_t;

static int z;
static bench_prof_t prof[2];
static bench_lane_t lanes[2][WORDS][16];
static scw_prof_t model_prof[2];
static unsigned long long rng;

/* Stimulus */
static int slot;
static int frames_left;
static int pos_in_frame;
static int word_in_pos;
static long long chain_pos;
static int switch_every;
static unsigned char prev[MATS][COLS * MAX_Z];
static unsigned char coded[COLS * MAX_Z];

/* Expected words in order */
static word_t queue[QUEUE];
static int head, tail;

/* Output side, for the syndrome check */
static unsigned char out_pos[COLS * MAX_Z];
static unsigned char out_prev[MATS][COLS * MAX_Z];
static long long out_chain_pos;
static int out_slot;
static int out_started;

/* Coverage of the run */
static int switches[2][2];
static int term_chains[2];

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

static void profile_from_model(const scw_prof_t *model, bench_prof_t *out)
{
    memset(out, 0, sizeof(*out));
    out->memory = model->memory;
    out->rows = model->rows;
    for (int m = 0; m < MATS; m++)
        for (int j = 0; j < ROWS; j++)
            for (int c = 0; c < COLS; c++) {
                out->nz[m][j][c] = model->nz[m][j][c];
                out->shift[m][j][c] = model->shift[m][j][c];
            }
}

static void profile_to_model(const bench_prof_t *p, scw_prof_t *out)
{
    memset(out, 0, sizeof(*out));
    out->memory = p->memory;
    out->rows = p->rows;
    for (int m = 0; m < MATS; m++)
        for (int j = 0; j < ROWS; j++)
            for (int c = 0; c < COLS; c++) {
                out->nz[m][j][c] = p->nz[m][j][c];
                out->shift[m][j][c] = p->shift[m][j][c];
            }
}

/* Random legal memory-3 profile: bidiagonal B0 parity part, column degree 3
   or 4, at most 80 entries, and at least one entry in each of B1 to B3 */
static void profile_random_m3(int rows, bench_prof_t *out)
{
    int k = COLS - rows;
    int extra = MAX_EDGES - 3 * COLS;
    int used[MATS];

    do {
        memset(out, 0, sizeof(*out));
        out->memory = 3;
        out->rows = rows;
        for (int j = 0; j < rows; j++) {
            out->nz[0][j][k + j] = 1;
            if (j < rows - 1) out->nz[0][j + 1][k + j] = 1;
        }
        extra = MAX_EDGES - 3 * COLS;
        for (int c = 0; c < COLS; c++) {
            int degree = 3 + (extra > 0 && (next_random() % 3) == 0);
            int have = 0;
            if (degree == 4) extra--;
            for (int m = 0; m < MATS; m++)
                for (int j = 0; j < rows; j++) have += out->nz[m][j][c];
            while (have < degree) {
                int m = (int)(next_random() % MATS);
                int j = (int)(next_random() % (unsigned)rows);
                if (c >= k && m == 0) continue;
                if (out->nz[m][j][c]) continue;
                out->nz[m][j][c] = 1;
                have++;
            }
        }
        for (int m = 0; m < MATS; m++) {
            used[m] = 0;
            for (int j = 0; j < rows; j++)
                for (int c = 0; c < COLS; c++) {
                    if (out->nz[m][j][c]) {
                        out->shift[m][j][c] = (int)(next_random() % (unsigned)z);
                        used[m]++;
                    }
                }
        }
    } while (!used[1] || !used[2] || !used[3]);
}

/* Lane l = 4a + e of group g carries the e-th edge of column 4g + a, in the
   order of matrix and then row. */
static void derive_lanes(const bench_prof_t *p, bench_lane_t out[WORDS][16])
{
    memset(out, 0, sizeof(bench_lane_t) * WORDS * 16);
    for (int c = 0; c < COLS; c++) {
        int e = 0;
        for (int m = 0; m < MATS; m++)
            for (int j = 0; j < p->rows; j++) {
                if (!p->nz[m][j][c]) continue;
                if (e >= 4) {
                    fprintf(stderr, "FAIL column %d has more than four edges\n", c);
                    failed++;
                    continue;
                }
                bench_lane_t *l = &out[c / 4][4 * (c % 4) + e];
                l->valid = 1;
                l->mat = m;
                l->row = j;
                l->shift = p->shift[m][j][c];
                e++;
            }
    }
}

/* -------------------------------------------------------------------------- */
/* Bench encoder and syndrome                                                 */
/* -------------------------------------------------------------------------- */

/* Row sums of row block t: edges of positions t-m through Bm for every m up
   to the memory and the chain position, the parity columns of position t
   left out when info_only is set. prev[m-1] is position t-m. */
static void row_sums(const bench_prof_t *p, int cp, unsigned char pv[MATS][COLS * MAX_Z],
                     const unsigned char *pos, int info_only, unsigned char *sums)
{
    int k = COLS - p->rows;

    memset(sums, 0, (size_t)ROWS * MAX_Z);
    for (int m = 0; m <= p->memory && m <= cp; m++) {
        const unsigned char *v = m == 0 ? pos : pv[m - 1];
        for (int j = 0; j < p->rows; j++)
            for (int c = 0; c < COLS; c++) {
                int s;
                if (!p->nz[m][j][c]) continue;
                if (m == 0 && info_only && c >= k) continue;
                s = p->shift[m][j][c];
                for (int i = 0; i < z; i++) sums[j * MAX_Z + i] ^= v[c * z + (i + s) % z];
            }
    }
}

static void bench_encode(const bench_prof_t *p, int cp, unsigned char pv[MATS][COLS * MAX_Z],
                         unsigned char *pos)
{
    static unsigned char sums[ROWS * MAX_Z];
    int k = COLS - p->rows;

    row_sums(p, cp, pv, pos, 1, sums);
    for (int j = 0; j < p->rows; j++) {
        int own = p->shift[0][j][k + j];
        int left = j > 0 ? p->shift[0][j][k + j - 1] : 0;
        for (int i = 0; i < z; i++) {
            int bit = sums[j * MAX_Z + i];
            if (j > 0) bit ^= pos[(k + j - 1) * z + (i + left) % z];
            pos[(k + j) * z + (i + own) % z] = (unsigned char)bit;
        }
    }
}

static int bench_syndrome(const bench_prof_t *p, int cp, unsigned char pv[MATS][COLS * MAX_Z],
                          const unsigned char *pos)
{
    static unsigned char sums[ROWS * MAX_Z];
    int fails = 0;

    row_sums(p, cp, pv, pos, 0, sums);
    for (int j = 0; j < p->rows; j++)
        for (int i = 0; i < z; i++) fails += sums[j * MAX_Z + i];
    return fails;
}

static void shift_history(unsigned char pv[MATS][COLS * MAX_Z], const unsigned char *pos)
{
    for (int m = MATS - 1; m > 0; m--) memcpy(pv[m], pv[m - 1], sizeof(pv[0]));
    memcpy(pv[0], pos, sizeof(pv[0]));
}

/* -------------------------------------------------------------------------- */
/* Setup                                                                      */
/* -------------------------------------------------------------------------- */

/* Profile choice: 0 to 3 are the reference profiles (rate 5/6 and 7/8 at
   memory 2, then at memory 3), 4 and 5 random legal memory-3 profiles at rate
   5/6 and 7/8. */
void tb_enc_init(int zz, int seed, int every, int choice0, int choice1)
{
    int choice[2] = {choice0, choice1};

    z = zz;
    rng = 0x9E3779B97F4A7C15ULL ^ (unsigned long long)seed;
    switch_every = every;
    for (int s = 0; s < 2; s++) {
        if (choice[s] >= 0 && choice[s] <= 3) {
            if (scw_ref_prof_reference(choice[s], z, &model_prof[s]) != 0) {
                fprintf(stderr, "FAIL no reference profile %d\n", choice[s]);
                failed++;
            }
            profile_from_model(&model_prof[s], &prof[s]);
        } else if (choice[s] == 4 || choice[s] == 5) {
            profile_random_m3(choice[s] == 4 ? 4 : 3, &prof[s]);
            profile_to_model(&prof[s], &model_prof[s]);
        } else {
            fprintf(stderr, "FAIL unknown profile choice %d\n", choice[s]);
            failed++;
        }
        if (scw_ref_load(&model_prof[s], z, NULL) != SCW_CAUSE_LEGAL) {
            fprintf(stderr, "FAIL profile choice %d is not legal\n", choice[s]);
            failed++;
        }
        derive_lanes(&prof[s], lanes[s]);
    }
    slot = 0;
    frames_left = 0;
    head = tail = 0;
    out_started = 0;
}

int tb_enc_rows(int s)
{
    return prof[s & 1].rows;
}

int tb_enc_memory(int s)
{
    return prof[s & 1].memory;
}

void tb_enc_lane(int s, int group, int lane, int *valid, int *mat, int *row, int *shift)
{
    const bench_lane_t *l = &lanes[s & 1][group][lane];
    *valid = l->valid;
    *mat = l->mat;
    *row = l->row;
    *shift = l->shift;
}

/* -------------------------------------------------------------------------- */
/* Stimulus                                                                   */
/* -------------------------------------------------------------------------- */

static int is_term(int s, int frames, int pos)
{
    return frames == 1 && pos >= POSITIONS - prof[s].memory;
}

static void begin_position(void)
{
    const bench_prof_t *p = &prof[slot];
    int k = COLS - p->rows;
    int cp = chain_pos > 3 ? 3 : (int)chain_pos;

    memset(coded, 0, sizeof(coded));
    if (!is_term(slot, frames_left, pos_in_frame))
        for (int i = 0; i < k * z; i++) coded[i] = (unsigned char)(next_random() & 1);
    bench_encode(p, cp, prev, coded);

    /* The model encodes the position too. */
    {
        static unsigned char again[COLS * MAX_Z];
        const unsigned char *const before[3] = {prev[0], prev[1], prev[2]};
        memcpy(again, coded, sizeof(coded));
        memset(&again[k * z], 0, (size_t)(COLS - k) * z);
        scw_ref_encode(&model_prof[slot], z, cp, before, again);
        if (memcmp(again, coded, (size_t)COLS * z) != 0)
            fail("bench encoder differs from the model", pos_in_frame, 0);
    }
}

static void begin_chain(void)
{
    int old = slot;
    if (switch_every && (next_random() % (unsigned)switch_every) == 0) slot ^= 1;
    if (chain_pos > 0) switches[prof[old].memory - 2][prof[slot].memory - 2]++;
    frames_left = 1 + (int)(next_random() % 3);
    pos_in_frame = 0;
    word_in_pos = 0;
    chain_pos = 0;
    memset(prev, 0, sizeof(prev));
    begin_position();
}

/* Drops the expected words in flight and starts a new chain */
void tb_enc_restart(void)
{
    head = tail = 0;
    frames_left = 0;
    chain_pos = 0;
    out_started = 0;
}

void tb_enc_word(svBitVecVal *data, int *phase, int *pos, int *s, int *chain_start, int *term)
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
    w->term = is_term(slot, frames_left, pos_in_frame);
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
        shift_history(prev, coded);
        chain_pos++;
        if (++pos_in_frame == POSITIONS) {
            pos_in_frame = 0;
            if (--frames_left == 0) term_chains[prof[slot].memory - 2]++;
        }
        if (frames_left > 0) begin_position();
    }
}

/* -------------------------------------------------------------------------- */
/* Checks                                                                     */
/* -------------------------------------------------------------------------- */

/* Row block of the received position, chained on the received positions
   before it. Row blocks past the last position of a chain do not exist. */
static void check_syndrome(int term)
{
    const bench_prof_t *p = &prof[out_slot];
    int k = COLS - p->rows;
    int cp = out_chain_pos > 3 ? 3 : (int)out_chain_pos;

    if (bench_syndrome(p, cp, out_prev, out_pos)) fail("syndrome", (int)out_chain_pos, 5);
    if (term)
        for (int i = 0; i < k * z; i++)
            if (out_pos[i]) {
                fail("termination information bit set", (int)out_chain_pos, 0);
                break;
            }
    shift_history(out_prev, out_pos);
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

    if (w->phase != phase || w->pos != pos || w->slot != s || w->chain_start != chain_start ||
        w->term != term) {
        fail("tags", w->pos, w->phase);
        return;
    }
    for (int i = 0; i < 4 * z; i++) {
        int bit = (data[i / 32] >> (i % 32)) & 1;
        if (bit != w->bits[i]) bad++;
        out_pos[(4 * phase + i / z) * z + i % z] = (unsigned char)bit;
    }

    if (phase == 0 && chain_start && pos == 0) {
        out_chain_pos = 0;
        memset(out_prev, 0, sizeof(out_prev));
        out_slot = s;
        out_started = 1;
    }
    if (bad) fail("coded bits differ from the bench encoder", pos, phase);
    if (phase == WORDS - 1 && out_started) {
        check_syndrome(term);
        if (!bad) passed++;
    }
}

int tb_enc_pending(void)
{
    return (tail - head + QUEUE) % QUEUE;
}

/* Each profile's memory must have ended a chain, and where the two slots
   differ in memory, both switch directions must have been seen. */
void tb_enc_report(int *p, int *f)
{
    int m0 = prof[0].memory - 2;
    int m1 = prof[1].memory - 2;

    fprintf(stderr, "chains ended: %d under memory 2, %d under memory 3; switches 2-3 %d, 3-2 %d\n",
            term_chains[0], term_chains[1], switches[0][1], switches[1][0]);
    if (term_chains[m0] == 0 || term_chains[m1] == 0) {
        fprintf(stderr, "FAIL a chain of each profile's memory did not end\n");
        failed++;
    }
    if (m0 != m1 && (switches[0][1] == 0 || switches[1][0] == 0)) {
        fprintf(stderr, "FAIL a switch direction between memories was not seen\n");
        failed++;
    }
    *p = passed;
    *f = failed;
}

#ifdef __cplusplus
}
#endif
