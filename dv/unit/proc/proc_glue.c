/* ========================================================================== */
/* proc_glue.c                                                                */
/* Processor testbench stimulus and reference results                         */
/* ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scw_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

#define RING      8
#define DUTS      2
#define MAX_Z     160
#define SLOTS     2
#define PLACES    (SCW_GROUPS * SCW_LANES)

/* -------------------------------------------------------------------------- */
/* State                                                                      */
/* -------------------------------------------------------------------------- */

typedef struct {
    int valid, slot, skip, mask_b1, mask_b2, iters, offset;
    int post[SCW_MATS * SCW_COLS * MAX_Z];
    scw_cstate_t st_in[MAX_Z];
    int update[DUTS];
    int sat[DUTS];
    int delta[DUTS][SCW_MATS * SCW_COLS * MAX_Z];
    scw_cstate_t st_out[DUTS][MAX_Z];
} slot_t;

static int z_size;
static int proc_index[DUTS];
static unsigned long long rng_state;
static scw_prof_t prof[SLOTS];
static scw_lane_t lanes[SLOTS][SCW_GROUPS][SCW_LANES];
static int edge_count[SLOTS];
static int place_edge[SLOTS][PLACES];
static int edge_place[SLOTS][SCW_IDX_NONE + 1];
static slot_t ring[RING];

/* Stimulus seen: offsets, masks (none, B2, B1 and B2, B1 alone), invalid,
   skipped, profiles, and iteration counts at or below and above the second
   processor */
static int seen_offset[4], seen_mask[4], seen_invalid, seen_skip, seen_prof[SLOTS];
static int seen_iters_low, seen_iters_high;

/* Updated row blocks that follow a masked one, and the mask of the last slot */
static int seen_after_mask, last_masked;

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
/* Setup                                                                      */
/* -------------------------------------------------------------------------- */

/* Slot 0 holds the rate 5/6 profile and slot 1 the rate 7/8 profile. */
int glue_init(int seed, int z, int second_proc)
{
    if (z <= 0 || z > MAX_Z) return 1;
    z_size = z;
    proc_index[0] = 0;
    proc_index[1] = second_proc;
    rng_state = 0x9E3779B97F4A7C15ULL ^ (unsigned long long)(unsigned)seed;
    if (!rng_state) rng_state = 1;
    for (int s = 0; s < SLOTS; s++) {
        if (scw_ref_prof_reference(s, z, &prof[s])) return 1;
        if (scw_ref_load(&prof[s], z, lanes[s]) != SCW_CAUSE_LEGAL) return 1;
        edge_count[s] = scw_ref_edge_count(&prof[s]);
        for (int e = 0; e <= SCW_IDX_NONE; e++) edge_place[s][e] = SCW_IDX_NONE;
        for (int k = 0; k < SCW_GROUPS; k++)
            for (int l = 0; l < SCW_LANES; l++) {
                int place = SCW_LANES * k + l;
                place_edge[s][place] = -1;
                if (lanes[s][k][l].valid) {
                    place_edge[s][place] = lanes[s][k][l].edge;
                    edge_place[s][lanes[s][k][l].edge] = place;
                }
            }
    }
    return 0;
}

int glue_prof_rows(int slot)
{
    return prof[slot].rows;
}

int glue_prof_edges(int slot)
{
    return edge_count[slot];
}

int glue_lane(int slot, int group, int lane, int field)
{
    const scw_lane_t *l = &lanes[slot][group][lane];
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
    if (chance(15)) return SCW_MAG_MAX;
    return below(SCW_MAG_MAX + 1);
}

static void random_state(const scw_prof_t *p, scw_cstate_t *s)
{
    int edges = scw_ref_edge_count(p);
    for (int j = 0; j < SCW_ROWS_MAX; j++) {
        int a = random_mag();
        int b = random_mag();
        s->min1[j] = a < b ? a : b;
        s->min2[j] = a < b ? b : a;
        if (chance(10)) {
            s->min1[j] = a;
            s->min2[j] = b;
        }
        if (chance(20)) s->idx[j] = SCW_IDX_NONE;
        else if (chance(10)) s->idx[j] = below(128);
        else s->idx[j] = below(edges);
        s->parity[j] = below(2);
    }
    for (int e = 0; e < SCW_EDGES_MAX; e++) s->sign[e] = (unsigned char)below(2);
}

/* Signs of a codeword of row block r, so that every check read is satisfied.
   Positions that the masks leave out of the chain get random bits. */
static void codeword_posts(const scw_prof_t *p, int chain_pos, int flips, int *post)
{
    int bits = SCW_COLS * z_size;
    unsigned char coded[SCW_MATS][SCW_COLS * MAX_Z];

    for (int m = 0; m < SCW_MATS; m++)
        for (int i = 0; i < bits; i++) coded[m][i] = (unsigned char)below(2);
    scw_ref_encode(p, z_size, chain_pos, coded[1], coded[2], coded[0]);

    for (int f = 0; f < flips; f++) {
        int m = below(SCW_MATS);
        int i = below(bits);
        coded[m][i] ^= 1;
    }
    for (int m = 0; m < SCW_MATS; m++)
        for (int i = 0; i < bits; i++)
            post[m * bits + i] = coded[m][i] ? -1 - below(127) : below(128);
}

/* Makes slot u and its results for both processors */
void glue_make_slot(int u)
{
    slot_t *t = &ring[u & (RING - 1)];
    int style = below(8);
    int cells = SCW_MATS * SCW_COLS * z_size;

    t->valid = !chance(8);
    t->slot = below(SLOTS);
    t->skip = chance(8);
    t->mask_b1 = chance(15);
    t->mask_b2 = t->mask_b1 || chance(15);
    if (chance(5)) {
        t->mask_b1 = 1;
        t->mask_b2 = 0;
    }
    t->iters = chance(5) ? below(16) : 1 + below(12);
    t->offset = below(4);

    /* The first slots visit every class once */
    if (u < 8) {
        int mask = u & 3;
        t->valid = u != 5;
        t->skip = u == 6;
        t->slot = (u >> 1) & 1;
        t->mask_b1 = mask >= 2;
        t->mask_b2 = mask == 1 || mask == 2;
        t->iters = (u & 1) ? 12 : 3;
        t->offset = (u + (u >> 2)) & 3;
    }

    /* Slots 8 to 15 are two chain starts, each a masked row block followed by
       unmasked ones under the same profile. The second lowers the iteration
       count to 3 behind the masked row block, so that processor 0 updates
       where the second processor passes the state through. */
    if (u >= 8 && u < 16) {
        static const int mask_b1[8] = {1, 0, 0, 0, 1, 0, 0, 0};
        static const int mask_b2[8] = {1, 1, 0, 0, 1, 1, 0, 0};
        static const int iters[8] = {12, 12, 12, 12, 12, 3, 3, 3};
        int i = u - 8;
        t->valid = 1;
        t->skip = 0;
        t->slot = i >> 2;
        t->mask_b1 = mask_b1[i];
        t->mask_b2 = mask_b2[i];
        t->iters = iters[i];
        t->offset = (i + 2) & 3;
    }

    seen_offset[t->offset]++;
    seen_mask[t->mask_b1 ? (t->mask_b2 ? 2 : 3) : (t->mask_b2 ? 1 : 0)]++;
    seen_invalid += !t->valid;
    seen_skip += t->skip;
    seen_prof[t->slot]++;
    if (t->iters > proc_index[1]) seen_iters_high++;
    else seen_iters_low++;
    if (last_masked && !t->mask_b1 && !t->mask_b2 && t->valid && !t->skip && t->iters > 0)
        seen_after_mask++;
    last_masked = t->valid && (t->mask_b1 || t->mask_b2);

    if (style >= 6) {
        int chain_pos = t->mask_b1 ? 0 : t->mask_b2 ? 1 : 2;
        codeword_posts(&prof[t->slot], chain_pos, style == 7 ? 1 + below(3) : 0, t->post);
    } else {
        for (int i = 0; i < cells; i++) t->post[i] = random_post(style);
    }
    for (int z = 0; z < z_size; z++) random_state(&prof[t->slot], &t->st_in[z]);

    for (int d = 0; d < DUTS; d++) {
        t->update[d] = t->valid && !t->skip && proc_index[d] < t->iters;
        scw_ref_update(&prof[t->slot], z_size, proc_index[d], t->valid, t->skip, t->iters,
                       t->offset, t->mask_b1, t->mask_b2, t->post, t->st_in, t->st_out[d],
                       t->delta[d], &t->sat[d]);
    }
}

int glue_desc(int u, int field)
{
    const slot_t *t = &ring[u & (RING - 1)];
    switch (field) {
    case 0: return t->valid;
    case 1: return t->slot;
    case 2: return t->skip;
    case 3: return t->mask_b1;
    case 4: return t->mask_b2;
    case 5: return t->iters;
    default: return t->offset;
    }
}

int glue_post(int u, int m, int col, int bit)
{
    return ring[u & (RING - 1)].post[(m * SCW_COLS + col) * z_size + bit];
}

/* Check state in the processor's place order: idx names a place, and sign
   index is a place whose empty lanes read 0. An idx that names no edge of
   the profile becomes 127, as no lane can match it either way. */
static int state_field(const scw_cstate_t *s, int slot, int field, int index)
{
    switch (field) {
    case 0: return s->min1[index];
    case 1: return s->min2[index];
    case 2: return edge_place[slot][s->idx[index] & SCW_IDX_NONE];
    case 3: return s->parity[index];
    default:
        if (place_edge[slot][index] < 0) return 0;
        return s->sign[place_edge[slot][index]];
    }
}

int glue_st_in(int u, int z, int field, int index)
{
    const slot_t *t = &ring[u & (RING - 1)];
    return state_field(&t->st_in[z], t->slot, field, index);
}

/* Prints the stimulus counts and returns the number of classes never seen */
int glue_summary(void)
{
    int missing = 0;
    printf("offsets %d/%d/%d/%d, masks none %d, B2 %d, B1 and B2 %d, B1 alone %d\n",
           seen_offset[0], seen_offset[1], seen_offset[2], seen_offset[3],
           seen_mask[0], seen_mask[1], seen_mask[2], seen_mask[3]);
    printf("invalid %d, skipped %d, rate 5/6 %d, rate 7/8 %d, iters above %d %d, not above %d\n",
           seen_invalid, seen_skip, seen_prof[0], seen_prof[1], proc_index[1],
           seen_iters_high, seen_iters_low);
    printf("updated row blocks after a masked one %d\n", seen_after_mask);
    for (int i = 0; i < 4; i++) missing += !seen_offset[i] + !seen_mask[i];
    missing += !seen_invalid + !seen_skip + !seen_prof[0] + !seen_prof[1];
    missing += !seen_iters_high + !seen_iters_low + !seen_after_mask;
    fflush(stdout);
    return missing;
}

/* -------------------------------------------------------------------------- */
/* Reference results                                                          */
/* -------------------------------------------------------------------------- */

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
    return ring[u & (RING - 1)].delta[dut][(m * SCW_COLS + col) * z_size + bit];
}

int glue_exp_st(int u, int dut, int z, int field, int index)
{
    const slot_t *t = &ring[u & (RING - 1)];
    return state_field(&t->st_out[dut][z], t->slot, field, index);
}

#ifdef __cplusplus
}
#endif
