/* ========================================================================== */
/* proc_glue.c                                                                */
/* Processor testbench stimulus and reference row-block update                */
/* ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* -------------------------------------------------------------------------- */
/* Geometry                                                                   */
/* -------------------------------------------------------------------------- */

#define COLS        24
#define MATS        4
#define ROWS_MAX    4
#define GROUPS      6
#define LANES       16
#define GROUP_COLS  4
#define COL_EDGES   4
#define EDGES_MAX   80
#define PLACES      (GROUPS * LANES)
#define PLACE_NONE  127
#define MAG_MAX     15
#define MAX_Z       160
#define RING        8
#define DUTS        2
#define SLOTS       2
#define MASKS       (1 << (MATS - 1))

typedef struct {
    int memory;
    int rows;
    int nz[MATS][ROWS_MAX][COLS];
    int shift[MATS][ROWS_MAX][COLS];
} prof_t;

typedef struct {
    int valid, mat, row, shift;
} lane_t;

/* Check state of one check, edges named by place */
typedef struct {
    int min1[ROWS_MAX], min2[ROWS_MAX], idx[ROWS_MAX], parity[ROWS_MAX];
    unsigned char sign[PLACES];
} cstate_t;

/* The record flags prev_sat and stop are those that each processor sees */
typedef struct {
    int valid, slot, skip, mask[MATS], iters, offset, early_stop;
    int prev_sat[DUTS], stop[DUTS];
    int post[MATS * COLS * MAX_Z];
    cstate_t st_in[MAX_Z];
    int read[DUTS];
    int update[DUTS];
    int sat[DUTS];
    int delta[DUTS][MATS * COLS * MAX_Z];
    cstate_t st_out[DUTS][MAX_Z];
} slot_t;

/* -------------------------------------------------------------------------- */
/* State                                                                      */
/* -------------------------------------------------------------------------- */

static int z_size;
static int proc_index[DUTS];
static unsigned long long rng_state;
static prof_t prof[SLOTS];
static lane_t lanes[SLOTS][GROUPS][LANES];
static int edge_count[SLOTS];
static slot_t ring[RING];

/* Stimulus seen: offsets, the eight mask sets, invalid, skipped, profiles,
   iteration counts at or below and above the second processor, updates after
   a masked row block, and nonzero B3 write-backs of each processor */
static int seen_offset[4], seen_mask[MASKS], seen_invalid, seen_skip, seen_prof[SLOTS];
static int seen_iters_low, seen_iters_high, seen_after_mask, last_masked;
static int seen_b3_delta[DUTS];

/* Early stopping: stops per processor, stops of masked row blocks, row blocks
   satisfied at processor 0 with stopping on, satisfied without a stop
   although prev_sat was set (stopping off), row blocks stopped before the
   second processor, and row blocks that it leaves idle for the iteration count */
static int seen_stop[DUTS], seen_stop_masked, seen_first_sat, seen_sat_no_stop;
static int seen_stopped_before, seen_idle_iters;

/* -------------------------------------------------------------------------- */
/* Random numbers                                                             */
/* -------------------------------------------------------------------------- */

static unsigned next_random(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (unsigned)(rng_state >> 16);
}

static int below(int n)
{
    return (int)(next_random() % (unsigned)n);
}

static int chance(int percent)
{
    return below(100) < percent;
}

/* -------------------------------------------------------------------------- */
/* Profiles                                                                   */
/* -------------------------------------------------------------------------- */

/* A legal profile of the given rows and memory: bidiagonal B0 parity part,
   every column of degree 3 or 4 over B0 to BM, at most 80 entries. Extra
   entries go to any matrix up to BM, so a memory-3 profile carries B3 edges
   in information and parity columns alike. */
static void make_profile(prof_t *p, int rows, int memory)
{
    int k = COLS - rows;
    int heavy = below(EDGES_MAX - 3 * COLS + 1);
    int turn = below(COLS);

    memset(p, 0, sizeof(*p));
    p->rows = rows;
    p->memory = memory;
    for (int j = 0; j < rows; j++) {
        p->nz[0][j][k + j] = 1;
        if (j < rows - 1) p->nz[0][j + 1][k + j] = 1;
    }
    for (int c = 0; c < COLS; c++) {
        int degree = 3 + ((c + turn) % COLS < heavy ? 1 : 0);
        int have = 0;
        for (int m = 0; m <= memory; m++)
            for (int j = 0; j < rows; j++) have += p->nz[m][j][c];
        while (have < degree) {
            int m = below(memory + 1);
            int j = below(rows);
            if (m == 0 && c >= k) continue;
            if (p->nz[m][j][c]) continue;
            p->nz[m][j][c] = 1;
            have++;
        }
    }
    for (int m = 0; m < MATS; m++)
        for (int j = 0; j < rows; j++)
            for (int c = 0; c < COLS; c++)
                if (p->nz[m][j][c]) p->shift[m][j][c] = below(z_size);
}

/* Returns 0 when the profile keeps the legality rules of the specification */
static int check_profile(const prof_t *p)
{
    int k = COLS - p->rows;
    int edges = 0;
    int b3 = 0;

    for (int c = 0; c < COLS; c++) {
        int degree = 0;
        for (int m = 0; m < MATS; m++)
            for (int j = 0; j < p->rows; j++) {
                if (!p->nz[m][j][c]) continue;
                degree++;
                if (m > p->memory) return 1;
                if (p->shift[m][j][c] >= z_size) return 1;
                if (m == 0 && c >= k && j != c - k && j != c - k + 1) return 1;
                b3 += m == 3;
            }
        if (degree < 3 || degree > 4) return 1;
        edges += degree;
    }
    for (int j = 0; j < p->rows; j++) {
        if (!p->nz[0][j][k + j]) return 1;
        if (j < p->rows - 1 && !p->nz[0][j + 1][k + j]) return 1;
    }
    if (edges > EDGES_MAX) return 1;
    if (p->memory == 3 && b3 == 0) return 1;
    return 0;
}

/* Lane l = 4a + e of group k holds the e-th edge of column 4k + a in the
   order of matrix, then row. */
static int make_lanes(const prof_t *p, lane_t out[GROUPS][LANES])
{
    int count = 0;

    memset(out, 0, sizeof(lane_t) * GROUPS * LANES);
    for (int c = 0; c < COLS; c++) {
        int e = 0;
        for (int m = 0; m < MATS; m++)
            for (int j = 0; j < p->rows; j++) {
                lane_t *l;
                if (!p->nz[m][j][c]) continue;
                if (e == COL_EDGES) return -1;
                l = &out[c / GROUP_COLS][COL_EDGES * (c % GROUP_COLS) + e];
                l->valid = 1;
                l->mat = m;
                l->row = j;
                l->shift = p->shift[m][j][c];
                e++;
                count++;
            }
    }
    return count;
}

/* -------------------------------------------------------------------------- */
/* Setup                                                                      */
/* -------------------------------------------------------------------------- */

/* Slot 0 holds four rows and slot 1 three. Mode 0 gives slot 0 memory 3 and
   slot 1 memory 2, and mode 1 the other way round. */
int glue_init(int seed, int z, int second_proc, int mode)
{
    if (z <= 0 || z > MAX_Z) return 1;
    z_size = z;
    proc_index[0] = 0;
    proc_index[1] = second_proc;
    rng_state = 0x9E3779B97F4A7C15ULL ^ (unsigned long long)(unsigned)seed;
    if (!rng_state) rng_state = 1;
    for (int s = 0; s < SLOTS; s++) {
        int memory = (s == (mode & 1)) ? 3 : 2;
        make_profile(&prof[s], 4 - s, memory);
        if (check_profile(&prof[s])) return 1;
        edge_count[s] = make_lanes(&prof[s], lanes[s]);
        if (edge_count[s] < 0) return 1;
    }
    return 0;
}

int glue_prof_rows(int slot)
{
    return prof[slot].rows;
}

int glue_prof_memory(int slot)
{
    return prof[slot].memory;
}

int glue_prof_edges(int slot)
{
    return edge_count[slot];
}

int glue_lane(int slot, int group, int lane, int field)
{
    const lane_t *l = &lanes[slot][group][lane];
    switch (field) {
    case 0: return l->valid;
    case 1: return l->mat;
    case 2: return l->row;
    default: return l->shift;
    }
}

/* -------------------------------------------------------------------------- */
/* Stimulus                                                                   */
/* -------------------------------------------------------------------------- */

/* Posterior styles: full range, near zero, saturated, mixed, all
   nonnegative (every check satisfied) and nonnegative with a few flips */
static int random_post(int style)
{
    switch (style) {
    case 4: return below(128);
    case 5: return chance(1) ? -1 - below(20) : below(128);
    case 0: return below(255) - 127;
    case 1: return below(41) - 20;
    case 2: return chance(50) ? 127 : -127;
    default:
        if (chance(20)) return chance(50) ? 127 : -127;
        if (chance(10)) return -128;
        return below(31) - 15;
    }
}

static int random_mag(void)
{
    if (chance(15)) return 0;
    if (chance(15)) return MAG_MAX;
    return below(MAG_MAX + 1);
}

/* The idx of a row names an edge of the slot's profile, none, or any place
   up to 127, which may hold no edge. Empty places carry the sign 0. */
static void random_state(int slot, cstate_t *s)
{
    for (int j = 0; j < ROWS_MAX; j++) {
        int a = random_mag();
        int b = random_mag();
        s->min1[j] = a < b ? a : b;
        s->min2[j] = a < b ? b : a;
        if (chance(10)) {
            s->min1[j] = a;
            s->min2[j] = b;
        }
        if (chance(20)) {
            s->idx[j] = PLACE_NONE;
        } else if (chance(10)) {
            s->idx[j] = below(128);
        } else {
            int place;
            do place = below(PLACES);
            while (!lanes[slot][place / LANES][place % LANES].valid);
            s->idx[j] = place;
        }
        s->parity[j] = below(2);
    }
    for (int place = 0; place < PLACES; place++)
        s->sign[place] = lanes[slot][place / LANES][place % LANES].valid ? (unsigned char)below(2) : 0;
}

/* Coded bits of positions r to r-3 that satisfy every check of row block r
   over the unmasked matrices: random bits everywhere but the parity columns
   of position r, which the bidiagonal recursion solves. */
static void codeword_posts(const prof_t *p, const int *mask, int flips, int *post)
{
    int rows = p->rows;
    int k = COLS - rows;
    int bits = COLS * z_size;
    static unsigned char coded[MATS][COLS * MAX_Z];
    static unsigned char sums[ROWS_MAX][MAX_Z];

    for (int m = 0; m < MATS; m++)
        for (int i = 0; i < bits; i++) coded[m][i] = (unsigned char)below(2);

    memset(sums, 0, sizeof(sums));
    for (int m = 0; m < MATS; m++) {
        if (mask[m]) continue;
        for (int j = 0; j < rows; j++)
            for (int c = 0; c < COLS; c++) {
                if (!p->nz[m][j][c] || (m == 0 && c >= k)) continue;
                for (int z = 0; z < z_size; z++)
                    sums[j][z] ^= coded[m][c * z_size + (z + p->shift[m][j][c]) % z_size];
            }
    }
    for (int j = 0; j < rows; j++) {
        int own = p->shift[0][j][k + j];
        int left = j > 0 ? p->shift[0][j][k + j - 1] : 0;
        for (int z = 0; z < z_size; z++) {
            int bit = sums[j][z];
            if (j > 0) bit ^= coded[0][(k + j - 1) * z_size + (z + left) % z_size];
            coded[0][(k + j) * z_size + (z + own) % z_size] = (unsigned char)bit;
        }
    }

    for (int f = 0; f < flips; f++) coded[below(MATS)][below(bits)] ^= 1;
    for (int m = 0; m < MATS; m++)
        for (int i = 0; i < bits; i++)
            post[m * bits + i] = coded[m][i] ? -1 - below(127) : below(128);
}

/* -------------------------------------------------------------------------- */
/* Reference row-block update                                                 */
/* -------------------------------------------------------------------------- */

static void zero_state(cstate_t *s)
{
    memset(s, 0, sizeof(*s));
    for (int j = 0; j < ROWS_MAX; j++) s->idx[j] = PLACE_NONE;
}

static int message(const cstate_t *s, int row, int place, int offset)
{
    int m = s->idx[row] == place ? s->min2[row] : s->min1[row];
    int mag = m - offset > 0 ? m - offset : 0;
    return (s->parity[row] ^ s->sign[place]) ? -mag : mag;
}

/* Every check of the row block has an even number of negative posteriors
   over its unmasked edges */
static int data_satisfied(const slot_t *t)
{
    for (int z = 0; z < z_size; z++) {
        int read_parity[ROWS_MAX] = {0};
        for (int place = 0; place < PLACES; place++) {
            const lane_t *l = &lanes[t->slot][place / LANES][place % LANES];
            int col = GROUP_COLS * (place / LANES) + (place % LANES) / COL_EDGES;
            if (!l->valid || t->mask[l->mat]) continue;
            read_parity[l->row] ^= t->post[(l->mat * COLS + col) * z_size + (z + l->shift) % z_size] < 0;
        }
        for (int j = 0; j < ROWS_MAX; j++)
            if (read_parity[j]) return 0;
    }
    return 1;
}

/* One processor on one row block, from the rules of the decoder schedule:
   Q = L - R_old over every unmasked edge, min1, idx at the lowest place,
   min2, signs and row parity, then the write-back R_new - R_old summed per
   matrix, column and bit. A processor that reads the row block forms the
   satisfied flag, and it stops the row block instead of updating it when
   stopping is on and the record says that the processor before it found the
   row block satisfied too. */
static void reference_update(slot_t *t, int d, cstate_t *st_out, int *delta)
{
    const prof_t *p = &prof[t->slot];
    int proc = proc_index[d];
    int read = t->valid && !t->skip && !t->stop[d] && proc < t->iters;
    int update;
    int satisfied;
    int bits = COLS * z_size;

    memset(delta, 0, sizeof(int) * MATS * bits);
    satisfied = data_satisfied(t);
    t->read[d] = read;
    t->sat[d] = read && satisfied;
    update = read && !(t->early_stop && t->prev_sat[d] && t->sat[d]);
    t->update[d] = update;
    if (!update) return;

    for (int z = 0; z < z_size; z++) {
        cstate_t in;
        cstate_t out;
        int old_msg[PLACES];
        int q_neg[PLACES];

        if (proc == 0) zero_state(&in);
        else in = t->st_in[z];
        memset(&out, 0, sizeof(out));
        for (int j = 0; j < ROWS_MAX; j++) {
            out.min1[j] = MAG_MAX;
            out.min2[j] = MAG_MAX;
            out.idx[j] = PLACE_NONE;
        }
        for (int place = 0; place < PLACES; place++) {
            const lane_t *l = &lanes[t->slot][place / LANES][place % LANES];
            int col = GROUP_COLS * (place / LANES) + (place % LANES) / COL_EDGES;
            int post, q, mag;
            if (!l->valid || t->mask[l->mat]) continue;
            post = t->post[(l->mat * COLS + col) * z_size + (z + l->shift) % z_size];
            old_msg[place] = message(&in, l->row, place, t->offset);
            q = post - old_msg[place];
            mag = q < 0 ? -q : q;
            if (mag > MAG_MAX) mag = MAG_MAX;
            q_neg[place] = q < 0;
            out.parity[l->row] ^= q < 0;
            if (mag < out.min1[l->row]) {
                out.min2[l->row] = out.min1[l->row];
                out.min1[l->row] = mag;
                out.idx[l->row] = place;
            } else if (mag < out.min2[l->row]) {
                out.min2[l->row] = mag;
            }
        }
        for (int place = 0; place < PLACES; place++) {
            const lane_t *l = &lanes[t->slot][place / LANES][place % LANES];
            int col = GROUP_COLS * (place / LANES) + (place % LANES) / COL_EDGES;
            int bit = (z + l->shift) % z_size;
            if (!l->valid || t->mask[l->mat]) continue;
            out.sign[place] = (unsigned char)q_neg[place];
            delta[(l->mat * COLS + col) * z_size + bit] +=
                message(&out, l->row, place, t->offset) - old_msg[place];
        }
        st_out[z] = out;
    }
}

/* -------------------------------------------------------------------------- */
/* Slots                                                                      */
/* -------------------------------------------------------------------------- */

/* Makes slot u and its results for both processors */
void glue_make_slot(int u)
{
    slot_t *t = &ring[u & (RING - 1)];
    int style = below(8);
    int cells = MATS * COLS * z_size;
    int mask_set;

    t->valid = !chance(8);
    t->slot = below(SLOTS);
    t->skip = chance(8);
    mask_set = chance(40) ? 1 + below(MASKS - 1) : 0;
    t->iters = chance(5) ? below(16) : 1 + below(12);
    t->offset = below(4);
    t->early_stop = chance(50);

    /* The first slots visit every mask set once, with one invalid and one
       skipped row block among them */
    if (u < MASKS) {
        t->valid = u != 5;
        t->skip = u == 6;
        t->slot = (u >> 1) & 1;
        mask_set = u;
        t->iters = (u & 1) ? 12 : 3;
        t->offset = (u + (u >> 2)) & 3;
        t->early_stop = 0;
    }

    /* Then come four chain starts, two under each profile, each three masked
       row blocks followed by two unmasked ones. The second of each pair
       lowers the iteration count to 3, so that processor 0 updates where the
       second processor may be idle. The first two row blocks of each chain
       start are codewords with stopping on. */
    if (u >= MASKS && u < MASKS + 20) {
        static const int chain_masks[5] = {7, 6, 4, 0, 0};
        int i = u - MASKS;
        t->valid = 1;
        t->skip = 0;
        t->slot = i / 10;
        mask_set = chain_masks[i % 5];
        t->iters = (i / 5) & 1 ? 3 : 12;
        t->offset = (i + 2) & 3;
        t->early_stop = i % 5 < 2;
        if (i % 5 < 2) style = 6;
    }

    /* Then one row block each: a codeword whose record says satisfied, one
       with a few flipped bits, a codeword with prev_sat clear, one already
       stopped, and one with the iteration count at the second processor */
    if (u >= MASKS + 20 && u < MASKS + 25) {
        int i = u - MASKS - 20;
        t->valid = 1;
        t->skip = 0;
        t->iters = i == 4 ? proc_index[1] : 12;
        t->early_stop = 1;
        style = i == 1 ? 7 : 6;
        mask_set = 0;
    }

    t->mask[0] = 0;
    for (int m = 1; m < MATS; m++) t->mask[m] = (mask_set >> (m - 1)) & 1;

    seen_offset[t->offset]++;
    seen_mask[mask_set]++;
    seen_invalid += !t->valid;
    seen_skip += t->skip;
    seen_prof[t->slot]++;
    if (t->iters > proc_index[1]) seen_iters_high++;
    else seen_iters_low++;
    if (last_masked && !mask_set && t->valid && !t->skip && t->iters > 0) seen_after_mask++;
    last_masked = t->valid && mask_set;

    if (style >= 6) {
        codeword_posts(&prof[t->slot], t->mask, style == 7 ? 1 + below(3) : 0, t->post);
    } else {
        for (int i = 0; i < cells; i++) t->post[i] = random_post(style);
    }
    for (int z = 0; z < z_size; z++) random_state(t->slot, &t->st_in[z]);

    /* Processor 0 sees both flags clear. Processor 1 sees the result of
       processor 0 on the same posteriors, and a later one sees flags that a
       run of the processors before it could have left. */
    {
        int p = proc_index[1];
        int eligible = t->valid && !t->skip && t->iters > p - 1;
        int directed = u >= MASKS + 20 && u < MASKS + 25 ? u - MASKS - 20 : -1;
        int data_sat = data_satisfied(t);
        t->prev_sat[0] = 0;
        t->stop[0] = 0;
        if (p == 1) {
            t->stop[1] = 0;
            t->prev_sat[1] = eligible && data_sat;
        } else {
            t->stop[1] = t->early_stop && eligible && (directed == 3 || (directed < 0 && chance(12)));
            if (t->stop[1]) t->prev_sat[1] = chance(50);
            else if (directed == 0 || directed == 1) t->prev_sat[1] = eligible;
            else if (directed == 2) t->prev_sat[1] = 0;
            else t->prev_sat[1] = eligible && chance(data_sat ? 70 : 15);
        }
    }

    for (int d = 0; d < DUTS; d++) {
        reference_update(t, d, t->st_out[d], t->delta[d]);
        if (t->read[d] && !t->update[d]) {
            seen_stop[d]++;
            if (mask_set) seen_stop_masked++;
        }
        for (int i = 3 * COLS * z_size; i < cells; i++)
            if (t->delta[d][i]) {
                seen_b3_delta[d]++;
                break;
            }
    }
    seen_first_sat += t->early_stop && t->sat[0];
    seen_sat_no_stop += !t->early_stop && t->prev_sat[1] && t->sat[1];
    seen_stopped_before += t->stop[1];
    seen_idle_iters += t->valid && !t->skip && !t->stop[1] && t->iters <= proc_index[1];
}

int glue_desc(int u, int field)
{
    const slot_t *t = &ring[u & (RING - 1)];
    switch (field) {
    case 0: return t->valid;
    case 1: return t->slot;
    case 2: return t->skip;
    case 3: return t->mask[1];
    case 4: return t->mask[2];
    case 5: return t->iters;
    case 6: return t->offset;
    default: return t->mask[3];
    }
}

/* Record flags seen by one processor: early_stop, prev_sat, stop */
int glue_flag(int u, int dut, int field)
{
    const slot_t *t = &ring[u & (RING - 1)];
    switch (field) {
    case 0: return t->early_stop;
    case 1: return t->prev_sat[dut];
    default: return t->stop[dut];
    }
}

int glue_post(int u, int m, int col, int bit)
{
    return ring[u & (RING - 1)].post[(m * COLS + col) * z_size + bit];
}

static int state_field(const cstate_t *s, int field, int index)
{
    switch (field) {
    case 0: return s->min1[index];
    case 1: return s->min2[index];
    case 2: return s->idx[index];
    case 3: return s->parity[index];
    default: return s->sign[index];
    }
}

int glue_st_in(int u, int z, int field, int index)
{
    return state_field(&ring[u & (RING - 1)].st_in[z], field, index);
}

/* Prints the stimulus counts and returns the number of classes never seen */
int glue_summary(void)
{
    int missing = 0;
    printf("memory slot 0 %d, slot 1 %d\n", prof[0].memory, prof[1].memory);
    printf("offsets %d/%d/%d/%d, mask sets (B3 B2 B1)", seen_offset[0], seen_offset[1],
           seen_offset[2], seen_offset[3]);
    for (int i = 0; i < MASKS; i++) printf(" %d%d%d %d", (i >> 2) & 1, (i >> 1) & 1, i & 1, seen_mask[i]);
    printf("\ninvalid %d, skipped %d, four rows %d, three rows %d, iters above %d %d, not above %d\n",
           seen_invalid, seen_skip, seen_prof[0], seen_prof[1], proc_index[1], seen_iters_high,
           seen_iters_low);
    printf("updated row blocks after a masked one %d, nonzero B3 write-backs %d and %d\n",
           seen_after_mask, seen_b3_delta[0], seen_b3_delta[1]);
    for (int i = 0; i < 4; i++) missing += !seen_offset[i];
    for (int i = 0; i < MASKS; i++) missing += !seen_mask[i];
    missing += !seen_invalid + !seen_skip + !seen_prof[0] + !seen_prof[1];
    missing += !seen_iters_high + !seen_iters_low + !seen_after_mask;
    missing += !seen_b3_delta[0] + !seen_b3_delta[1];
    printf("stops %d and %d (%d masked), satisfied at processor 0 with stopping on %d, "
           "satisfied with prev_sat and stopping off %d, stopped before %d, idle %d\n",
           seen_stop[0], seen_stop[1], seen_stop_masked, seen_first_sat, seen_sat_no_stop,
           seen_stopped_before, seen_idle_iters);
    missing += seen_stop[0] != 0;
    missing += !seen_stop[1] + !seen_stop_masked + !seen_first_sat + !seen_sat_no_stop;
    missing += !seen_idle_iters + (proc_index[1] >= 2 && !seen_stopped_before);
    fflush(stdout);
    return missing;
}

/* -------------------------------------------------------------------------- */
/* Reference results                                                          */
/* -------------------------------------------------------------------------- */

int glue_exp_read(int u, int dut)
{
    return ring[u & (RING - 1)].read[dut];
}

int glue_exp_update(int u, int dut)
{
    return ring[u & (RING - 1)].update[dut];
}

int glue_exp_sat(int u, int dut)
{
    return ring[u & (RING - 1)].sat[dut];
}

int glue_exp_delta(int u, int dut, int m, int col, int bit)
{
    return ring[u & (RING - 1)].delta[dut][(m * COLS + col) * z_size + bit];
}

int glue_exp_st(int u, int dut, int z, int field, int index)
{
    return state_field(&ring[u & (RING - 1)].st_out[dut][z], field, index);
}

#ifdef __cplusplus
}
#endif
