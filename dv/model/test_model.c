/* ========================================================================== */
/* test_model.c                                                               */
/* Self-tests of the reference model                                          */
/* ========================================================================== */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "scw_chainsim.h"
#include "scw_chan.h"
#include "scw_check.h"
#include "scw_frame.h"
#include "scw_ref.h"
#include "scw_rx.h"
#include "scw_tx.h"
#include "scw_win.h"

#define SEED_UPDATE         0x1001
#define SEED_TX             0x2002
#define SEED_CHANNEL        0x3003
#define SEED_CHAIN          0x4004
#define EBN0_CLEAN          6.0
#define EBN0_CLEAN_REDUCED  7.5
#define EBN0_CHAIN_56       4.0
#define EBN0_CHAIN_78       4.4

static scw_check_t result;
static char detail[512];

/* ========================================================================== */
/* Check update against a plain reading of the arithmetic                     */
/* ========================================================================== */

static int plain_msg(const scw_cstate_t *s, int row, int edge, int f)
{
    int m = s->idx[row] == edge ? s->min2[row] : s->min1[row];
    int mag = m > f ? m - f : 0;
    return (s->parity[row] ^ s->sign[edge]) ? -mag : mag;
}

static void plain_update(const scw_prof_t *p, int z, int proc, int valid, int skip, int iters,
                         int f, int mask_b1, int mask_b2, int mask_b3, const int *post,
                         const scw_cstate_t *st_in, scw_cstate_t *st_out, int *delta, int *sat)
{
    int e_m[96], e_j[96], e_c[96], e_p[96], e_id[96];
    int count = 0, id = 0;
    int update = valid && !skip && proc < iters;

    for (int c = 0; c < 24; c++)
        for (int m = 0; m < 4; m++)
            for (int j = 0; j < p->rows; j++)
                if (p->nz[m][j][c]) {
                    int masked = (m == 1 && mask_b1) || (m == 2 && mask_b2) || (m == 3 && mask_b3);
                    if (!masked) {
                        e_m[count] = m;
                        e_j[count] = j;
                        e_c[count] = c;
                        e_p[count] = p->shift[m][j][c];
                        e_id[count] = id;
                        count++;
                    }
                    id++;
                }

    memset(delta, 0, sizeof(int) * 4 * 24 * z);
    *sat = 1;
    for (int zz = 0; zz < z; zz++) {
        scw_cstate_t in, out;
        int syn[4] = {0, 0, 0, 0};

        memset(&in, 0, sizeof(in));
        for (int j = 0; j < 4; j++) in.idx[j] = 127;
        if (proc > 0) in = st_in[zz];
        memset(&out, 0, sizeof(out));
        for (int j = 0; j < 4; j++) {
            out.min1[j] = 15;
            out.min2[j] = 15;
            out.idx[j] = 127;
        }
        for (int j = 0; j < 4; j++) {
            /* min1 and its lowest edge, then min2 over the others */
            for (int i = 0; i < count; i++) {
                int l, q, mag;
                if (e_j[i] != j) continue;
                l = post[(e_m[i] * 24 + e_c[i]) * z + (zz + e_p[i]) % z];
                q = l - plain_msg(&in, j, e_id[i], f);
                mag = abs(q) > 15 ? 15 : abs(q);
                out.sign[e_id[i]] = q < 0;
                out.parity[j] ^= q < 0;
                syn[j] ^= l < 0;
                if (mag < out.min1[j]) {
                    out.min1[j] = mag;
                    out.idx[j] = e_id[i];
                }
            }
            for (int i = 0; i < count; i++) {
                int l, q, mag;
                if (e_j[i] != j || e_id[i] == out.idx[j]) continue;
                l = post[(e_m[i] * 24 + e_c[i]) * z + (zz + e_p[i]) % z];
                q = l - plain_msg(&in, j, e_id[i], f);
                mag = abs(q) > 15 ? 15 : abs(q);
                if (mag < out.min2[j]) out.min2[j] = mag;
            }
            if (syn[j]) *sat = 0;
        }
        if (update) {
            for (int i = 0; i < count; i++) {
                int bit = (zz + e_p[i]) % z;
                delta[(e_m[i] * 24 + e_c[i]) * z + bit] +=
                    plain_msg(&out, e_j[i], e_id[i], f) - plain_msg(&in, e_j[i], e_id[i], f);
            }
            st_out[zz] = out;
        } else {
            st_out[zz] = in;
        }
    }
}

static void random_state(scw_rng_t *rng, const scw_prof_t *p, scw_cstate_t *s)
{
    int edges = scw_ref_edge_count(p);

    memset(s, 0, sizeof(*s));
    for (int j = 0; j < 4; j++) {
        int a = (int)(scw_rng_next(rng) % 16), b = (int)(scw_rng_next(rng) % 16);
        s->min1[j] = a < b ? a : b;
        s->min2[j] = a < b ? b : a;
        s->idx[j] = (scw_rng_next(rng) % 5 == 0) ? 127 : (int)(scw_rng_next(rng) % edges);
        s->parity[j] = (int)(scw_rng_next(rng) & 1);
    }
    for (int e = 0; e < 80; e++) s->sign[e] = (unsigned char)(scw_rng_next(rng) & 1);
}

static void test_update(void)
{
    int z = 40;
    int size = 4 * 24 * z;
    int *post = (int *)malloc(sizeof(int) * size);
    int *d1 = (int *)malloc(sizeof(int) * size);
    int *d2 = (int *)malloc(sizeof(int) * size);
    scw_cstate_t in[40], o1[40], o2[40];
    scw_rng_t rng;
    int mismatches = 0, cases = 0, sat_seen[2] = {0, 0};

    scw_rng_seed(&rng, SEED_UPDATE);
    for (int index = 0; index < 4; index++) {
        scw_prof_t p;
        scw_ref_prof_reference(index, z, &p);
        for (int trial = 0; trial < 400; trial++) {
            int proc = (int)(scw_rng_next(&rng) % 4);
            int valid = scw_rng_next(&rng) % 8 != 0;
            int skip = scw_rng_next(&rng) % 8 == 0;
            int iters = 1 + (int)(scw_rng_next(&rng) % 4);
            int f = (int)(scw_rng_next(&rng) % 4);
            int mb1 = scw_rng_next(&rng) % 4 == 0;
            int mb2 = mb1 || scw_rng_next(&rng) % 4 == 0;
            int mb3 = mb2 || scw_rng_next(&rng) % 4 == 0;
            int range = trial % 3 == 0 ? 20 : 127;
            int s1, s2;

            for (int i = 0; i < size; i++) {
                post[i] = (int)(scw_rng_next(&rng) % (2 * range + 1)) - range;
                if (trial % 7 == 0) post[i] = abs(post[i]);
            }
            for (int zz = 0; zz < z; zz++) random_state(&rng, &p, &in[zz]);
            scw_ref_update(&p, z, proc, valid, skip, iters, f, mb1, mb2, mb3, post, in, o1, d1, &s1);
            plain_update(&p, z, proc, valid, skip, iters, f, mb1, mb2, mb3, post, in, o2, d2, &s2);
            cases++;
            sat_seen[s1 != 0]++;
            if (s1 != s2 || memcmp(d1, d2, sizeof(int) * size)) mismatches++;
            else
                for (int zz = 0; zz < z; zz++) {
                    int same = 1;
                    for (int j = 0; j < p.rows; j++)
                        same &= o1[zz].min1[j] == o2[zz].min1[j] && o1[zz].min2[j] == o2[zz].min2[j] &&
                                o1[zz].idx[j] == o2[zz].idx[j] && o1[zz].parity[j] == o2[zz].parity[j];
                    same &= !memcmp(o1[zz].sign, o2[zz].sign, 80);
                    if (!same) {
                        mismatches++;
                        break;
                    }
                }
        }
    }
    snprintf(detail, sizeof(detail), "%d cases, %d mismatches, satisfied %d of them", cases,
             mismatches, sat_seen[1]);
    scw_check(&result, mismatches == 0 && sat_seen[1] > 0, "update matches plain arithmetic", detail);
    free(post);
    free(d1);
    free(d2);
}

/* ========================================================================== */
/* Window schedule against a plain reading                                    */
/* ========================================================================== */

/* Processor i updates row block u - 3i - 1 in slot u, reading positions r to
   r-3, and the deltas of slot u reach the posteriors in slot u + 3, summed
   per position and limited once. Large LLRs make the limit bite. */
/* One slot of a window run: row block u enters while u < total, idle
   slots follow to drain the window. True when a row block below total
   leaves. */
static int window_slot(scw_win_t *win, const scw_desc_t *desc, const int *entry, int total,
                       int size, int u, scw_exit_t *out)
{
    scw_tag_t tag;
    scw_desc_t d;
    memset(&tag, 0, sizeof(tag));
    memset(&d, 0, sizeof(d));
    if (u < total) {
        tag.valid = 1;
        d = desc[u];
    }
    return scw_win_step(win, &tag, &d, u < total ? entry + (size_t)u * size : NULL, NULL, NULL, out) &&
           out->number < total;
}

static void test_window(void)
{
    const int z = 40, n_proc = 4, total = 48;
    const int size = 24 * z;
    const int slots = total + 3 * n_proc + 5;
    scw_prof_t p;
    scw_win_t *win = scw_win_new(z, n_proc, 0);
    scw_rng_t rng;
    int *entry = (int *)malloc(sizeof(int) * (size_t)total * size);
    int *post = (int *)malloc(sizeof(int) * (size_t)total * size);
    int *sum = (int *)calloc((size_t)total * size, sizeof(int));
    int *clamp_each = (int *)malloc(sizeof(int) * (size_t)total * size);
    int *delta = (int *)malloc(sizeof(int) * (size_t)slots * n_proc * 4 * size);
    int *read = (int *)malloc(sizeof(int) * 4 * (size_t)size);
    int *hist = (int *)malloc(sizeof(int) * (size_t)total);
    scw_cstate_t *state = (scw_cstate_t *)calloc((size_t)total * z, sizeof(scw_cstate_t));
    scw_cstate_t *next = (scw_cstate_t *)calloc((size_t)z, sizeof(scw_cstate_t));
    scw_desc_t *desc = (scw_desc_t *)calloc((size_t)total, sizeof(scw_desc_t));
    long long row_of[64][16];
    int bad = 0, exits = 0, shared = 0, differs = 0;

    scw_rng_seed(&rng, SEED_UPDATE + 7);
    scw_ref_prof_reference(2, z, &p);
    scw_win_set_prof(win, 0, &p);

    /* Positions and descriptors, a chain starting at 0 and at 20 */
    for (int t = 0; t < total; t++) {
        int c = t < 20 ? t : t - 20;
        desc[t].valid = 1;
        desc[t].skip = t == 33;
        desc[t].mask_b1 = c == 0;
        desc[t].mask_b2 = c <= 1;
        desc[t].mask_b3 = c <= 2;
        desc[t].iters = t % 5 == 0 ? 2 : n_proc;
        desc[t].offset = t % 3;
        hist[t] = n_proc;
        for (int b = 0; b < size; b++) {
            int v = (int)(scw_rng_next(&rng) % 255) - 127;
            if (scw_rng_next(&rng) % 4) v = v < 0 ? -120 : 120;
            entry[(size_t)t * size + b] = v;
            post[(size_t)t * size + b] = v;
            clamp_each[(size_t)t * size + b] = v;
        }
    }

    /* Plain schedule */
    for (int u = 0; u < slots; u++) {
        if (u >= 3)
            for (int i = 0; i < n_proc; i++) {
                long long r = row_of[(u - 3) % 64][i];
                if (r < 0) continue;
                for (int m = 0; m < 4; m++) {
                    long long q = r - m;
                    const int *d = delta + ((size_t)((u - 3) * n_proc + i) * 4 + m) * size;
                    if (q < 0 || q >= total) continue;
                    for (int b = 0; b < size; b++) {
                        int *ce = &clamp_each[(size_t)q * size + b];
                        sum[(size_t)q * size + b] += d[b];
                        if (d[b]) *ce = *ce + d[b] > 127 ? 127 : *ce + d[b] < -127 ? -127 : *ce + d[b];
                    }
                }
                if (i + 1 < n_proc && row_of[(u - 3) % 64][i + 1] == r - 3 && r - 3 >= 0) shared++;
            }
        for (int q = 0; q < total; q++)
            for (int b = 0; b < size; b++) {
                int *v = &post[(size_t)q * size + b];
                int s = sum[(size_t)q * size + b];
                if (!s) continue;
                *v = *v + s > 127 ? 127 : *v + s < -127 ? -127 : *v + s;
                sum[(size_t)q * size + b] = 0;
            }
        for (int i = 0; i < n_proc; i++) {
            long long r = u - 3 * i - 1;
            int sat;
            row_of[u % 64][i] = -1;
            if (r < 0 || r >= total) continue;
            for (int m = 0; m < 4; m++)
                for (int b = 0; b < size; b++)
                    read[(size_t)m * size + b] = r - m >= 0 ? post[(size_t)(r - m) * size + b] : 0;
            scw_ref_update(&p, z, i, 1, desc[r].skip, desc[r].iters, desc[r].offset, desc[r].mask_b1,
                           desc[r].mask_b2, desc[r].mask_b3, read, state + (size_t)r * z, next,
                           delta + (size_t)(u * n_proc + i) * 4 * size, &sat);
            memcpy(state + (size_t)r * z, next, sizeof(scw_cstate_t) * (size_t)z);
            if (!desc[r].skip && i < desc[r].iters) row_of[u % 64][i] = r;
            if (!desc[r].skip && i < desc[r].iters && sat && hist[r] == n_proc) hist[r] = i;
        }
    }
    for (size_t b = 0; b < (size_t)total * size; b++) differs += post[b] != clamp_each[b];

    /* Window under test */
    for (int u = 0; u < slots; u++) {
        scw_exit_t out;
        if (window_slot(win, desc, entry, total, size, u, &out)) {
            const int *v = post + (size_t)out.number * size;
            int wrong = out.hist_bin != hist[out.number];
            for (int b = 0; b < size; b++) wrong |= out.hard[b] != (v[b] < 0) || out.zero[b] != (v[b] == 0);
            bad += wrong;
            exits++;
        }
    }
    snprintf(detail, sizeof(detail),
             "memory 3, N_PROC %d, %d positions left, %d wrong, %d shared write-backs, %d bits where one "
             "limit per delta would differ", n_proc, exits, bad, shared, differs);
    scw_check(&result, exits == total && bad == 0 && shared > 0 && differs > 0,
              "window schedule and two-delta write-back", detail);

    free(entry);
    free(post);
    free(sum);
    free(clamp_each);
    free(delta);
    free(read);
    free(hist);
    free(state);
    free(next);
    free(desc);
    scw_win_free(win);
}

/* ========================================================================== */
/* Legality causes and lane tables                                            */
/* ========================================================================== */

static int column_degree(const scw_prof_t *p, int c)
{
    int d = 0;
    for (int m = 0; m < 4; m++)
        for (int j = 0; j < p->rows; j++) d += p->nz[m][j][c] != 0;
    return d;
}

/* Adds an entry in a free place of column c, in B1 up to B(memory) */
static void add_entry(scw_prof_t *p, int c)
{
    for (int m = 1; m <= p->memory && m < 4; m++)
        for (int j = 0; j < p->rows; j++)
            if (!p->nz[m][j][c]) {
                p->nz[m][j][c] = 1;
                p->shift[m][j][c] = 5;
                return;
            }
}

static void remove_entry(scw_prof_t *p, int c)
{
    for (int m = 3; m >= 1; m--)
        for (int j = 0; j < p->rows; j++)
            if (p->nz[m][j][c]) {
                p->nz[m][j][c] = 0;
                return;
            }
}

/* First column with the given degree and a free B3 place in a used row */
static int free_b3_column(const scw_prof_t *p, int degree)
{
    for (int c = 0; c < 24; c++)
        for (int j = 0; j < p->rows; j++)
            if (column_degree(p, c) == degree && !p->nz[3][j][c]) return c;
    return -1;
}

static void set_b3(scw_prof_t *p, int c)
{
    for (int j = 0; j < p->rows; j++)
        if (!p->nz[3][j][c]) {
            p->nz[3][j][c] = 1;
            p->shift[3][j][c] = 7;
            return;
        }
}

typedef struct {
    const char *name;
    int         expect;
    int         got;
} load_case_t;

static void load_case(load_case_t *cases, int *n, const char *name, int expect, const scw_prof_t *p, int z)
{
    cases[*n].name = name;
    cases[*n].expect = expect;
    cases[*n].got = scw_ref_load(p, z, NULL);
    (*n)++;
}

static void test_load(void)
{
    int z = 160;
    scw_prof_t ref, ref3, p;
    int c3 = -1, c4 = -1;
    load_case_t cases[32];
    int n = 0, bad = 0;

    scw_ref_prof_reference(0, z, &ref);
    scw_ref_prof_reference(2, z, &ref3);
    for (int c = 0; c < 20; c++) {
        if (column_degree(&ref, c) == 3 && c3 < 0) c3 = c;
        if (column_degree(&ref, c) == 4 && c4 < 0) c4 = c;
    }

    /* Reference profiles */
    for (int index = 0; index < 4; index++) {
        static const char *names[4] = {"reference 5/6 memory 2", "reference 7/8 memory 2",
                                       "reference 5/6 memory 3", "reference 7/8 memory 3"};
        int b3 = 0;
        scw_ref_prof_reference(index, z, &p);
        for (int j = 0; j < 4; j++)
            for (int c = 0; c < 24; c++) b3 += p.nz[3][j][c];
        load_case(cases, &n, names[index], p.memory == 2 + index / 2 && (b3 > 0) == (index >= 2) ? 0 : -1,
                  &p, z);
    }

    /* Memory-2 causes as in release 1.0 */
    p = ref;
    p.rows = 2;
    load_case(cases, &n, "rows 2", 1, &p, z);

    p = ref;
    p.rows = 5;
    load_case(cases, &n, "rows 5", 1, &p, z);

    p = ref;
    remove_entry(&p, c3);
    load_case(cases, &n, "degree 2 column", 2, &p, z);

    p = ref;
    add_entry(&p, c4);
    p.shift[0][0][0] = z;
    load_case(cases, &n, "degree 5 column before shift", 2, &p, z);

    p = ref;
    add_entry(&p, c3);
    load_case(cases, &n, "81 edges", 3, &p, z);

    {
        int k = 24 - ref.rows;
        p = ref;
        p.nz[0][1][k + 1] = 0;
        p.nz[0][3][k + 1] = 1;
        p.shift[0][3][k + 1] = 3;
        load_case(cases, &n, "non-bidiagonal B0 parity",
                  column_degree(&p, k + 1) >= 3 && column_degree(&p, k + 1) <= 4 ? 4 : -1, &p, z);
    }

    p = ref;
    for (int c = 0; c < 24; c++)
        if (p.nz[2][0][c]) {
            p.shift[2][0][c] = z;
            break;
        }
    load_case(cases, &n, "shift equal to Z", 5, &p, z);

    /* Memory field and B3 */
    {
        static const int bad_memory[3] = {0, 1, 4};
        static const char *names[3] = {"memory 0", "memory 1", "memory 4"};
        for (int i = 0; i < 3; i++) {
            p = ref;
            p.memory = bad_memory[i];
            load_case(cases, &n, names[i], 6, &p, z);
        }
    }

    p = ref;
    remove_entry(&p, c3);
    set_b3(&p, c3);
    load_case(cases, &n, "memory 2 with one B3 entry", column_degree(&p, c3) == 3 ? 6 : -1, &p, z);

    {
        scw_prof_t r78;
        scw_ref_prof_reference(1, z, &r78);
        r78.nz[3][3][0] = 1;
        r78.shift[3][3][0] = 1;
        load_case(cases, &n, "memory 2, B3 entry in ignored row 3 at R = 3", 0, &r78, z);
    }

    p = ref;
    p.rows = 5;
    p.memory = 7;
    load_case(cases, &n, "rows 5 and memory 7, rows first", 1, &p, z);

    p = ref;
    p.memory = 3;
    remove_entry(&p, c3);
    load_case(cases, &n, "memory 3 and a degree 2 column, degree first", 2, &p, z);

    p = ref;
    p.memory = 5;
    remove_entry(&p, c3);
    load_case(cases, &n, "memory 5 and a degree 2 column, memory first", 6, &p, z);

    p = ref;
    {
        int c = free_b3_column(&p, 3);
        set_b3(&p, c);
        p.shift[0][0][0] = z;
        load_case(cases, &n, "memory 2 with a B3 entry and shift Z, memory first", c >= 0 ? 6 : -1, &p, z);
    }

    p = ref3;
    {
        int c = free_b3_column(&p, 3);
        set_b3(&p, c);
        load_case(cases, &n, "memory 3 with 81 edges", c >= 0 && scw_ref_edge_count(&p) == 81 ? 3 : -1, &p, z);
    }

    p = ref3;
    {
        int c = free_b3_column(&p, 4);
        set_b3(&p, c);
        load_case(cases, &n, "memory 3 with a degree 5 column", c >= 0 ? 2 : -1, &p, z);
    }

    p = ref3;
    for (int c = 0; c < 24; c++)
        for (int j = 0; j < p.rows; j++)
            if (p.nz[3][j][c]) {
                p.shift[3][j][c] = z;
                c = 24;
                break;
            }
    load_case(cases, &n, "memory 3 with a B3 shift equal to Z", 5, &p, z);

    p = ref3;
    p.memory = 2;
    load_case(cases, &n, "memory 3 profile loaded as memory 2", 6, &p, z);

    for (int i = 0; i < n; i++) {
        snprintf(detail, sizeof(detail), "cause %d, expected %d", cases[i].got, cases[i].expect);
        scw_check(&result, cases[i].got == cases[i].expect, cases[i].name, detail);
    }

    /* Lane tables against the edge order */
    for (int index = 0; index < 4; index++) {
        scw_lane_t lanes[6][16];
        int edge = 0, valid_lanes = 0, b3_lanes = 0;
        scw_ref_prof_reference(index, z, &p);
        scw_ref_load(&p, z, lanes);
        bad = 0;
        for (int c = 0; c < 24; c++) {
            int e = 0;
            for (int m = 0; m < 4; m++)
                for (int j = 0; j < p.rows; j++) {
                    const scw_lane_t *l;
                    if (!p.nz[m][j][c]) continue;
                    l = &lanes[c / 4][4 * (c % 4) + e];
                    if (!l->valid || l->mat != m || l->row != j || l->shift != p.shift[m][j][c] ||
                        l->edge != edge)
                        bad++;
                    e++;
                    edge++;
                }
            for (; e < 4; e++)
                if (lanes[c / 4][4 * (c % 4) + e].valid) bad++;
        }
        for (int g = 0; g < 6; g++)
            for (int l = 0; l < 16; l++) {
                valid_lanes += lanes[g][l].valid;
                b3_lanes += lanes[g][l].valid && lanes[g][l].mat == 3;
            }
        snprintf(detail, sizeof(detail), "profile %d, memory %d, %d edges, %d lanes valid, %d of B3, %d wrong",
                 index, p.memory, edge, valid_lanes, b3_lanes, bad);
        scw_check(&result, bad == 0 && valid_lanes == edge && (b3_lanes > 0) == (p.memory == 3), "lane tables",
                  detail);
    }
}

/* ========================================================================== */
/* Transmit path                                                              */
/* ========================================================================== */

/* Plain PRBS31 and CRC-32 for the checks */
static void plain_prbs(unsigned char *out, int count)
{
    unsigned char s[31];
    for (int i = 0; i < 31; i++) s[i] = 1;
    for (int n = 0; n < count; n++) {
        unsigned char bit = s[30] ^ s[27];
        out[n] = bit;
        for (int i = 30; i > 0; i--) s[i] = s[i - 1];
        s[0] = bit;
    }
}

static uint32_t plain_crc(const unsigned char *bits, int count)
{
    uint32_t c = 0xFFFFFFFFu;
    for (int n = 0; n < count; n++) {
        int top = (int)(c >> 31);
        c <<= 1;
        if (top ^ bits[n]) c ^= 0x04C11DB7u;
    }
    return c;
}

/* Failing checks of one row block: edges of Bm reach position t-m */
static int plain_row_block(const scw_prof_t *p, int z, int t_in_chain, unsigned char *const pos[4])
{
    int fails = 0;
    for (int j = 0; j < p->rows; j++)
        for (int zz = 0; zz < z; zz++) {
            int sum = 0;
            for (int m = 0; m < 4; m++) {
                if (t_in_chain - m < 0) continue;
                for (int c = 0; c < 24; c++)
                    if (p->nz[m][j][c]) sum ^= pos[m][c * z + (zz + p->shift[m][j][c]) % z];
            }
            fails += sum;
        }
    return fails;
}

typedef struct {
    long long  taken;
    uint32_t (*blocks)[32];
    long long  capacity;
} block_log_t;

static void log_block(block_log_t *log, const uint32_t *data)
{
    if (log->taken == log->capacity) {
        log->capacity = log->capacity ? 2 * log->capacity : 1024;
        log->blocks = (uint32_t(*)[32])realloc(log->blocks, sizeof(uint32_t[32]) * (size_t)log->capacity);
    }
    memcpy(log->blocks[log->taken++], data, sizeof(uint32_t[32]));
}

static void random_block(scw_rng_t *rng, uint32_t *data)
{
    for (int i = 0; i < 32; i++) data[i] = (uint32_t)scw_rng_next(rng);
}

/* TX run under two reference profiles, switching between them */
static void test_tx(int z, int index0, int index1)
{
    const int frames = z == 160 ? 70 : 90;
    const long long origin = 200;
    scw_tx_t *tx = scw_tx_new(z);
    scw_prof_t prof[2];
    scw_rng_t rng;
    block_log_t log = {0, NULL, 0};
    unsigned char *prbs = (unsigned char *)malloc((size_t)72 * 4 * z);
    unsigned char *frame_bits = (unsigned char *)malloc((size_t)12 * 24 * z);
    unsigned char *ring[4];
    uint32_t word[32];
    long long framed_blocks = 0;
    int chain_t = 0, last_slot = -1, switches = 0, lasts = 0;
    int bad_checks = 0, bad_oh = 0, bad_crc = 0, bad_term = 0, bad_blocks = 0, bad_n = 0;
    int lasts_m3 = 0, positions_m3 = 0;
    int arm_refusals_ok = 1, arms = 0, positions = 0, bad_level = 0, max_level = 0;
    long long next_free = 0;

    scw_rng_seed(&rng, SEED_TX + (uint64_t)z);
    plain_prbs(prbs, 72 * 4 * z);
    scw_ref_prof_reference(index0, z, &prof[0]);
    scw_ref_prof_reference(index1, z, &prof[1]);
    scw_tx_set_slot(tx, 0, &prof[0], 1);
    scw_tx_set_slot(tx, 1, &prof[1], 1);
    for (int i = 0; i < 4; i++) ring[i] = (unsigned char *)calloc((size_t)24 * z, 1);

    scw_tx_start(tx, origin, 0);
    for (long long cycle = 0; cycle < origin + 72LL * frames; cycle++) {
        scw_tx_status_t st;

        /* Client at about 95 percent of a 37-slot frame */
        if (cycle >= next_free && scw_tx_blocks_taken(tx) - scw_tx_blocks_framed(tx) < 79 &&
            scw_rng_next(&rng) % 100 < 52) {
            random_block(&rng, word);
            scw_tx_block(tx, cycle, word);
            log_block(&log, word);
            next_free = cycle + 1;
        }

        /* FIFO level never leaves 0 to 80, and the client keeps it near full */
        {
            int level = scw_tx_fifo_level(tx, cycle);
            if (level < 0 || level > 80) bad_level++;
            if (level > max_level) max_level = level;
        }

        /* Arms, with refusals first */
        scw_tx_status(tx, cycle, &st);
        if (cycle >= origin && (cycle - origin) % 72 == 5 && !st.pending) {
            int other = st.slot ^ 1;
            int lead = arms == 0 ? 8 : 15;
            if (st.chain_frames + lead < (prof[st.slot].memory == 3 ? 28 : 20)) {
                if (scw_tx_arm(tx, cycle, other, lead)) arm_refusals_ok = 0;
            } else if (arms < 3) {
                if (scw_tx_arm(tx, cycle, st.slot, 9)) arm_refusals_ok = 0;
                if (scw_tx_arm(tx, cycle, other, 7)) arm_refusals_ok = 0;
                if (scw_tx_arm(tx, cycle, other, 16)) arm_refusals_ok = 0;
                if (!scw_tx_arm(tx, cycle, other, lead)) arm_refusals_ok = 0;
                if (scw_tx_arm(tx, cycle, other, 8)) arm_refusals_ok = 0;
                arms++;
            }
        }

        /* Frame checks when its last word has left */
        if (cycle >= origin && (cycle - origin) % 72 == 71) {
            long long first = cycle - 71;
            scw_tx_frame_t info;
            const scw_prof_t *p;
            int k, slot, expected_blocks, memory, crc_first, crc_at;

            for (int w = 0; w < 72; w++) {
                scw_tx_word(tx, first + w, word);
                for (int i = 0; i < 4 * z; i++) {
                    int n = w * 4 * z + i;
                    int bit = (int)((word[i / 32] >> (i % 32)) & 1u);
                    if (n >= 64) bit ^= prbs[n];
                    frame_bits[(w / 6) * 24 * z + (4 * (w % 6) + i / z) * z + i % z] = (unsigned char)bit;
                }
            }
            scw_tx_frame_at(tx, first, &info);

            /* Slot from the AW, overhead fields */
            {
                unsigned long long aw = scw_ref_align_word();
                int ones = 0;
                for (int i = 0; i < 64; i++) ones += frame_bits[i] != ((aw >> i) & 1u);
                slot = ones == 64 ? 1 : 0;
                if (ones != 0 && ones != 64) bad_oh++;
            }
            p = &prof[slot];
            k = 24 - p->rows;
            memory = p->memory;
            crc_first = (12 - 2 * memory) * k * z;
            crc_at = (12 - memory) * k * z - 32;
            if (slot != last_slot) {
                if (last_slot >= 0) switches++;
                if (last_slot >= 0 && chain_t % 12) bad_oh++;
                chain_t = 0;
                for (int i = 0; i < 4; i++) memset(ring[i], 0, (size_t)24 * z);
                last_slot = slot;
            }
            {
                unsigned char *info_bits = (unsigned char *)malloc((size_t)12 * k * z);
                int countdown = 0, map_count = 0, map_ok = 1, slots, last;
                for (int n = 0; n < 12 * k * z; n++)
                    info_bits[n] = frame_bits[(n / (k * z)) * 24 * z + ((n / z) % k) * z + n % z];
                for (int i = 0; i < 4; i++) countdown |= info_bits[67 + i] << i;
                last = info_bits[71];
                if (info_bits[64] != slot || info_bits[65] != info.ann_valid ||
                    (info.ann_valid && info_bits[66] != info.ann_slot) || countdown != info.countdown ||
                    last != (info.ann_valid && countdown == 1))
                    bad_oh++;
                slots = scw_frame_slots(k, z);
                if (last)
                    while (slots > 0 && 512 + 1024 * slots > crc_at) slots--;
                for (int b = 0; b < 38; b++) {
                    int v = b < scw_frame_slots(k, z) ? info_bits[72 + b] : 0;
                    if (v && (b != map_count || b >= slots)) map_ok = 0;
                    map_count += v;
                }
                for (int n = 72 + 38; n < 512; n++) map_ok &= info_bits[n] == 0;
                if (!map_ok || map_count != info.blocks) bad_n++;
                expected_blocks = map_count;

                /* Blocks in order, zero fill and pad */
                for (int b = 0; b < scw_frame_slots(k, z); b++)
                    for (int i = 0; i < 1024; i++) {
                        int bit = info_bits[512 + 1024 * b + i];
                        if (b < expected_blocks) {
                            if (framed_blocks + b >= log.taken ||
                                bit != (int)((log.blocks[framed_blocks + b][i / 32] >> (i % 32)) & 1u)) {
                                bad_blocks++;
                                break;
                            }
                        } else if (bit && (!last || 512 + 1024 * b + i < crc_at)) {
                            bad_blocks++;
                            break;
                        }
                    }
                framed_blocks += expected_blocks;
                for (int n = 512 + 1024 * scw_frame_slots(k, z); n < 12 * k * z; n++)
                    if (info_bits[n] && !(last && n >= crc_at && n < crc_at + 32)) {
                        bad_blocks++;
                        break;
                    }

                if (last) {
                    uint32_t c = plain_crc(info_bits + crc_first, crc_at - crc_first);
                    lasts++;
                    lasts_m3 += memory == 3;
                    for (int i = 0; i < 32; i++)
                        if (info_bits[crc_at + i] != ((c >> (31 - i)) & 1u)) bad_crc++;
                    for (int n = (12 - memory) * k * z; n < 12 * k * z; n++) bad_term += info_bits[n] != 0;
                }
                free(info_bits);
            }

            /* Every row block of the chain */
            for (int pos = 0; pos < 12; pos++) {
                unsigned char *now = ring[3];
                unsigned char *rows[4];
                memcpy(now, frame_bits + (size_t)pos * 24 * z, (size_t)24 * z);
                rows[0] = now;
                rows[1] = ring[0];
                rows[2] = ring[1];
                rows[3] = ring[2];
                bad_checks += plain_row_block(p, z, chain_t, rows) != 0;
                positions++;
                positions_m3 += memory == 3;
                ring[3] = ring[2];
                ring[2] = ring[1];
                ring[1] = ring[0];
                ring[0] = now;
                chain_t++;
            }
        }
    }

    snprintf(detail, sizeof(detail),
             "Z %d, profiles %d and %d, %d positions (%d at memory 3), %d switches, %d last frames (%d at memory 3), "
             "%d failing row blocks",
             z, index0, index1, positions, positions_m3, switches, lasts, lasts_m3, bad_checks);
    scw_check(&result, bad_checks == 0 && switches >= 2 && lasts >= 2 && (positions_m3 > 0) == (lasts_m3 > 0),
              "TX positions satisfy every check", detail);
    snprintf(detail, sizeof(detail), "Z %d, profiles %d and %d, overhead %d, map %d, blocks %d, CRC %d, termination %d",
             z, index0, index1, bad_oh, bad_n, bad_blocks, bad_crc, bad_term);
    scw_check(&result, !bad_oh && !bad_n && !bad_blocks && !bad_crc && !bad_term,
              "TX overhead, blocks, CRC and termination", detail);
    snprintf(detail, sizeof(detail), "Z %d, %d cycles out of range, highest level %d", z, bad_level, max_level);
    scw_check(&result, bad_level == 0 && max_level >= 70, "TX FIFO level", detail);
    snprintf(detail, sizeof(detail), "Z %d, %d arms", z, arms);
    scw_check(&result, arm_refusals_ok && arms >= 2, "TX arm rules", detail);

    for (int i = 0; i < 4; i++) free(ring[i]);
    free(log.blocks);
    free(prbs);
    free(frame_bits);
    scw_tx_free(tx);
}

/* ========================================================================== */
/* Aligner at every bit offset                                                */
/* ========================================================================== */

static void test_align(int z)
{
    int n = 4 * z;
    scw_tx_t *tx = scw_tx_new(z);
    scw_prof_t prof;
    unsigned char *line = (unsigned char *)malloc((size_t)n * 72 * 4);
    int *llr = (int *)malloc(sizeof(int) * n);
    int words = 72 * 4;
    int failures = 0, first_bad = -1;
    uint32_t word[32];

    scw_ref_prof_reference(0, z, &prof);
    scw_tx_set_slot(tx, 0, &prof, 1);
    scw_tx_start(tx, 100, 0);
    for (int w = 0; w < words; w++) {
        scw_tx_word(tx, 100 + w, word);
        for (int i = 0; i < n; i++) line[(size_t)w * n + i] = (unsigned char)((word[i / 32] >> (i % 32)) & 1u);
    }

    for (int offset = 0; offset < n; offset++) {
        scw_rx_t *rx = scw_rx_new(z, 3);
        int locked_at = -1;
        scw_rx_set_slot(rx, 0, &prof, 1);

        /* offset random-looking bits, then the line stream */
        for (int w = 0; w < words && locked_at < 0; w++) {
            scw_rx_status_t st;
            for (int i = 0; i < n; i++) {
                long long at = (long long)w * n + i - offset;
                int bit = at < 0 ? (int)((i * 7 + w * 13) % 3 == 0) : line[at];
                llr[i] = bit ? -20 : 20;
            }
            scw_rx_push(rx, llr, 1);
            scw_rx_status(rx, &st);
            if (st.lock) locked_at = w;
        }
        if (locked_at != 145 || scw_rx_align_offset(rx) != offset ||
            scw_rx_counter(rx, SCW_CNT_LOCK_GAIN) != 1) {
            failures++;
            if (first_bad < 0) first_bad = offset;
        }
        scw_rx_free(rx);
    }
    snprintf(detail, sizeof(detail), "Z %d, %d offsets, %d failed (first %d)", z, n, failures, first_bad);
    scw_check(&result, failures == 0, "aligner locks at every offset", detail);
    free(line);
    free(llr);
    scw_tx_free(tx);
}

/* ========================================================================== */
/* TX to RX through the channel                                               */
/* ========================================================================== */

typedef struct {
    int       z;
    int       n_proc;
    int       frames;
    int       bit_offset;
    int       switches;
    long long dec_word;
    int       dec_iters;
    long long burst_word;
    int       burst_kind;
    int       burst_words;
    int       kill_commit_aw;
    int       prof_index[2];
    double    ebn0;
    long long early_stop_word;
} e2e_cfg_t;

typedef struct {
    long long delivered;
    long long mismatched;
    long long marked;
    long long first_index;
    long long last_index;
    long long gaps;
    long long marked_wrong;
    long long sent;
} e2e_res_t;

static void run_e2e(const e2e_cfg_t *cfg, e2e_res_t *res, scw_rx_t **rx_out)
{
    int z = cfg->z;
    int n = 4 * z;
    long long origin = 100;
    long long cycles = origin + 72LL * cfg->frames;
    scw_tx_t *tx = scw_tx_new(z);
    scw_rx_t *rx = scw_rx_new(z, cfg->n_proc);
    scw_chan_t *ch = scw_chan_new(z, 20.0 / 24.0, cfg->ebn0, SEED_CHANNEL);
    scw_prof_t prof[2];
    scw_rng_t rng;
    block_log_t log = {0, NULL, 0};
    unsigned char *bits = (unsigned char *)calloc((size_t)2 * n, 1);
    int *llr = (int *)malloc(sizeof(int) * n);
    uint32_t word[32];
    long long next_match = 0;
    long long unmatched_marked = 0;
    int arms = 0;

    memset(res, 0, sizeof(*res));
    res->first_index = -1;
    scw_rng_seed(&rng, SEED_TX);
    for (int s = 0; s < 2; s++) {
        scw_ref_prof_reference(cfg->prof_index[s], z, &prof[s]);
        scw_tx_set_slot(tx, s, &prof[s], 1);
        scw_rx_set_slot(rx, s, &prof[s], 1);
    }
    if (cfg->dec_word >= 0) {
        scw_rx_set_dec(rx, cfg->dec_word, cfg->dec_iters, 1);
        scw_rx_set_dec(rx, cfg->dec_word + 72 * 6, cfg->n_proc, 1);
    }
    if (cfg->early_stop_word > 0) scw_rx_write_dec(rx, cfg->early_stop_word, cfg->n_proc, 1, 1);
    scw_tx_start(tx, origin, 0);

    for (long long cycle = 0; cycle < cycles; cycle++) {
        scw_tx_status_t st;
        scw_rx_block_t blk;

        if (scw_tx_blocks_taken(tx) - scw_tx_blocks_framed(tx) < 79 && scw_rng_next(&rng) % 100 < 50) {
            random_block(&rng, word);
            scw_tx_block(tx, cycle, word);
            log_block(&log, word);
        }
        scw_tx_status(tx, cycle, &st);
        if (arms < cfg->switches && !st.pending && st.chain_frames >= 12 && (cycle - origin) % 72 == 3)
            if (scw_tx_arm(tx, cycle, st.slot ^ 1, 8)) arms++;

        /* Line bits shifted by the bit offset */
        if (cycle >= origin) {
            memmove(bits, bits + n, (size_t)n);
            scw_tx_word(tx, cycle, word);
            for (int i = 0; i < n; i++) bits[n + i] = (unsigned char)((word[i / 32] >> (i % 32)) & 1u);
            if (cycle - origin == cfg->burst_word) scw_chan_burst(ch, cfg->burst_kind, cfg->burst_words, 0.0);
            if (cfg->kill_commit_aw && (cycle - origin) % 72 == 0) {
                scw_tx_frame_t info;
                if (!scw_tx_frame_at(tx, cycle, &info) && info.chain_start && info.number > 0)
                    scw_chan_burst(ch, SCW_BURST_ZERO, 1, 0.0);
            }
            {
                int valid = scw_chan_word(ch, bits + n - cfg->bit_offset, llr, NULL);
                scw_rx_push(rx, llr, valid);
            }
        }

        while (scw_rx_pop(rx, &blk)) {
            long long found = -1;
            res->delivered++;
            res->marked += blk.marked;
            for (long long i = next_match; i < log.taken && i < next_match + 400; i++)
                if (!memcmp(log.blocks[i], blk.data, sizeof(blk.data))) {
                    found = i;
                    break;
                }
            /* A marked block may carry errors, an unmarked one never. A
               corrupt marked block stands for at most one sent block, and an
               idle slot delivered marked stands for none. */
            if (found < 0) {
                if (!blk.marked) res->mismatched++;
                else res->marked_wrong++;
                unmatched_marked++;
                continue;
            }
            if (res->first_index >= 0 && found - next_match > unmatched_marked) res->gaps++;
            if (res->first_index < 0) res->first_index = found;
            res->last_index = found;
            next_match = found + 1;
            unmatched_marked = 0;
        }
    }
    res->sent = log.taken;
    free(log.blocks);
    free(bits);
    free(llr);
    scw_tx_free(tx);
    scw_chan_free(ch);
    if (rx_out) *rx_out = rx;
    else scw_rx_free(rx);
}

static void test_e2e(void)
{
    e2e_cfg_t cfg;
    e2e_res_t res;
    scw_rx_t *rx;

    /* Clean run with two switches and an iteration change */
    memset(&cfg, 0, sizeof(cfg));
    cfg.prof_index[1] = 1;
    cfg.z = 40;
    cfg.n_proc = 12;
    cfg.frames = 70;
    cfg.bit_offset = 37;
    cfg.switches = 2;
    cfg.dec_word = 72 * 10;
    cfg.dec_iters = 4;
    cfg.burst_word = -1;
    cfg.ebn0 = EBN0_CLEAN;
    run_e2e(&cfg, &res, &rx);
    snprintf(detail, sizeof(detail),
             "%lld sent, %lld delivered, %lld mismatched, %lld marked, %lld gaps, switches %llu, "
             "unannounced %llu, uncorrectable %llu",
             res.sent, res.delivered, res.mismatched, res.marked, res.gaps,
             scw_rx_counter(rx, SCW_CNT_RX_SWITCHES), scw_rx_counter(rx, SCW_CNT_UNANNOUNCED),
             scw_rx_counter(rx, SCW_CNT_UNCORR_POS));
    scw_check(&result,
              res.delivered >= 60 * 8 && !res.mismatched && !res.marked && !res.gaps &&
                  res.last_index - res.first_index + 1 == res.delivered &&
                  scw_rx_counter(rx, SCW_CNT_RX_SWITCHES) == 2 && scw_rx_counter(rx, SCW_CNT_UNANNOUNCED) == 0 &&
                  scw_rx_counter(rx, SCW_CNT_UNCORR_POS) == 0 && scw_rx_counter(rx, SCW_CNT_LOCK_GAIN) == 1,
              "end to end with switches and an iteration change", detail);
    {
        unsigned long long bins = 0;
        for (int b = 0; b <= 12; b++) bins += scw_rx_hist(rx, b);
        snprintf(detail, sizeof(detail), "decoded %llu bits, %llu row blocks in the histogram, %llu unsatisfied",
                 scw_rx_counter(rx, SCW_CNT_DEC), bins, scw_rx_hist(rx, 12));
        scw_check(&result, bins > 0 && scw_rx_counter(rx, SCW_CNT_DEC) == (bins + 2) * 24 * 40 &&
                               scw_rx_hist(rx, 12) == 0,
                  "counters and histogram", detail);
    }
    scw_rx_free(rx);

    /* Reduced processor count, and the full circulant size */
    for (int variant = 0; variant < 2; variant++) {
        e2e_cfg_t other = cfg;
        other.n_proc = variant ? 12 : 3;
        other.z = variant ? 160 : 40;
        other.frames = variant ? 40 : 70;
        other.bit_offset = variant ? 611 : 5;
        other.dec_word = -1;
        other.switches = 1;
        other.ebn0 = variant ? EBN0_CLEAN : EBN0_CLEAN_REDUCED;
        run_e2e(&other, &res, &rx);
        snprintf(detail, sizeof(detail),
                 "Z %d, N_PROC %d, %.1f dB, %lld delivered, %lld mismatched, %lld marked, %lld gaps, switches %llu, "
                 "unannounced %llu",
                 other.z, other.n_proc, other.ebn0, res.delivered, res.mismatched, res.marked, res.gaps,
                 scw_rx_counter(rx, SCW_CNT_RX_SWITCHES), scw_rx_counter(rx, SCW_CNT_UNANNOUNCED));
        scw_check(&result,
                  res.delivered >= (other.frames - 10) * (variant ? 36 : 8) && !res.mismatched && !res.marked &&
                      !res.gaps && scw_rx_counter(rx, SCW_CNT_RX_SWITCHES) == 1 &&
                      scw_rx_counter(rx, SCW_CNT_UNANNOUNCED) == 0,
                  "end to end at another build size", detail);
        scw_rx_free(rx);
    }

    /* Switches whose first new-chain AW is lost: the arm names the slot */
    cfg.kill_commit_aw = 1;
    run_e2e(&cfg, &res, &rx);
    snprintf(detail, sizeof(detail),
             "%lld delivered, %lld mismatched, %lld gaps, switches %llu, unannounced %llu, AW misses %llu",
             res.delivered, res.mismatched, res.gaps, scw_rx_counter(rx, SCW_CNT_RX_SWITCHES),
             scw_rx_counter(rx, SCW_CNT_UNANNOUNCED), scw_rx_counter(rx, SCW_CNT_AW_MISS));
    scw_check(&result,
              res.delivered >= 60 * 8 && !res.mismatched && !res.gaps &&
                  scw_rx_counter(rx, SCW_CNT_RX_SWITCHES) == 2 && scw_rx_counter(rx, SCW_CNT_UNANNOUNCED) == 0 &&
                  scw_rx_counter(rx, SCW_CNT_AW_MISS) == 2,
              "switches with the commit frame's AW lost", detail);
    scw_rx_free(rx);
    cfg.kill_commit_aw = 0;

    /* Loss of lock by a zero-LLR burst of four frames, one gap at relock */
    cfg.switches = 0;
    cfg.dec_word = -1;
    cfg.burst_word = 72 * 20 + 30;
    cfg.burst_kind = SCW_BURST_ZERO;
    cfg.burst_words = 72 * 4;
    run_e2e(&cfg, &res, &rx);
    snprintf(detail, sizeof(detail),
             "%lld delivered, %lld mismatched, %lld gaps, losses %llu, gains %llu",
             res.delivered, res.mismatched, res.gaps,
             scw_rx_counter(rx, SCW_CNT_LOCK_LOSS), scw_rx_counter(rx, SCW_CNT_LOCK_GAIN));
    scw_check(&result,
              !res.mismatched && res.gaps == 1 && scw_rx_counter(rx, SCW_CNT_LOCK_LOSS) == 1 &&
                  scw_rx_counter(rx, SCW_CNT_LOCK_GAIN) == 2 && res.delivered >= 40 * 8,
              "loss of lock and relock", detail);
    scw_rx_free(rx);

    /* Input gap of one position: nothing lost, bad blocks marked */
    cfg.burst_word = 72 * 20 + 12;
    cfg.burst_kind = SCW_BURST_GAP;
    cfg.burst_words = 6;
    run_e2e(&cfg, &res, &rx);
    snprintf(detail, sizeof(detail),
             "%lld delivered, %lld unmarked wrong, %lld marked, %lld marked wrong, %lld gaps, gap words %llu, "
             "uncorrectable %llu",
             res.delivered, res.mismatched, res.marked, res.marked_wrong, res.gaps,
             scw_rx_counter(rx, SCW_CNT_GAP_WORDS), scw_rx_counter(rx, SCW_CNT_UNCORR_POS));
    scw_check(&result,
              !res.mismatched && !res.gaps && scw_rx_counter(rx, SCW_CNT_GAP_WORDS) == 6 &&
                  scw_rx_counter(rx, SCW_CNT_LOCK_LOSS) == 0 && res.delivered >= 60 * 8,
              "input gap of one position", detail);
    scw_rx_free(rx);

    /* Zero-LLR bursts over the overhead: erased valid bits select their
       slots, so nothing is lost and every block of the frame is marked */
    for (int variant = 0; variant < 2; variant++) {
        cfg.bit_offset = 0;
        cfg.burst_word = 72 * 20;
        cfg.burst_kind = SCW_BURST_ZERO;
        cfg.burst_words = variant ? 9 : 6;
        run_e2e(&cfg, &res, &rx);
        snprintf(detail, sizeof(detail),
                 "%d words, %lld delivered, %lld unmarked wrong, %lld marked, %lld marked wrong, %lld gaps, "
                 "uncorrectable %llu",
                 cfg.burst_words, res.delivered, res.mismatched, res.marked, res.marked_wrong, res.gaps,
                 scw_rx_counter(rx, SCW_CNT_UNCORR_POS));
        scw_check(&result,
                  !res.mismatched && !res.gaps && res.marked >= 8 && res.marked_wrong >= 1 &&
                      scw_rx_counter(rx, SCW_CNT_UNCORR_POS) >= 1 && res.delivered >= 60 * 8,
                  variant ? "zero burst over positions 0 and 1" : "zero burst over position 0", detail);
        scw_rx_free(rx);
    }

    /* Memory 2 to 3 and back at the reconfiguration level, both rates and
       both directions first, then with the first AW of each new chain lost */
    for (int variant = 0; variant < 4; variant++) {
        static const int pairs[4][2] = {{0, 2}, {3, 1}, {2, 0}, {1, 3}};
        memset(&cfg, 0, sizeof(cfg));
        cfg.z = 40;
        cfg.n_proc = 12;
        cfg.frames = 95;
        cfg.bit_offset = 19 + variant;
        cfg.switches = 3;
        cfg.dec_word = -1;
        cfg.burst_word = -1;
        cfg.kill_commit_aw = variant >= 2;
        cfg.prof_index[0] = pairs[variant][0];
        cfg.prof_index[1] = pairs[variant][1];
        cfg.ebn0 = EBN0_CLEAN;
        run_e2e(&cfg, &res, &rx);
        snprintf(detail, sizeof(detail),
                 "profiles %d and %d%s, %lld sent, %lld delivered, %lld mismatched, %lld marked, %lld gaps, "
                 "switches %llu, unannounced %llu, uncorrectable %llu, AW misses %llu",
                 cfg.prof_index[0], cfg.prof_index[1], cfg.kill_commit_aw ? ", new-chain AW lost" : "", res.sent,
                 res.delivered, res.mismatched, res.marked, res.gaps, scw_rx_counter(rx, SCW_CNT_RX_SWITCHES),
                 scw_rx_counter(rx, SCW_CNT_UNANNOUNCED), scw_rx_counter(rx, SCW_CNT_UNCORR_POS),
                 scw_rx_counter(rx, SCW_CNT_AW_MISS));
        if (!cfg.kill_commit_aw) {
            scw_check(&result,
                      res.delivered >= 80 * 8 && !res.mismatched && !res.marked && !res.gaps &&
                          res.last_index - res.first_index + 1 == res.delivered &&
                          scw_rx_counter(rx, SCW_CNT_RX_SWITCHES) == 3 &&
                          scw_rx_counter(rx, SCW_CNT_UNANNOUNCED) == 0 && scw_rx_counter(rx, SCW_CNT_UNCORR_POS) == 0 &&
                          scw_rx_counter(rx, SCW_CNT_AW_MISS) == 0,
                      "switches between memory 2 and 3 error-free with no block lost", detail);
        } else {
            scw_check(&result,
                      res.delivered >= 80 * 8 && !res.mismatched && !res.gaps &&
                          scw_rx_counter(rx, SCW_CNT_RX_SWITCHES) == 3 &&
                          scw_rx_counter(rx, SCW_CNT_UNANNOUNCED) == 0 && scw_rx_counter(rx, SCW_CNT_AW_MISS) == 3,
                      "switches between memory 2 and 3 with the commit frame's AW lost", detail);
            scw_check(&result, !res.marked && scw_rx_counter(rx, SCW_CNT_UNCORR_POS) == 0,
                      "no block marked after the first word of a chain is erased", detail);
        }
        scw_rx_free(rx);
    }
}

/* ========================================================================== */
/* One word of a mid-chain position erased                                    */
/* ========================================================================== */

static void test_word_erasure(void)
{
    static const int cases[2][2] = {{0, 3}, {1, 4}};

    for (int variant = 0; variant < 4; variant++) {
        int index = cases[variant & 1][0];
        int word = cases[variant & 1][1];
        e2e_cfg_t cfg;
        e2e_res_t res;
        scw_rx_t *rx;

        /* Word 3 or 4 of position 6 of frame 20, on a line with no bit
           offset so that the erased word holds exactly four columns */
        memset(&cfg, 0, sizeof(cfg));
        cfg.z = variant < 2 ? 40 : 160;
        cfg.n_proc = 12;
        cfg.frames = variant < 2 ? 40 : 30;
        cfg.prof_index[0] = index;
        cfg.prof_index[1] = index;
        cfg.dec_word = -1;
        cfg.burst_word = 72 * 20 + 6 * 6 + word;
        cfg.burst_kind = SCW_BURST_ZERO;
        cfg.burst_words = 1;
        cfg.ebn0 = EBN0_CLEAN;
        run_e2e(&cfg, &res, &rx);
        snprintf(detail, sizeof(detail),
                 "profile %d, Z %d, word %d (columns %d to %d) of one position, %.1f dB, %lld delivered, "
                 "%lld mismatched, %lld marked, %lld marked wrong, %lld gaps, uncorrectable %llu",
                 index, cfg.z, word, 4 * word, 4 * word + 3, cfg.ebn0, res.delivered, res.mismatched,
                 res.marked, res.marked_wrong, res.gaps, scw_rx_counter(rx, SCW_CNT_UNCORR_POS));
        scw_check(&result, !res.mismatched && !res.gaps && res.delivered >= (cfg.frames - 10) * 8,
                  "one erased word in mid-chain loses no block", detail);
        scw_check_known(&result, !res.marked && scw_rx_counter(rx, SCW_CNT_UNCORR_POS) == 0,
                        "one erased word in mid-chain is decoded", detail,
                        "the memory-2 reference profiles hold a protograph stopping set in that word, "
                        "columns 13 to 15 at rate 5/6 and 17 and 19 at rate 7/8");
        scw_rx_free(rx);
    }
}

/* ========================================================================== */
/* TX reset in a loopback                                                     */
/* ========================================================================== */

/* The TX path goes into reset 2 words into frame H and stays there, so the
   receive side sees gap words and drops lock at the fourth AW check after
   H. Frame L = H - 1 must leave whole, and of H only the first block that
   ends in position 0 can leave (Interface Specification, section 4.3). A
   block of L may leave marked when it has a bit in positions 12-2M to 11,
   because row blocks 12-M to 11 of L also cover the positions that lose
   the row blocks of H. */
typedef struct {
    long long frame_number;
    int       block;
    int       marked;
    long long delivery;
} out_record_t;

static void test_tx_reset_cut(void)
{
    static const int cases[4][2] = {{40, 2}, {40, 0}, {160, 2}, {160, 0}};

    for (int variant = 0; variant < 4; variant++) {
        const int z = cases[variant][0];
        const int index = cases[variant][1];
        const int frame_h = 20;
        const long long origin = 100;
        const long long reset = origin + 72LL * frame_h + 2;
        const long long cycles = reset + 72LL * 8;
        const long long closing_h = origin + 72LL * frame_h + 1;
        int n = 4 * z;
        scw_tx_t *tx = scw_tx_new(z);
        scw_rx_t *rx = scw_rx_new(z, 12);
        scw_chan_t *ch = scw_chan_new(z, 20.0 / 24.0, EBN0_CLEAN, SEED_CHANNEL);
        scw_prof_t prof;
        scw_rng_t rng;
        block_log_t log = {0, NULL, 0};
        unsigned char *bits = (unsigned char *)calloc((size_t)n, 1);
        int *llr = (int *)malloc(sizeof(int) * n);
        out_record_t *out = (out_record_t *)malloc(sizeof(out_record_t) * 4096);
        uint32_t word[32];
        int frame_l_blocks = -1;
        long long count = 0, next_match = 0, first_found = -1, unmatched_marked = 0;
        long long mismatched = 0, gaps = 0, of_l = 0, of_h = 0, beyond = 0, marked_early = 0, late = 0;
        long long lock_loss = -1, frame_h_rx = -1;
        int h_first_block = -1;
        int k, marked_from;
        scw_rx_block_t blk;

        scw_rng_seed(&rng, SEED_TX);
        scw_ref_prof_reference(index, z, &prof);
        k = SCW_COLS - prof.rows;
        marked_from = SCW_POS_PER_FRAME - 2 * (prof.memory == 3 ? 3 : 2);
        scw_tx_set_slot(tx, 0, &prof, 1);
        scw_rx_set_slot(rx, 0, &prof, 1);
        scw_tx_start(tx, origin, 0);

        for (long long cycle = 0; cycle < cycles; cycle++) {
            int valid = 0;

            if (cycle == reset) scw_tx_reset(tx);
            if (cycle < reset && scw_tx_blocks_taken(tx) - scw_tx_blocks_framed(tx) < 79 &&
                scw_rng_next(&rng) % 100 < 50) {
                random_block(&rng, word);
                scw_tx_block(tx, cycle, word);
                log_block(&log, word);
            }
            if (cycle < origin) continue;

            /* Line word, or a gap word while the TX path is in reset */
            if (cycle == origin + 72LL * (frame_h - 1)) {
                scw_tx_frame_t info;
                if (!scw_tx_frame_at(tx, cycle, &info)) frame_l_blocks = info.blocks;
            }
            if (scw_tx_word(tx, cycle, word)) {
                for (int i = 0; i < n; i++) bits[i] = (unsigned char)((word[i / 32] >> (i % 32)) & 1u);
                valid = scw_chan_word(ch, bits, llr, NULL);
            } else {
                memset(llr, 0, sizeof(int) * n);
            }
            scw_rx_push_at(rx, cycle, llr, valid);
            if (cycle == cycles - 1) scw_rx_drain(rx);

            while (scw_rx_pop(rx, &blk) && count < 4096) {
                long long found = -1;
                out[count].frame_number = blk.frame_number;
                out[count].block = blk.block;
                out[count].marked = blk.marked;
                out[count].delivery = blk.delivery;
                count++;
                for (long long i = next_match; i < log.taken && i < next_match + 400; i++)
                    if (!memcmp(log.blocks[i], blk.data, sizeof(blk.data))) {
                        found = i;
                        break;
                    }
                /* A corrupt marked block stands for at most one sent block */
                if (found < 0) {
                    if (!blk.marked) mismatched++;
                    unmatched_marked++;
                    continue;
                }
                if (first_found >= 0 && found - next_match > unmatched_marked) gaps++;
                if (first_found < 0) first_found = found;
                next_match = found + 1;
                unmatched_marked = 0;
            }
        }

        /* Frame H as the receive side numbers it, and the lock loss */
        for (long long f = 0; f < scw_rx_frames_entered(rx); f++) {
            scw_rx_frame_info_t info;
            if (!scw_rx_frame_info(rx, f, &info) && info.closing_cycle == closing_h) frame_h_rx = f;
        }
        for (long long c = reset; c < cycles; c++)
            if (scw_rx_errors_between(rx, c, c) & (1u << SCW_ERR_LOCK_LOSS)) {
                lock_loss = c - 6;
                break;
            }

        /* Blocks of L, of H and after H, markers before positions 12-M of
           L, and the cut at lock loss + 7 */
        for (long long i = 0; i < count; i++) {
            int last_pos = (SCW_OH_BITS + SCW_BLOCK_BITS * out[i].block + SCW_BLOCK_BITS - 1) / (k * z);
            if (out[i].frame_number == frame_h_rx - 1) of_l++;
            if (out[i].frame_number == frame_h_rx && of_h++ == 0) h_first_block = out[i].block;
            if (out[i].frame_number > frame_h_rx) beyond++;
            if (out[i].marked && (out[i].frame_number < frame_h_rx - 1 ||
                                  (out[i].frame_number == frame_h_rx - 1 && last_pos < marked_from)))
                marked_early++;
            if (out[i].delivery > lock_loss + 7) late++;
        }
        snprintf(detail, sizeof(detail),
                 "Z %d, profile %d, lock lost at A + %lld, L %lld of %d blocks out, H %lld out "
                 "(first block %d), %lld after H, %lld gaps, %lld unmarked wrong, %lld marked before position %d, "
                 "%lld after the cut",
                 z, index, lock_loss - closing_h, of_l, frame_l_blocks, of_h, h_first_block, beyond, gaps,
                 mismatched, marked_early, marked_from, late);
        scw_check(&result,
                  frame_h_rx > 0 && lock_loss == closing_h + 288 && of_l == frame_l_blocks &&
                      frame_l_blocks > 0 && of_h == (z == 160 ? 1 : 0) && (of_h == 0 || h_first_block == 0) &&
                      !beyond && !gaps && !mismatched && !marked_early && !late &&
                      scw_rx_counter(rx, SCW_CNT_LOCK_LOSS) == 1,
                  "TX reset in frame H leaves L whole and loses H but its reset window", detail);

        free(out);
        free(log.blocks);
        free(bits);
        free(llr);
        scw_tx_free(tx);
        scw_rx_free(rx);
        scw_chan_free(ch);
    }
}

/* ========================================================================== */
/* Counter snapshots                                                          */
/* ========================================================================== */

static void test_snapshot(void)
{
    scw_rx_t *rx = scw_rx_new(40, 12);
    int llr[160];
    unsigned long long got[4];
    e2e_cfg_t cfg;
    e2e_res_t res;
    unsigned long long live_bins = 0, snap_bins = 0;
    int bins_equal = 1;

    /* Gap words at cycles 100 to 109 count at 101 to 110 */
    memset(llr, 0, sizeof(llr));
    for (long long c = 100; c < 110; c++) scw_rx_push_at(rx, c, llr, 0);
    scw_rx_snapshot(rx, 105, 1);
    scw_rx_snapshot(rx, 108, 0);
    scw_rx_count_at(rx, SCW_CNT_RX_BLOCKS, 107, 1);
    scw_rx_count_at(rx, SCW_CNT_RX_BLOCKS, 108, 1);
    got[0] = scw_rx_snap_counter(rx, 0, SCW_CNT_GAP_WORDS);
    got[1] = scw_rx_snap_counter(rx, 1, SCW_CNT_GAP_WORDS);
    got[2] = scw_rx_snap_counter(rx, -1, SCW_CNT_RX_BLOCKS);

    /* A reset from cycle 108 keeps the counts of 108 and drops later ones */
    scw_rx_reset_at(rx, 108);
    scw_rx_snapshot(rx, 1000, 0);
    got[3] = scw_rx_snap_counter(rx, -1, SCW_CNT_GAP_WORDS);
    snprintf(detail, sizeof(detail), "gap words %llu, %llu and %llu (expected 4, 3 and 4), blocks %llu (expected 1)",
             got[0], got[1], got[3], got[2]);
    scw_check(&result, got[0] == 4 && got[1] == 3 && got[2] == 1 && got[3] == 4,
              "snapshot cut, clear and reset", detail);
    scw_rx_free(rx);

    /* A snapshot after the run holds every timed count */
    memset(&cfg, 0, sizeof(cfg));
    cfg.prof_index[1] = 1;
    cfg.z = 40;
    cfg.n_proc = 12;
    cfg.frames = 30;
    cfg.bit_offset = 11;
    cfg.dec_word = -1;
    cfg.burst_word = 72 * 12 + 30;
    cfg.burst_kind = SCW_BURST_GAP;
    cfg.burst_words = 6;
    cfg.ebn0 = EBN0_CHAIN_56;
    run_e2e(&cfg, &res, &rx);
    scw_rx_snapshot(rx, 1LL << 40, 0);
    for (int b = 0; b <= 12; b++) {
        live_bins += scw_rx_hist(rx, b);
        snap_bins += scw_rx_snap_hist(rx, -1, b);
        if (scw_rx_hist(rx, b) != scw_rx_snap_hist(rx, -1, b)) bins_equal = 0;
    }
    for (int w = SCW_CNT_CORR; w <= SCW_CNT_UNANNOUNCED; w++)
        if (scw_rx_counter(rx, w) != scw_rx_snap_counter(rx, -1, w)) bins_equal = 0;
    snprintf(detail, sizeof(detail), "%llu row blocks live, %llu in the snapshot, uncorrectable %llu and %llu",
             live_bins, snap_bins, scw_rx_counter(rx, SCW_CNT_UNCORR_POS),
             scw_rx_snap_counter(rx, -1, SCW_CNT_UNCORR_POS));
    scw_check(&result, bins_equal && live_bins > 0, "timed counts add up to the live counters", detail);
    scw_rx_free(rx);
}

/* ========================================================================== */
/* Early stopping                                                             */
/* ========================================================================== */

/* Row block of one check with six edges in B0 columns 0 to 5 at Z = 1. The
   received state gives e +5 and every other edge +1, as in the failing case
   of the early-stopping review: e (L +2), f (L +4) and four g (L +40). */
static void test_stop_update(void)
{
    scw_prof_t p;
    scw_cstate_t in, out;
    int post[4 * 24], delta[4 * 24];
    int sat, sat_after, moved = 0, ok = 1;

    memset(&p, 0, sizeof(p));
    p.memory = 2;
    p.rows = 3;
    for (int c = 0; c < 6; c++) p.nz[0][0][c] = 1;
    scw_ref_zero_state(&in);
    in.min1[0] = 2;
    in.min2[0] = 6;
    in.idx[0] = 0;
    memset(post, 0, sizeof(post));
    post[0] = 2;
    post[1] = 4;
    for (int c = 2; c < 6; c++) post[c] = 40;
    ok &= scw_ref_msg(&p, &in, 0, 0, 0, 1) == 5 && scw_ref_msg(&p, &in, 0, 0, 1, 1) == 1;

    /* Without the stop the update breaks the check it has just found satisfied */
    scw_ref_update_stop(&p, 1, 5, 0, 1, 0, 0, 0, post, &in, &out, delta, &sat);
    ok &= sat == 1 && delta[0] == -3 && delta[1] == -3;
    for (int c = 0; c < 6; c++) post[c] += delta[c];
    scw_ref_update_stop(&p, 1, 6, 0, 1, 0, 0, 0, post, &out, &out, delta, &sat_after);
    ok &= post[0] == -1 && sat_after == 0;

    /* With the stop armed nothing is written back */
    post[0] = 2;
    post[1] = 4;
    scw_ref_update_stop(&p, 1, 5, 1, 1, 0, 0, 0, post, &in, &out, delta, &sat);
    for (int b = 0; b < 4 * 24; b++) moved += delta[b] != 0;
    ok &= sat == 1 && moved == 0;
    snprintf(detail, sizeof(detail), "first update sends %+d to e, check after it %s, %d deltas when stopped",
             -3, sat_after ? "satisfied" : "failing", moved);
    scw_check(&result, ok, "stopping processor writes nothing back (review case)", detail);
}

typedef struct {
    int hist;
    int stop_proc;
    int reads;
    int updates;
} plain_record_t;

/* Window with early stopping against a plain reading of the stop rule. The
   plain reading always runs the full update and then throws it away at a
   stop. Entries are the all-zero codeword with some weak and some wrong
   LLRs, so row blocks become satisfied at different processors. */
static void stop_window(int iters_low, int wrong_percent, int stops_at[16], int *bad_out,
                        long long *reads_out, long long *updates_out, int *exits_out)
{
    const int z = 40, n_proc = 12, total = 60;
    const int size = 24 * z;
    const int slots = total + 3 * n_proc + 5;
    scw_prof_t p;
    scw_win_t *win = scw_win_new(z, n_proc, 0);
    scw_rng_t rng;
    int *entry = (int *)malloc(sizeof(int) * (size_t)total * size);
    int *post = (int *)malloc(sizeof(int) * (size_t)total * size);
    int *sum = (int *)calloc((size_t)total * size, sizeof(int));
    int *delta = (int *)malloc(sizeof(int) * (size_t)slots * n_proc * 4 * size);
    int *read = (int *)malloc(sizeof(int) * 4 * (size_t)size);
    long long *row_of = (long long *)malloc(sizeof(long long) * (size_t)slots * n_proc);
    plain_record_t *rec = (plain_record_t *)calloc((size_t)total, sizeof(plain_record_t));
    int *prev_sat = (int *)calloc((size_t)total, sizeof(int));
    int *stop = (int *)calloc((size_t)total, sizeof(int));
    scw_cstate_t *state = (scw_cstate_t *)calloc((size_t)total * z, sizeof(scw_cstate_t));
    scw_cstate_t *next = (scw_cstate_t *)calloc((size_t)z, sizeof(scw_cstate_t));
    scw_desc_t *desc = (scw_desc_t *)calloc((size_t)total, sizeof(scw_desc_t));
    int bad = 0, exits = 0;

    scw_rng_seed(&rng, SEED_UPDATE + 11 + (uint64_t)wrong_percent);
    scw_ref_prof_reference(2, z, &p);
    scw_win_set_prof(win, 0, &p);
    for (int t = 0; t < total; t++) {
        desc[t].valid = 1;
        desc[t].skip = t == 41;
        desc[t].mask_b1 = t == 0;
        desc[t].mask_b2 = t <= 1;
        desc[t].mask_b3 = t <= 2;
        desc[t].iters = iters_low && t % 4 == 1 ? 5 : n_proc;
        desc[t].offset = 1;
        desc[t].early_stop = t % 7 != 3;
        rec[t].hist = n_proc;
        rec[t].stop_proc = -1;
        for (int b = 0; b < size; b++) {
            int v = 8 + (int)(scw_rng_next(&rng) % 24);
            if ((int)(scw_rng_next(&rng) % 1000) < wrong_percent * 10) v = -(int)(scw_rng_next(&rng) % 6) - 1;
            entry[(size_t)t * size + b] = v;
            post[(size_t)t * size + b] = v;
        }
    }

    /* Plain schedule */
    for (int u = 0; u < slots; u++) {
        if (u >= 3)
            for (int i = 0; i < n_proc; i++) {
                long long r = row_of[(size_t)(u - 3) * n_proc + i];
                if (r < 0) continue;
                for (int m = 0; m < 4; m++) {
                    const int *d = delta + ((size_t)((u - 3) * n_proc + i) * 4 + m) * size;
                    if (r - m < 0) continue;
                    for (int b = 0; b < size; b++) sum[(size_t)(r - m) * size + b] += d[b];
                }
            }
        for (int q = 0; q < total; q++)
            for (int b = 0; b < size; b++) {
                int *v = &post[(size_t)q * size + b];
                int add = sum[(size_t)q * size + b];
                *v = *v + add > 127 ? 127 : *v + add < -127 ? -127 : *v + add;
                sum[(size_t)q * size + b] = 0;
            }
        for (int i = 0; i < n_proc; i++) {
            long long r = u - 3 * i - 1;
            int sat;
            row_of[(size_t)u * n_proc + i] = -1;
            if (r < 0 || r >= total) continue;
            if (desc[r].skip || stop[r] || i >= desc[r].iters) {
                prev_sat[r] = 0;
                continue;
            }
            for (int m = 0; m < 4; m++)
                for (int b = 0; b < size; b++)
                    read[(size_t)m * size + b] = r - m >= 0 ? post[(size_t)(r - m) * size + b] : 0;
            scw_ref_update(&p, z, i, 1, 0, n_proc, 1, desc[r].mask_b1, desc[r].mask_b2, desc[r].mask_b3, read,
                           state + (size_t)r * z, next, delta + (size_t)(u * n_proc + i) * 4 * size, &sat);
            rec[r].reads++;
            if (sat && rec[r].hist == n_proc) rec[r].hist = i;
            if (desc[r].early_stop && sat && prev_sat[r]) {
                stop[r] = 1;
                rec[r].stop_proc = i;
            } else {
                memcpy(state + (size_t)r * z, next, sizeof(scw_cstate_t) * (size_t)z);
                row_of[(size_t)u * n_proc + i] = r;
                rec[r].updates++;
            }
            prev_sat[r] = sat;
        }
    }

    /* Window under test */
    memset(stops_at, 0, sizeof(int) * 16);
    *reads_out = *updates_out = 0;
    for (int u = 0; u < slots; u++) {
        scw_exit_t out;
        if (window_slot(win, desc, entry, total, size, u, &out)) {
            const plain_record_t *want = &rec[out.number];
            const int *v = post + (size_t)out.number * size;
            int wrong = out.hist_bin != want->hist || out.stop_proc != want->stop_proc ||
                        out.reads != want->reads || out.updates != want->updates;
            for (int b = 0; b < size; b++) wrong |= out.hard[b] != (v[b] < 0);
            if (!desc[out.number].skip) {
                int expect = out.stop_proc >= 0 ? out.stop_proc : out.reads;
                wrong |= out.updates != expect || out.stop_proc == 0;
                wrong |= out.reads > (iters_low && out.number % 4 == 1 ? 5 : n_proc);
            }
            if (out.stop_proc >= 0) stops_at[out.stop_proc]++;
            *reads_out += out.reads;
            *updates_out += out.updates;
            bad += wrong;
            exits++;
        }
    }
    *bad_out = bad;
    *exits_out = exits;

    free(entry);
    free(post);
    free(sum);
    free(delta);
    free(read);
    free(row_of);
    free(rec);
    free(prev_sat);
    free(stop);
    free(state);
    free(next);
    free(desc);
    scw_win_free(win);
}

static void test_stop_window(void)
{
    static const int wrong[4] = {0, 3, 4, 5};
    int stops[16], any_last = 0, any_first = 0, any_low = 0;

    for (int k = 0; k < 4; k++)
        for (int low = 0; low <= 1; low++) {
            long long reads, updates;
            int bad, exits, where = 0;
            stop_window(low, wrong[k], stops, &bad, &reads, &updates, &exits);
            for (int i = 0; i < 12; i++) where += stops[i] > 0;
            any_first |= stops[1] > 0;
            any_last |= stops[11] > 0;
            any_low |= low && stops[4] > 0;
            snprintf(detail, sizeof(detail),
                     "%d%% wrong LLRs, iterations %s, %d row blocks, %d wrong, %lld reads, %lld updates, stops at "
                     "%d processors (at 0: %d, at 1: %d, at 11: %d)",
                     wrong[k], low ? "5 on every fourth" : "12", exits, bad, reads, updates, where, stops[0],
                     stops[1], stops[11]);
            scw_check(&result, exits == 60 && bad == 0 && stops[0] == 0 && updates < reads,
                      "stop rule, record and update count against a plain reading", detail);
        }
    snprintf(detail, sizeof(detail), "stop at processor 1 %s, at processor 11 %s, at the last reader of "
             "iterations 5 %s", any_first ? "seen" : "missing", any_last ? "seen" : "missing",
             any_low ? "seen" : "missing");
    scw_check(&result, any_first && any_last && any_low, "stops at the first and last possible processor",
              detail);
}

/* A clean all-zero chain: every row block is satisfied at every reader, so
   processor 0 reads and updates, processor 1 stops, and no other reads. Idle
   processors at or above a low iteration count read nothing either. */
static void test_stop_clean(void)
{
    const int z = 40, n_proc = 12, total = 30, size = 24 * z;
    int ok[2] = {1, 1};

    for (int floating = 0; floating <= 1; floating++) {
        scw_win_t *win = scw_win_new(z, n_proc, floating);
        scw_prof_t p;
        int *entry = (int *)malloc(sizeof(int) * (size_t)size);
        double *entry_float = (double *)malloc(sizeof(double) * (size_t)size);
        int exits = 0;

        scw_ref_prof_reference(3, z, &p);
        scw_win_set_prof(win, 0, &p);
        for (int b = 0; b < size; b++) {
            entry[b] = 20;
            entry_float[b] = 20.0;
        }
        for (int u = 0; u < total + 3 * n_proc + 5; u++) {
            scw_tag_t tag;
            scw_desc_t d;
            scw_exit_t out;
            memset(&tag, 0, sizeof(tag));
            memset(&d, 0, sizeof(d));
            if (u < total) {
                tag.valid = 1;
                d.valid = 1;
                d.mask_b1 = u == 0;
                d.mask_b2 = u <= 1;
                d.mask_b3 = u <= 2;
                d.iters = u % 3 == 2 ? 1 : u % 3 == 1 ? 4 : n_proc;
                d.offset = 1;
                d.early_stop = u % 3 != 2 || u % 2;
            }
            if (scw_win_step(win, &tag, &d, floating ? NULL : entry, floating ? entry_float : NULL, NULL, &out) &&
                out.number < total) {
                int iters = out.desc.iters;
                int stop_want = iters >= 2 ? 1 : -1;
                int reads_want = iters >= 2 ? 2 : 1;
                if (out.hist_bin != 0 || out.stop_proc != stop_want || out.reads != reads_want ||
                    out.updates != 1)
                    ok[floating] = 0;
                for (int b = 0; b < size; b++)
                    if (out.hard[b]) ok[floating] = 0;
                exits++;
            }
        }
        if (exits != total) ok[floating] = 0;
        free(entry);
        free(entry_float);
        scw_win_free(win);
    }
    snprintf(detail, sizeof(detail), "fixed %s, floating %s", ok[0] ? "right" : "wrong", ok[1] ? "right" : "wrong");
    scw_check(&result, ok[0] && ok[1], "clean chain stops at processor 1, processor 0 never stops", detail);
}

/* The receive path with EARLY_STOP tagged per position: decoded blocks equal
   those without stopping on a clean line, UPDATES follows the update counts
   in the snapshot, and the stop counts add up. */
static void test_stop_receive(void)
{
    e2e_cfg_t cfg;
    e2e_res_t plain_res, stop_res;
    scw_rx_t *plain, *stopped;
    unsigned long long bins = 0, stop_total = 0, reads, updates;
    int same = 1;

    memset(&cfg, 0, sizeof(cfg));
    cfg.prof_index[1] = 1;
    cfg.z = 40;
    cfg.n_proc = 12;
    cfg.frames = 30;
    cfg.bit_offset = 5;
    cfg.dec_word = -1;
    cfg.burst_word = -1;
    cfg.ebn0 = EBN0_CHAIN_56;
    run_e2e(&cfg, &plain_res, &plain);
    cfg.early_stop_word = 72 * 8;
    run_e2e(&cfg, &stop_res, &stopped);

    scw_rx_snapshot(plain, 1LL << 40, 0);
    scw_rx_snapshot(stopped, 1LL << 40, 0);
    for (int b = 0; b <= 12; b++) bins += scw_rx_hist(stopped, b);
    for (int i = 0; i < 12; i++) stop_total += scw_rx_stop_count(stopped, i);
    reads = scw_rx_reads(stopped);
    updates = scw_rx_updates(stopped);
    for (int w = SCW_CNT_CORR; w < SCW_CNT_WORDS; w++)
        if (w != SCW_CNT_UPDATES && scw_rx_counter(plain, w) != scw_rx_counter(stopped, w)) same = 0;
    snprintf(detail, sizeof(detail),
             "%lld and %lld blocks, %llu row blocks, %llu stopped (%llu at processor 0), %llu reads, UPDATES "
             "%llu live and %llu in the snapshot, %llu without stopping",
             plain_res.delivered, stop_res.delivered, bins, stop_total, scw_rx_stop_count(stopped, 0), reads,
             updates, scw_rx_snap_counter(stopped, -1, SCW_CNT_UPDATES),
             scw_rx_snap_counter(plain, -1, SCW_CNT_UPDATES));
    scw_check(&result,
              same && plain_res.delivered == stop_res.delivered && !stop_res.mismatched && !stop_res.gaps &&
                  stop_total > 0 && scw_rx_stop_count(stopped, 0) == 0 && updates == reads - stop_total &&
                  scw_rx_counter(stopped, SCW_CNT_UPDATES) == updates &&
                  scw_rx_snap_counter(stopped, -1, SCW_CNT_UPDATES) == updates &&
                  scw_rx_snap_counter(plain, -1, SCW_CNT_UPDATES) == 12 * bins && updates < 12 * bins &&
                  scw_rx_early_stop_at(stopped, 72 * 8 - 1) == 0 && scw_rx_early_stop_at(stopped, 72 * 8) == 1,
              "EARLY_STOP tagged per position, UPDATES and stop counts", detail);
    scw_rx_free(plain);
    scw_rx_free(stopped);
}

/* ========================================================================== */
/* Settled rules                                                              */
/* ========================================================================== */

static void test_dec_keys(void)
{
    scw_rx_t *rx = scw_rx_new(40, 12);
    int iters, offset, ok = 1;

    scw_rx_dec_at(rx, 0, &iters, &offset);
    ok &= iters == 12 && offset == 1;
    scw_rx_set_dec(rx, -12, 6, 2);
    scw_rx_dec_at(rx, 0, &iters, &offset);
    ok &= iters == 6 && offset == 2;
    scw_rx_dec_at(rx, -13, &iters, &offset);
    ok &= iters == 12 && offset == 1;
    scw_rx_set_dec(rx, 500, 3, 0);
    scw_rx_dec_at(rx, 499, &iters, &offset);
    ok &= iters == 6 && offset == 2;
    scw_rx_dec_at(rx, 500, &iters, &offset);
    ok &= iters == 3 && offset == 0;
    scw_check(&result, ok, "DEC change keyed before the first input word", NULL);
    scw_rx_free(rx);
}

static void test_last_slots(void)
{
    int bad = 0, first_k = 0, first_z = 0, first_m = 0, differ = 0;
    int at_160[2][2];

    for (int memory = 2; memory <= 3; memory++)
        for (int k = 20; k <= 21; k++)
            for (int z = 8; z <= 255; z++) {
                int end = (12 - memory) * k * z - 32;
                int expect = 0;
                while (expect < scw_frame_slots(k, z) && 512 + 1024 * (expect + 1) <= end) expect++;
                if ((end + 32 - 512) % 1024 < 32) differ++;
                if (z == 160) at_160[memory - 2][k - 20] = scw_frame_last_slots(k, z, memory);
                if (scw_frame_last_slots(k, z, memory) != expect && !bad++) {
                    first_k = k;
                    first_z = z;
                    first_m = memory;
                }
            }
    snprintf(detail, sizeof(detail),
             "%d sizes wrong (first memory %d, K %d, Z %d), %d sizes where the CRC decides, at Z 160 memory 2 "
             "%d and %d, memory 3 %d and %d",
             bad, first_m, first_k, first_z, differ, at_160[0][0], at_160[0][1], at_160[1][0], at_160[1][1]);
    scw_check(&result,
              bad == 0 && differ > 0 && at_160[0][0] == 30 && at_160[0][1] == 32 && at_160[1][0] == 27 &&
                  at_160[1][1] == 29,
              "last-frame slots stop short of the CRC", detail);
}

static void test_tx_in_use(void)
{
    int z = 40;
    long long origin = 100;
    int lead = 8, arm_frame = 14;
    long long arm_cycle = origin + 72LL * arm_frame - 48 - 10;
    long long word0_new = origin + 72LL * (arm_frame + lead);
    scw_tx_t *tx = scw_tx_new(z);
    scw_prof_t prof[2];
    int bad = 0, accepted = 0;
    long long first_bad = -1;

    for (int s = 0; s < 2; s++) {
        scw_ref_prof_reference(s, z, &prof[s]);
        scw_tx_set_slot(tx, s, &prof[s], 1);
    }
    scw_tx_start(tx, origin, 0);
    for (long long cycle = 0; cycle < word0_new + 200; cycle++) {
        unsigned expect = cycle < arm_cycle ? 1u : cycle <= word0_new ? 3u : 2u;
        if (cycle == arm_cycle) accepted = scw_tx_arm(tx, cycle, 1, lead);
        if (scw_tx_in_use(tx, cycle) != expect && !bad++) first_bad = cycle;
    }
    snprintf(detail, sizeof(detail), "arm %s, %d cycles wrong, first at %lld", accepted ? "accepted" : "refused",
             bad, first_bad);
    scw_check(&result, accepted && bad == 0, "TX slot use ends after word 0 of the new chain leaves", detail);
    scw_tx_free(tx);
}

/* ARM writes are checked in their setup cycle, after a frame start in that
   cycle, and act at the end of the access cycle that follows */
static void test_arm_write(void)
{
    int z = 40;
    long long origin = 100;
    long long fifth = origin + 72LL * 4 - 48;
    int refused_early, taken_at_limit, pending_early, pending_after;
    int skip_access, countdown_taken, countdown_skipped;
    scw_tx_frame_t frame;
    scw_tx_status_t st;
    scw_prof_t prof[2];
    scw_tx_t *tx[3];

    for (int i = 0; i < 3; i++) {
        tx[i] = scw_tx_new(z);
        for (int s = 0; s < 2; s++) {
            scw_ref_prof_reference(s, z, &prof[s]);
            scw_tx_set_slot(tx[i], s, &prof[s], 1);
        }
        scw_tx_start(tx[i], origin, 0);
    }

    /* Setup one cycle before the fifth frame start, then in it */
    refused_early = !scw_tx_arm_write(tx[0], fifth - 1, 1, 15);
    taken_at_limit = scw_tx_arm_write(tx[1], fifth, 1, 15);
    scw_tx_status(tx[1], fifth, &st);
    pending_early = st.pending;
    scw_tx_status(tx[1], fifth + 1, &st);
    pending_after = st.pending;
    countdown_taken = scw_tx_frame_at(tx[1], origin + 72LL * 5, &frame) == 0 && frame.ann_valid &&
                      frame.countdown == 15;

    /* Access cycle on the sixth frame start, which must not take it */
    skip_access = scw_tx_arm_write(tx[2], fifth + 71, 1, 15);
    countdown_skipped = scw_tx_frame_at(tx[2], origin + 72LL * 5, &frame) == 0 && !frame.ann_valid &&
                        scw_tx_frame_at(tx[2], origin + 72LL * 6, &frame) == 0 && frame.ann_valid &&
                        frame.countdown == 15;

    snprintf(detail, sizeof(detail),
             "early %s, at the limit %s, pending %d then %d, taken %d, access on a frame start %s and %d",
             refused_early ? "refused" : "accepted", taken_at_limit ? "accepted" : "refused",
             pending_early, pending_after, countdown_taken, skip_access ? "accepted" : "refused",
             countdown_skipped);
    scw_check(&result,
              refused_early && taken_at_limit && !pending_early && pending_after && countdown_taken &&
                  skip_access && countdown_skipped,
              "ARM write checked in its setup cycle", detail);
    for (int i = 0; i < 3; i++) scw_tx_free(tx[i]);
}

/* Uncorrectable positions per frame from the frame hook */
typedef struct {
    long long frames;
    unsigned long long priming_uncorr;
    unsigned long long delivered_uncorr;
    long long last_frames;
    long long last_frame;
} uncorr_log_t;

static void log_uncorr(void *user, long long frame_number, int slot, int last,
                       const unsigned char *info_bits, const int *uncorrectable, int k)
{
    uncorr_log_t *log = (uncorr_log_t *)user;
    unsigned long long n = 0;

    (void)slot;
    (void)info_bits;
    (void)k;
    if (last) {
        log->last_frames++;
        log->last_frame = frame_number;
    }
    for (int p = 0; p < SCW_POS_PER_FRAME; p++) n += uncorrectable[p] != 0;
    if (frame_number == 0) log->priming_uncorr += n;
    else log->delivered_uncorr += n;
    log->frames++;
}

typedef struct {
    int       n_proc;
    int       rx_first_frame;
    int       arm_frame;
    int       lead;
    int       frames;
    long long burst_word;
    int       burst_words;
    long long reset_when_armed;
    int       memory3;
    long long aw_burst_word;
} switch_cfg_t;

typedef struct {
    unsigned long long switches;
    unsigned long long unannounced;
    unsigned long long uncorr_pos;
    unsigned           errors;
    long long          armed_words;
    int                reset_done;
    int                armed_after_reset;
    long long          marked;
    long long          marked_first;
    long long          marked_last;
    uncorr_log_t       log;
} switch_res_t;

/* Clean line at Z = 40 with one switch, the receiver joining at a chosen
   frame. The RX sees no input before word 0 of rx_first_frame, so the frame
   two later is its priming frame. */
static void run_switch(const switch_cfg_t *cfg, switch_res_t *res)
{
    int z = 40;
    int n = 4 * z;
    long long origin = 100;
    long long rx_start = origin + 72LL * cfg->rx_first_frame;
    long long arm_cycle = origin + 72LL * cfg->arm_frame - 48 - 10;
    scw_tx_t *tx = scw_tx_new(z);
    scw_rx_t *rx = scw_rx_new(z, cfg->n_proc);
    scw_chan_t *ch = scw_chan_new(z, 20.0 / 24.0, EBN0_CLEAN, SEED_CHANNEL);
    scw_prof_t prof[2];
    scw_rng_t rng;
    unsigned char bits[160];
    int *llr = (int *)malloc(sizeof(int) * n);
    uint32_t word[32];

    memset(res, 0, sizeof(*res));
    scw_rng_seed(&rng, SEED_TX);
    for (int s = 0; s < 2; s++) {
        scw_ref_prof_reference(s == 0 && cfg->memory3 ? 2 : s, z, &prof[s]);
        scw_tx_set_slot(tx, s, &prof[s], 1);
        scw_rx_set_slot(rx, s, &prof[s], 1);
    }
    scw_rx_set_frame_hook(rx, log_uncorr, &res->log);
    scw_tx_start(tx, origin, 0);

    for (long long cycle = 0; cycle < origin + 72LL * cfg->frames; cycle++) {
        scw_rx_block_t blk;
        scw_rx_status_t st;

        if (scw_tx_blocks_taken(tx) - scw_tx_blocks_framed(tx) < 79 && scw_rng_next(&rng) % 100 < 50) {
            random_block(&rng, word);
            scw_tx_block(tx, cycle, word);
        }
        if (cycle == arm_cycle && !scw_tx_arm(tx, cycle, 1, cfg->lead)) res->errors |= 1u << 31;
        if (cycle >= origin) {
            scw_tx_word(tx, cycle, word);
            for (int i = 0; i < n; i++) bits[i] = (unsigned char)((word[i / 32] >> (i % 32)) & 1u);
            if (cycle - origin == cfg->burst_word) scw_chan_burst(ch, SCW_BURST_ZERO, cfg->burst_words, 0.0);
            if (cfg->aw_burst_word > 0 && cycle - origin == cfg->aw_burst_word)
                scw_chan_burst(ch, SCW_BURST_ZERO, 1, 0.0);
            {
                int valid = scw_chan_word(ch, bits, llr, NULL);
                if (cycle >= rx_start) scw_rx_push(rx, llr, valid);
            }
        }

        /* Marked blocks by TX frame number */
        while (scw_rx_pop(rx, &blk))
            if (blk.marked) {
                long long tx_frame = blk.frame_number + cfg->rx_first_frame + 2;
                if (!res->marked++) res->marked_first = tx_frame;
                res->marked_last = tx_frame;
            }
        scw_rx_status(rx, &st);
        res->armed_words += st.armed;
        if (st.armed && cfg->reset_when_armed && !res->reset_done) {
            scw_rx_reset(rx);
            scw_rx_status(rx, &st);
            res->reset_done = 1;
            res->armed_after_reset = st.armed;
        }
    }
    scw_rx_drain(rx);
    res->switches = scw_rx_counter(rx, SCW_CNT_RX_SWITCHES);
    res->unannounced = scw_rx_counter(rx, SCW_CNT_UNANNOUNCED);
    res->uncorr_pos = scw_rx_counter(rx, SCW_CNT_UNCORR_POS);
    res->errors |= scw_rx_take_errors(rx);
    free(llr);
    scw_tx_free(tx);
    scw_chan_free(ch);
    scw_rx_free(rx);
}

static void test_vote_rules(void)
{
    switch_cfg_t cfg;
    switch_res_t res;

    /* Frames 13 to 20 carry countdowns 8 to 1 and frame 21 starts the new
       chain. Priming on frame 17 (countdown 4) at N_PROC 3: only frames 18
       to 20 vote, the arm from frame 20 comes too late and is dropped. */
    memset(&cfg, 0, sizeof(cfg));
    cfg.n_proc = 3;
    cfg.rx_first_frame = 15;
    cfg.arm_frame = 13;
    cfg.lead = 8;
    cfg.frames = 40;
    cfg.burst_word = -1;
    run_switch(&cfg, &res);
    snprintf(detail, sizeof(detail), "switches %llu, unannounced %llu, arm %s", res.switches, res.unannounced,
             res.errors >> 31 ? "refused" : "accepted");
    scw_check(&result, !(res.errors >> 31) && res.switches == 1 && res.unannounced == 1,
              "priming frame does not vote", detail);

    /* Priming on frame 16 at N_PROC 3: frames 17 to 19 arm in time */
    cfg.rx_first_frame = 14;
    run_switch(&cfg, &res);
    snprintf(detail, sizeof(detail), "switches %llu, unannounced %llu", res.switches, res.unannounced);
    scw_check(&result, res.switches == 1 && res.unannounced == 0, "vote of three frames after priming", detail);

    /* Priming on frame 17 at N_PROC 12: the third vote has countdown 1, its
       target has entered when the arm is visible, so the arm is dropped at
       once and not kept for a later frame with the same index */
    cfg.n_proc = 12;
    cfg.rx_first_frame = 15;
    run_switch(&cfg, &res);
    snprintf(detail, sizeof(detail), "switches %llu, unannounced %llu, armed for %lld words",
             res.switches, res.unannounced, res.armed_words);
    scw_check(&result,
              res.switches == 1 && res.unannounced == 1 && res.armed_words > 0 &&
                  res.armed_words <= 6 * (3 * 12 + 7),
              "arm for a frame already entered is dropped", detail);

    /* RX reset while the arm waits out its delay */
    cfg.rx_first_frame = 0;
    cfg.reset_when_armed = 1;
    run_switch(&cfg, &res);
    snprintf(detail, sizeof(detail), "reset %s, armed after reset %d",
             res.reset_done ? "done" : "not reached", res.armed_after_reset);
    scw_check(&result, res.reset_done && !res.armed_after_reset, "RX reset clears a waiting arm", detail);

    /* Priming frame 2 erased after its AW: its positions never count */
    memset(&cfg, 0, sizeof(cfg));
    cfg.n_proc = 12;
    cfg.arm_frame = 30;
    cfg.lead = 8;
    cfg.frames = 12;
    cfg.burst_word = 72 * 2 + 1;
    cfg.burst_words = 71;
    run_switch(&cfg, &res);
    snprintf(detail, sizeof(detail), "%lld frames judged, priming %llu, delivered %llu, counter %llu, ERR.UNCORR %u",
             res.log.frames, res.log.priming_uncorr, res.log.delivered_uncorr, res.uncorr_pos,
             (res.errors >> 8) & 1u);
    scw_check(&result,
              res.log.frames >= 5 && res.log.priming_uncorr > 0 && res.uncorr_pos == res.log.delivered_uncorr &&
                  ((res.errors >> 8) & 1u) == (res.log.delivered_uncorr > 0),
              "priming frame does not count uncorrectable positions", detail);

    /* The same under a memory-3 chain ended by an arm at frame 20 with lead
       8: frames 20 to 27 carry countdowns 8 to 1 and frame 28 starts the
       new chain. A priming frame skips three row blocks here, and its
       uncorrectable positions are never counted. */
    for (int variant = 0; variant < 2; variant++) {
        memset(&cfg, 0, sizeof(cfg));
        cfg.memory3 = 1;
        cfg.n_proc = 3;
        cfg.rx_first_frame = variant ? 21 : 22;
        cfg.arm_frame = 20;
        cfg.lead = 8;
        cfg.frames = 45;
        cfg.burst_word = -1;
        run_switch(&cfg, &res);
        snprintf(detail, sizeof(detail), "memory 3, priming on frame %d, switches %llu, unannounced %llu, "
                 "uncorrectable %llu, arm %s", cfg.rx_first_frame + 2, res.switches, res.unannounced,
                 res.uncorr_pos, res.errors >> 31 ? "refused" : "accepted");
        scw_check(&result,
                  !(res.errors >> 31) && res.switches == 1 && res.unannounced == (variant ? 0u : 1u) &&
                      res.uncorr_pos == res.log.delivered_uncorr,
                  variant ? "vote of three frames after priming" : "priming frame does not vote", detail);
    }

    /* Lead 8 with the announcement of frame T-6 untrusted (zero burst over
       its position 0) and the AW of the target T erased, under each memory:
       the third vote comes from T-5 and its arm is visible before rule 5
       runs for T-1. T-1 is then judged as a last frame, and blocks leave
       marked only in T-6 and in the end of T-7, which the failing row
       blocks of T-6 also cover. */
    for (int memory = 2; memory <= 3; memory++) {
        int target;
        memset(&cfg, 0, sizeof(cfg));
        cfg.memory3 = memory == 3;
        cfg.n_proc = 12;
        cfg.arm_frame = memory == 3 ? 20 : 13;
        cfg.lead = 8;
        cfg.frames = 45;
        target = cfg.arm_frame + cfg.lead;
        cfg.burst_word = 72LL * (target - 6);
        cfg.burst_words = 6;
        cfg.aw_burst_word = 72LL * target;
        run_switch(&cfg, &res);
        snprintf(detail, sizeof(detail),
                 "memory %d, target frame %d, switches %llu, unannounced %llu, %lld blocks marked in frames %lld "
                 "to %lld, %lld last frames (frame %lld), arm %s",
                 memory, target, res.switches, res.unannounced, res.marked, res.marked_first, res.marked_last,
                 res.log.last_frames, res.log.last_frame + cfg.rx_first_frame + 2,
                 res.errors >> 31 ? "refused" : "accepted");
        scw_check(&result,
                  !(res.errors >> 31) && res.switches == 1 && res.unannounced == 0 && res.marked > 0 &&
                      res.marked_first >= target - 7 && res.marked_last == target - 6 && res.log.last_frames == 1 &&
                      res.log.last_frame + cfg.rx_first_frame + 2 == target - 1,
                  "lead 8 with one announcement and the target's AW lost", detail);
    }
}

/* ========================================================================== */
/* End of an announcement pair                                                */
/* ========================================================================== */

/* Frame g of the TX grid has its word 0 at origin + 72g. An arm for slot 1
   with lead first_lead at frame first announces target first + first_lead.
   With cancel_after above 0, a TX reset at word 0 of frame first +
   cancel_after cancels it and the TX path restarts under slot 0 two frames
   later, on the same grid. A second arm at frame second then announces
   target second + 8. With invalid_frame above 0, RX slot 0 is not valid from
   half a frame before to half a frame after word 0 of that frame, so that
   frame alone enters invalid. */
#define PAIR_FRAMES 72

typedef struct {
    int n_proc;
    int memory3;
    int first;
    int first_lead;
    int cancel_after;
    int second;
    int aw_miss;
    int invalid_frame;
    int frames;
} pair_cfg_t;

typedef struct {
    int                arms;
    int                arm_slot[4];
    long long          arm_vote[4];
    long long          vote_expected[PAIR_FRAMES];
    int                rx_slot[PAIR_FRAMES];
    int                rx_start[PAIR_FRAMES];
    int                sent[PAIR_FRAMES];
    int                received[PAIR_FRAMES];
    int                marked[PAIR_FRAMES];
    unsigned long long switches;
    unsigned long long unannounced;
    unsigned           errors;
    uncorr_log_t       log;
    long long          last_frame;
} pair_res_t;

static void run_pair(const pair_cfg_t *cfg, pair_res_t *res)
{
    const int z = 40;
    const int n = 4 * z;
    const long long origin = 100;
    const long long reset = origin + 72LL * (cfg->first + cfg->cancel_after);
    const long long restart = reset + 72LL * 2;
    long long tx_frame_of[PAIR_FRAMES * 2];
    int rx_marked[PAIR_FRAMES * 2] = {0};
    scw_tx_t *tx = scw_tx_new(z);
    scw_rx_t *rx = scw_rx_new(z, cfg->n_proc);
    scw_chan_t *ch = scw_chan_new(z, 20.0 / 24.0, cfg->n_proc < 12 ? EBN0_CLEAN_REDUCED : EBN0_CLEAN, SEED_CHANNEL);
    scw_prof_t prof[2];
    scw_rng_t rng;
    unsigned char bits[160];
    int *llr = (int *)malloc(sizeof(int) * n);
    uint32_t word[32];
    scw_rx_block_t blk;
    int aw_erased = 0;

    memset(res, 0, sizeof(*res));
    for (int g = 0; g < PAIR_FRAMES; g++) {
        res->rx_slot[g] = -1;
        res->vote_expected[g] = -1;
    }
    for (int a = 0; a < 4; a++) res->arm_slot[a] = -1;
    scw_rng_seed(&rng, SEED_TX);
    for (int s = 0; s < 2; s++) {
        scw_ref_prof_reference(s == 0 && cfg->memory3 ? 2 : s, z, &prof[s]);
        scw_tx_set_slot(tx, s, &prof[s], 1);
        scw_rx_set_slot(rx, s, &prof[s], 1);
    }
    scw_rx_set_frame_hook(rx, log_uncorr, &res->log);
    scw_tx_start(tx, origin, 0);

    for (long long cycle = 0; cycle < origin + 72LL * cfg->frames; cycle++) {
        int valid = 0;

        /* Client, arms and the cancelling reset */
        if (scw_tx_blocks_taken(tx) - scw_tx_blocks_framed(tx) < 79 && scw_rng_next(&rng) % 100 < 50) {
            random_block(&rng, word);
            scw_tx_block(tx, cycle, word);
        }
        if (cycle == origin + 72LL * cfg->first - 58 && !scw_tx_arm(tx, cycle, 1, cfg->first_lead))
            res->errors |= 1u << 30;
        if (cycle == origin + 72LL * cfg->second - 58 && !scw_tx_arm(tx, cycle, 1, 8))
            res->errors |= 1u << 31;
        if (cfg->cancel_after && cycle == reset) {
            scw_tx_reset(tx);
            scw_tx_start(tx, restart, 0);
        }
        if (cfg->invalid_frame > 0 && cycle == origin + 72LL * cfg->invalid_frame - 36)
            scw_rx_set_slot(rx, 0, NULL, 0);
        if (cfg->invalid_frame > 0 && cycle == origin + 72LL * cfg->invalid_frame + 36)
            scw_rx_set_slot(rx, 0, NULL, 1);
        if (cycle < origin) continue;

        /* Line word, or a gap word in the TX reset. The AW of the second
           target can be missed with 11 of its LLRs negated. */
        if ((cycle - origin) % 72 == 0) {
            scw_tx_frame_t info;
            long long g = (cycle - origin) / 72;
            if (g < PAIR_FRAMES && !scw_tx_frame_at(tx, cycle, &info)) res->sent[g] = info.blocks;
            aw_erased = cfg->aw_miss && g == cfg->second + 8;
        }
        if (scw_tx_word(tx, cycle, word)) {
            for (int i = 0; i < n; i++) bits[i] = (unsigned char)((word[i / 32] >> (i % 32)) & 1u);
            valid = scw_chan_word(ch, bits, llr, NULL);
            if (aw_erased && (cycle - origin) % 72 == 0)
                for (int i = 0; i < 11; i++) llr[i] = -llr[i];
        } else {
            memset(llr, 0, sizeof(int) * n);
        }
        scw_rx_push_at(rx, cycle, llr, valid);
        if (cycle == origin + 72LL * cfg->frames - 1) scw_rx_drain(rx);

        while (scw_rx_pop(rx, &blk))
            if (blk.marked && blk.frame_number < PAIR_FRAMES * 2) rx_marked[blk.frame_number]++;
    }

    /* Receive frames on the TX grid. The closing word of aligned word 0
       follows word 0 on the line by one cycle. */
    for (long long f = 0; f < PAIR_FRAMES * 2; f++) tx_frame_of[f] = -1;
    for (long long f = 0; f < scw_rx_frames_entered(rx) && f < PAIR_FRAMES * 2; f++) {
        scw_rx_frame_info_t info;
        long long g;
        if (scw_rx_frame_info(rx, f, &info) || (info.closing_cycle - 1 - origin) % 72) continue;
        g = (info.closing_cycle - 1 - origin) / 72;
        if (g < 0 || g >= PAIR_FRAMES) continue;
        tx_frame_of[f] = g;
        res->rx_slot[g] = info.valid ? info.slot : -1;
        res->rx_start[g] = info.chain_start;
        res->received[g] = info.blocks;
        res->marked[g] = rx_marked[f];
        res->vote_expected[g] = info.closing_cycle + 5 + 18LL * cfg->n_proc + 72;
    }
    res->last_frame = res->log.last_frames ? tx_frame_of[res->log.last_frame] : -1;

    /* Arms made by the vote */
    res->arms = scw_rx_arms_made(rx);
    for (int a = 0; a < res->arms && a < 4; a++) {
        long long arrival;
        scw_rx_arm_hold(rx, a, &res->arm_slot[a], &res->arm_vote[a], &arrival);
    }
    res->switches = scw_rx_counter(rx, SCW_CNT_RX_SWITCHES);
    res->unannounced = scw_rx_counter(rx, SCW_CNT_UNANNOUNCED);
    res->errors |= scw_rx_take_errors(rx);
    free(llr);
    scw_tx_free(tx);
    scw_chan_free(ch);
    scw_rx_free(rx);
}

/* Blocks of frames first to last all leave, none marked */
static int pair_blocks_whole(const pair_res_t *res, int first, int last, int *lost, int *marked)
{
    *lost = 0;
    *marked = 0;
    for (int g = first; g <= last; g++) {
        *lost += res->sent[g] - res->received[g];
        *marked += res->marked[g];
    }
    return *lost == 0 && *marked == 0;
}

static void test_vote_pair_end(void)
{
    pair_cfg_t cfg;
    pair_res_t res;
    int lost, marked;

    /* A TX reset after the third announcement leaves the pair armed, and the
       frame at its target enters under slot 0 with its AW hit. A later switch
       to the same slot whose target is 32 frames on, so equal modulo 16, must
       arm from its own third announcement. */
    for (int variant = 0; variant < 8; variant++) {
        int target1, target2, whole;
        memset(&cfg, 0, sizeof(cfg));
        cfg.n_proc = variant & 1 ? 3 : 12;
        cfg.memory3 = (variant >> 1) & 1;
        cfg.aw_miss = (variant >> 2) & 1;
        cfg.first = 20;
        cfg.first_lead = 8;
        cfg.cancel_after = 3;
        cfg.second = 52;
        cfg.frames = 68;
        target1 = cfg.first + 8;
        target2 = cfg.second + 8;
        run_pair(&cfg, &res);
        whole = pair_blocks_whole(&res, cfg.first + cfg.cancel_after + 6, target2 + 1, &lost, &marked);
        snprintf(detail, sizeof(detail),
                 "N_PROC %d, memory %d, target AW %s, arms %s, %d voted (slot %d at %+lld, slot %d at %+lld), "
                 "switches %llu, unannounced %llu, target slots %d and %d, last frame %lld, %d blocks lost "
                 "and %d marked",
                 cfg.n_proc, cfg.memory3 ? 3 : 2, cfg.aw_miss ? "missed" : "hit",
                 res.errors >> 30 ? "refused" : "accepted", res.arms, res.arm_slot[0],
                 res.arm_vote[0] - res.vote_expected[cfg.first + 2], res.arm_slot[1],
                 res.arm_vote[1] - res.vote_expected[cfg.second + 2], res.switches, res.unannounced,
                 res.rx_slot[target1], res.rx_slot[target2], res.last_frame, lost, marked);
        scw_check(&result,
                  !(res.errors >> 30) && res.arms == 2 && res.arm_slot[0] == 1 &&
                      res.arm_vote[0] == res.vote_expected[cfg.first + 2] && res.arm_slot[1] == 1 &&
                      res.arm_vote[1] == res.vote_expected[cfg.second + 2] && res.switches == 1 &&
                      res.unannounced == 0 && res.rx_slot[target1] == 0 && res.rx_slot[target2] == 1 &&
                      res.rx_start[target2] && res.log.last_frames == 1 && res.last_frame == target2 - 1 && whole,
                  "switch announced again after its cancelled arm arms", detail);
    }

    /* Two announcements before the reset leave a pair of two. It ends at its
       target, so the later switch arms on its own third announcement and not
       on its first. */
    for (int n_proc = 12; n_proc >= 3; n_proc -= 9) {
        memset(&cfg, 0, sizeof(cfg));
        cfg.n_proc = n_proc;
        cfg.first = 20;
        cfg.first_lead = 8;
        cfg.cancel_after = 2;
        cfg.second = 52;
        cfg.frames = 66;
        run_pair(&cfg, &res);
        snprintf(detail, sizeof(detail),
                 "N_PROC %d, %d voted (slot %d at %+lld from the third announcement), switches %llu, "
                 "unannounced %llu, target slot %d",
                 n_proc, res.arms, res.arm_slot[0], res.arm_vote[0] - res.vote_expected[cfg.second + 2],
                 res.switches, res.unannounced, res.rx_slot[cfg.second + 8]);
        scw_check(&result,
                  !(res.errors >> 30) && res.arms == 1 && res.arm_slot[0] == 1 &&
                      res.arm_vote[0] == res.vote_expected[cfg.second + 2] && res.switches == 1 &&
                      res.unannounced == 0 && res.rx_slot[cfg.second + 8] == 1,
                  "partial pair ends at its target", detail);
    }

    /* Lead 15: the twelve announcements after the arm leave it as it is */
    for (int n_proc = 12; n_proc >= 3; n_proc -= 9) {
        memset(&cfg, 0, sizeof(cfg));
        cfg.n_proc = n_proc;
        cfg.first = 20;
        cfg.first_lead = 15;
        cfg.second = -100;
        cfg.frames = 40;
        run_pair(&cfg, &res);
        snprintf(detail, sizeof(detail),
                 "N_PROC %d, %d voted (slot %d at %+lld from the third announcement), switches %llu, "
                 "unannounced %llu, target slot %d",
                 n_proc, res.arms, res.arm_slot[0], res.arm_vote[0] - res.vote_expected[cfg.first + 2],
                 res.switches, res.unannounced, res.rx_slot[cfg.first + 15]);
        scw_check(&result,
                  !(res.errors >> 30) && res.arms == 1 && res.arm_slot[0] == 1 &&
                      res.arm_vote[0] == res.vote_expected[cfg.first + 2] && res.switches == 1 &&
                      res.unannounced == 0 && res.rx_slot[cfg.first + 15] == 1,
                  "armed pair ignores its later announcements", detail);
    }

    /* A pair of one, two or three announcements at lead 15 whose target
       frame enters invalid is ended there. A switch to the same slot whose
       target is 16 frames on must arm on its own third announcement. Lead 15
       leaves the restarted chain long enough for that switch after a reset
       that follows the third announcement. */
    for (int variant = 0; variant < 6; variant++) {
        int kept, again;
        memset(&cfg, 0, sizeof(cfg));
        cfg.n_proc = variant & 1 ? 3 : 12;
        cfg.first = 20;
        cfg.first_lead = 15;
        cfg.cancel_after = 1 + variant / 2;
        cfg.invalid_frame = cfg.first + 15;
        cfg.second = cfg.first + 23;
        cfg.frames = cfg.second + 14;
        kept = cfg.cancel_after;
        again = kept == 3 ? 1 : 0;
        run_pair(&cfg, &res);
        snprintf(detail, sizeof(detail),
                 "N_PROC %d, pair of %d with its target invalid, %d voted (slot %d at %+lld from the third "
                 "announcement of the second switch), switches %llu, unannounced %llu, slots %d %d %d around "
                 "the invalid target, second target slot %d",
                 cfg.n_proc, kept, res.arms, res.arm_slot[again],
                 res.arm_vote[again] - res.vote_expected[cfg.second + 2], res.switches, res.unannounced,
                 res.rx_slot[cfg.invalid_frame - 1], res.rx_slot[cfg.invalid_frame],
                 res.rx_slot[cfg.invalid_frame + 1], res.rx_slot[cfg.second + 8]);
        scw_check(&result,
                  !(res.errors >> 30) && (res.errors & (1u << SCW_ERR_RX_SLOT_INV)) && res.arms == again + 1 &&
                      (!again || (res.arm_slot[0] == 1 && res.arm_vote[0] == res.vote_expected[cfg.first + 2])) &&
                      res.arm_slot[again] == 1 && res.arm_vote[again] == res.vote_expected[cfg.second + 2] &&
                      res.rx_slot[cfg.invalid_frame - 1] == 0 && res.rx_slot[cfg.invalid_frame] == -1 &&
                      res.rx_slot[cfg.invalid_frame + 1] == 0 && res.switches == 1 && res.unannounced == 0 &&
                      res.rx_slot[cfg.second + 8] == 1 && res.rx_start[cfg.second + 8],
                  "pair ends at its target frame entered invalid", detail);
    }
}

/* ========================================================================== */
/* Decoder on a noisy chain                                                   */
/* ========================================================================== */

static void test_chain(void)
{
    static scw_chainsim_result_t fixed, floating;
    for (int index = 0; index < 4; index++) {
        int rate = index % 2;
        scw_prof_t p;
        scw_chainsim_cfg_t cfg;
        scw_ref_prof_reference(index, 160, &p);
        cfg.prof = &p;
        cfg.z = 160;
        cfg.n_proc = 12;
        cfg.iters = 12;
        cfg.offset = 1;
        cfg.ebn0_db = rate ? EBN0_CHAIN_78 : EBN0_CHAIN_56;
        cfg.seed = SEED_CHAIN;
        cfg.chain_len = 120;
        cfg.chains = 1;
        scw_chainsim_run(&cfg, &fixed, &floating);
        snprintf(detail, sizeof(detail),
                 "rate %s memory %d at %.1f dB, %lld bits, fixed %lld errors, floating %lld errors",
                 rate ? "7/8" : "5/6", p.memory, cfg.ebn0_db, fixed.bits, fixed.errors, floating.errors);
        scw_check(&result, fixed.bits > 0 && fixed.errors == 0 && floating.errors == 0,
                  "decoder corrects a noisy chain", detail);
    }
}

int main(void)
{
    test_update();
    test_window();
    test_load();
    test_tx(40, 0, 3);
    test_tx(40, 2, 1);
    test_tx(160, 0, 2);
    test_tx(160, 3, 1);
    test_align(40);
    test_align(160);
    test_e2e();
    test_word_erasure();
    test_tx_reset_cut();
    test_snapshot();
    test_stop_update();
    test_stop_window();
    test_stop_clean();
    test_stop_receive();
    test_dec_keys();
    test_last_slots();
    test_tx_in_use();
    test_arm_write();
    test_vote_rules();
    test_vote_pair_end();
    test_chain();
    return scw_check_done(&result, "test_model");
}
