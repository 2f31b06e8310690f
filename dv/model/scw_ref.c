/* ========================================================================== */
/* scw_ref.c                                                                  */
/* Reference model core: profiles, check update, encoder                      */
/* ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "scw_ref.h"
#include "scw_profiles.h"

/* -------------------------------------------------------------------------- */
/* Profile rules                                                              */
/* -------------------------------------------------------------------------- */

static int clamp_rows(const scw_prof_t *p)
{
    if (p->rows < 0) return 0;
    if (p->rows > SCW_ROWS_MAX) return SCW_ROWS_MAX;
    return p->rows;
}

int scw_ref_edge_count(const scw_prof_t *p)
{
    int rows = clamp_rows(p);
    int count = 0;

    for (int m = 0; m < SCW_MATS; m++)
        for (int j = 0; j < rows; j++)
            for (int c = 0; c < SCW_COLS; c++)
                count += p->nz[m][j][c] != 0;
    return count;
}

int scw_ref_edge_index(const scw_prof_t *p, int m, int j, int c)
{
    int rows = clamp_rows(p);
    int edge = 0;

    if (j >= rows || !p->nz[m][j][c]) return -1;
    for (int cc = 0; cc < SCW_COLS; cc++)
        for (int mm = 0; mm < SCW_MATS; mm++)
            for (int jj = 0; jj < rows; jj++) {
                if (!p->nz[mm][jj][cc]) continue;
                if (cc == c && mm == m && jj == j) return edge;
                edge++;
            }
    return -1;
}

int scw_ref_load(const scw_prof_t *p, int z, scw_lane_t lanes_out[6][16])
{
    int rows = clamp_rows(p);
    int cause = SCW_CAUSE_LEGAL;

    /* Lane tables */
    if (lanes_out) {
        int edge = 0;
        memset(lanes_out, 0, sizeof(scw_lane_t) * SCW_GROUPS * SCW_LANES);
        for (int c = 0; c < SCW_COLS; c++) {
            int nth = 0;
            for (int m = 0; m < SCW_MATS; m++)
                for (int j = 0; j < rows; j++) {
                    if (!p->nz[m][j][c]) continue;
                    if (nth < 4) {
                        scw_lane_t *lane = &lanes_out[c / 4][4 * (c % 4) + nth];
                        lane->valid = 1;
                        lane->mat = m;
                        lane->row = j;
                        lane->shift = p->shift[m][j][c];
                        lane->edge = edge;
                    }
                    nth++;
                    edge++;
                }
        }
    }

    /* Rules in cause order */
    if (p->rows != 3 && p->rows != 4) return SCW_CAUSE_ROWS;

    if (p->memory < SCW_MEMORY_MIN || p->memory > SCW_MEMORY_MAX) return SCW_CAUSE_MEMORY;
    for (int m = p->memory + 1; m < SCW_MATS; m++)
        for (int j = 0; j < rows; j++)
            for (int c = 0; c < SCW_COLS; c++)
                if (p->nz[m][j][c]) return SCW_CAUSE_MEMORY;

    for (int c = 0; c < SCW_COLS && !cause; c++) {
        int degree = 0;
        for (int m = 0; m < SCW_MATS; m++)
            for (int j = 0; j < rows; j++)
                degree += p->nz[m][j][c] != 0;
        if (degree < 3 || degree > 4) cause = SCW_CAUSE_DEGREE;
    }
    if (cause) return cause;

    if (scw_ref_edge_count(p) > SCW_EDGES_MAX) return SCW_CAUSE_EDGES;

    {
        int k = SCW_COLS - rows;
        for (int j = 0; j < rows; j++)
            for (int c = k; c < SCW_COLS; c++) {
                int col = c - k;
                int want = (j == col) || (j == col + 1);
                if ((p->nz[0][j][c] != 0) != want) return SCW_CAUSE_PARITY;
            }
    }

    for (int m = 0; m < SCW_MATS; m++)
        for (int j = 0; j < rows; j++)
            for (int c = 0; c < SCW_COLS; c++)
                if (p->nz[m][j][c] && (p->shift[m][j][c] < 0 || p->shift[m][j][c] >= z))
                    return SCW_CAUSE_SHIFT;

    return SCW_CAUSE_LEGAL;
}

/* -------------------------------------------------------------------------- */
/* Check update                                                               */
/* -------------------------------------------------------------------------- */

typedef struct {
    int mat, row, col, shift, edge;
} edge_t;

static int edge_list(const scw_prof_t *p, int mask_b1, int mask_b2, int mask_b3, edge_t *list)
{
    int rows = clamp_rows(p);
    int edge = 0;
    int count = 0;

    for (int c = 0; c < SCW_COLS; c++)
        for (int m = 0; m < SCW_MATS; m++)
            for (int j = 0; j < rows; j++) {
                if (!p->nz[m][j][c]) continue;
                int masked = (m == 1 && mask_b1) || (m == 2 && mask_b2) || (m == 3 && mask_b3);
                if (!masked && edge < SCW_EDGES_MAX + 16) {
                    list[count].mat = m;
                    list[count].row = j;
                    list[count].col = c;
                    list[count].shift = p->shift[m][j][c];
                    list[count].edge = edge;
                    count++;
                }
                edge++;
            }
    return count;
}

void scw_ref_zero_state(scw_cstate_t *s)
{
    memset(s, 0, sizeof(*s));
    for (int j = 0; j < SCW_ROWS_MAX; j++) s->idx[j] = SCW_IDX_NONE;
}

static int state_msg(const scw_cstate_t *s, int row, int edge, int f)
{
    int m = (s->idx[row] == edge) ? s->min2[row] : s->min1[row];
    int mag = m - f > 0 ? m - f : 0;
    return (s->parity[row] ^ s->sign[edge]) ? -mag : mag;
}

int scw_ref_msg(const scw_prof_t *p, const scw_cstate_t *s, int m, int j,
                int c, int f)
{
    int edge = scw_ref_edge_index(p, m, j, c);
    if (edge < 0) return 0;
    return state_msg(s, j, edge, f);
}

static void update_core(const scw_prof_t *p, int z, int proc_index, int update,
                        int stop_armed, int offset, int mask_b1, int mask_b2,
                        int mask_b3, const int *post, const scw_cstate_t *st_in,
                        scw_cstate_t *st_out, int *delta, int *sat)
{
    edge_t list[SCW_EDGES_MAX + 16];
    int count = edge_list(p, mask_b1, mask_b2, mask_b3, list);
    int satisfied = 1;
    size_t cells = (size_t)(count > 0 ? count : 1) * z;
    signed char *old_msg = (signed char *)malloc(cells);
    unsigned char *mag = (unsigned char *)malloc(cells);
    unsigned char *sgn = (unsigned char *)malloc(cells);
    unsigned char *min1 = (unsigned char *)malloc((size_t)SCW_ROWS_MAX * z);
    unsigned char *min2 = (unsigned char *)malloc((size_t)SCW_ROWS_MAX * z);
    unsigned char *idx = (unsigned char *)malloc((size_t)SCW_ROWS_MAX * z);
    unsigned char *parity = (unsigned char *)calloc((size_t)SCW_ROWS_MAX * z, 1);
    unsigned char *read_sign = (unsigned char *)calloc((size_t)SCW_ROWS_MAX * z, 1);
    scw_cstate_t zero;

    for (int i = 0; i < count; i++) list[i].shift = ((list[i].shift % z) + z) % z;
    scw_ref_zero_state(&zero);
    memset(delta, 0, sizeof(int) * SCW_MATS * SCW_COLS * z);
    memset(min1, SCW_MAG_MAX, (size_t)SCW_ROWS_MAX * z);
    memset(min2, SCW_MAG_MAX, (size_t)SCW_ROWS_MAX * z);
    memset(idx, SCW_IDX_NONE, (size_t)SCW_ROWS_MAX * z);

    /* Old messages, limited magnitudes and signs, in edge order */
    for (int i = 0; i < count; i++) {
        const edge_t *e = &list[i];
        const int *src = post + (size_t)(e->mat * SCW_COLS + e->col) * z;
        int j = e->row;

        for (int zz = 0; zz < z; zz++) {
            const scw_cstate_t *in = proc_index == 0 ? &zero : &st_in[zz];
            int bit = zz + e->shift < z ? zz + e->shift : zz + e->shift - z;
            int l = src[bit];
            int r_old = state_msg(in, j, e->edge, offset);
            int q = l - r_old;
            int m = q < 0 ? -q : q;
            unsigned char *m1 = &min1[j * z + zz];
            unsigned char *m2 = &min2[j * z + zz];

            if (m > SCW_MAG_MAX) m = SCW_MAG_MAX;
            old_msg[(size_t)i * z + zz] = (signed char)r_old;
            mag[(size_t)i * z + zz] = (unsigned char)m;
            sgn[(size_t)i * z + zz] = q < 0;
            parity[j * z + zz] ^= q < 0;
            read_sign[j * z + zz] ^= l < 0;
            if (m < *m1) {
                *m2 = *m1;
                *m1 = (unsigned char)m;
                idx[j * z + zz] = (unsigned char)e->edge;
            } else if (m < *m2) {
                *m2 = (unsigned char)m;
            }
        }
    }
    for (int i = 0; i < SCW_ROWS_MAX * z; i++)
        if (read_sign[i]) satisfied = 0;
    if (stop_armed && satisfied) update = 0;

    /* New state and write-back */
    if (update) {
        for (int zz = 0; zz < z; zz++) {
            scw_cstate_t *out = &st_out[zz];
            memset(out->sign, 0, sizeof(out->sign));
            for (int j = 0; j < SCW_ROWS_MAX; j++) {
                out->min1[j] = min1[j * z + zz];
                out->min2[j] = min2[j * z + zz];
                out->idx[j] = idx[j * z + zz];
                out->parity[j] = parity[j * z + zz];
            }
        }
        for (int i = 0; i < count; i++) {
            const edge_t *e = &list[i];
            int *dst = delta + (size_t)(e->mat * SCW_COLS + e->col) * z;
            int j = e->row;

            for (int zz = 0; zz < z; zz++) {
                int bit = zz + e->shift < z ? zz + e->shift : zz + e->shift - z;
                int m = idx[j * z + zz] == e->edge ? min2[j * z + zz] : min1[j * z + zz];
                int r_new = m - offset > 0 ? m - offset : 0;
                if (parity[j * z + zz] ^ sgn[(size_t)i * z + zz]) r_new = -r_new;
                st_out[zz].sign[e->edge] = sgn[(size_t)i * z + zz];
                dst[bit] += r_new - old_msg[(size_t)i * z + zz];
            }
        }
    } else {
        for (int zz = 0; zz < z; zz++) st_out[zz] = proc_index == 0 ? zero : st_in[zz];
    }
    *sat = satisfied;

    free(old_msg);
    free(mag);
    free(sgn);
    free(min1);
    free(min2);
    free(idx);
    free(parity);
    free(read_sign);
}

void scw_ref_update(const scw_prof_t *p, int z, int proc_index, int valid,
                    int skip, int iters, int offset, int mask_b1, int mask_b2,
                    int mask_b3, const int *post, const scw_cstate_t *st_in,
                    scw_cstate_t *st_out, int *delta, int *sat)
{
    update_core(p, z, proc_index, valid && !skip && proc_index < iters, 0, offset, mask_b1,
                mask_b2, mask_b3, post, st_in, st_out, delta, sat);
}

void scw_ref_update_stop(const scw_prof_t *p, int z, int proc_index, int stop_armed,
                         int offset, int mask_b1, int mask_b2, int mask_b3,
                         const int *post, const scw_cstate_t *st_in,
                         scw_cstate_t *st_out, int *delta, int *sat)
{
    update_core(p, z, proc_index, 1, stop_armed, offset, mask_b1, mask_b2, mask_b3, post,
                st_in, st_out, delta, sat);
}

/* -------------------------------------------------------------------------- */
/* Encoder                                                                    */
/* -------------------------------------------------------------------------- */

static void row_sums(const scw_prof_t *p, int z, int chain_pos,
                     const unsigned char *const prev[3], const unsigned char *pos,
                     int info_only, unsigned char *sums)
{
    int rows = clamp_rows(p);
    int k = SCW_COLS - rows;

    memset(sums, 0, (size_t)SCW_ROWS_MAX * z);
    for (int m = 0; m < SCW_MATS; m++) {
        const unsigned char *src = m == 0 ? pos : prev ? prev[m - 1] : NULL;
        if (m > chain_pos || !src) continue;
        for (int j = 0; j < rows; j++)
            for (int c = 0; c < SCW_COLS; c++) {
                int shift = p->shift[m][j][c];
                if (!p->nz[m][j][c]) continue;
                if (m == 0 && info_only && c >= k) continue;
                for (int zz = 0; zz < z; zz++)
                    sums[j * z + zz] ^= src[c * z + (zz + shift) % z];
            }
    }
}

void scw_ref_encode(const scw_prof_t *p, int z, int chain_pos,
                    const unsigned char *const prev[3], unsigned char *pos)
{
    int rows = clamp_rows(p);
    int k = SCW_COLS - rows;
    unsigned char *sums = (unsigned char *)malloc((size_t)SCW_ROWS_MAX * z);

    row_sums(p, z, chain_pos, prev, pos, 1, sums);

    /* Bidiagonal recursion */
    for (int j = 0; j < rows; j++) {
        int own = p->shift[0][j][k + j];
        int left = j > 0 ? p->shift[0][j][k + j - 1] : 0;
        unsigned char *out = &pos[(k + j) * z];
        const unsigned char *before = j > 0 ? &pos[(k + j - 1) * z] : NULL;

        for (int zz = 0; zz < z; zz++) {
            int bit = sums[j * z + zz];
            if (before) bit ^= before[(zz + left) % z];
            out[(zz + own) % z] = (unsigned char)bit;
        }
    }
    free(sums);
}

int scw_ref_syndrome(const scw_prof_t *p, int z, int chain_pos,
                     const unsigned char *const prev[3], const unsigned char *pos)
{
    int rows = clamp_rows(p);
    int fails = 0;
    unsigned char *sums = (unsigned char *)malloc((size_t)SCW_ROWS_MAX * z);

    row_sums(p, z, chain_pos, prev, pos, 0, sums);
    for (int i = 0; i < rows * z; i++) fails += sums[i];
    free(sums);
    return fails;
}

/* -------------------------------------------------------------------------- */
/* Reference profiles                                                         */
/* -------------------------------------------------------------------------- */

int scw_ref_prof_reference(int index, int z, scw_prof_t *out)
{
    static const scw_profile_t *const table[4] = {
        &scw_profile_rate_5_6,
        &scw_profile_rate_7_8,
        &scw_profile_m3_rate_5_6,
        &scw_profile_m3_rate_7_8,
    };
    const scw_profile_t *src;

    if (index < 0 || index > 3 || z <= 0) return -1;
    src = table[index];

    memset(out, 0, sizeof(*out));
    out->memory = src->memory;
    out->rows = src->rows;
    for (int m = 0; m < SCW_MATS; m++)
        for (int j = 0; j < SCW_ROWS_MAX; j++)
            for (int c = 0; c < SCW_COLS; c++) {
                out->nz[m][j][c] = src->mask[m][j][c] != 0;
                out->shift[m][j][c] = src->shift[m][j][c] % z;
            }
    return 0;
}

unsigned long long scw_ref_align_word(void)
{
    return SCW_AW;
}
