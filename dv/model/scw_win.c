/* ========================================================================== */
/* scw_win.c                                                                  */
/* Slot-level window decoder, fixed and floating point                        */
/* ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "scw_win.h"

#define FLOAT_KNOWN_ZERO 1.0e4
#define FLOAT_MIN_START  1.0e9

typedef struct {
    double        min1[4], min2[4];
    int           idx[4], parity[4];
    unsigned char sign[80];
} float_state_t;

/* Record that travels with a row block along the processors */
typedef struct {
    int hist;
    int prev_sat;
    int sat_run;
    int stop;
    int stop_proc;
    int reads;
    int updates;
} record_t;

typedef struct {
    int       active;
    long long row_block;
    int      *delta;
    double   *delta_float;
} pending_t;

struct scw_win {
    int            z;
    int            n_proc;
    int            floating;
    int            ring;
    int            pos_size;
    int            stop_run;
    scw_prof_t     prof[2];
    long long      slot;

    scw_tag_t     *tag;
    scw_desc_t    *desc;
    record_t      *record;
    int           *post;
    double        *post_float;
    int           *channel;
    scw_cstate_t  *state;
    float_state_t *state_float;
    pending_t     *pending;     /* [3][n_proc] */

    int           *read;
    double        *read_float;
    scw_cstate_t  *next_state;
    float_state_t *next_state_float;
    unsigned char *exit_hard;
    unsigned char *exit_zero;
    unsigned char *exit_sign;
    int           *sum;         /* [ring][24][z] */
    double        *sum_float;
    unsigned char *touched;     /* [ring] */
};

/* -------------------------------------------------------------------------- */
/* Setup                                                                      */
/* -------------------------------------------------------------------------- */

scw_win_t *scw_win_new(int z, int n_proc, int floating)
{
    scw_win_t *win = (scw_win_t *)calloc(1, sizeof(*win));
    int size = SCW_COLS * z;
    int read_size = SCW_MATS * size;

    win->z = z;
    win->n_proc = n_proc;
    win->floating = floating;
    win->ring = 3 * n_proc + 8;
    win->stop_run = 2;
    win->pos_size = size;
    win->tag = (scw_tag_t *)calloc((size_t)win->ring, sizeof(scw_tag_t));
    win->desc = (scw_desc_t *)calloc((size_t)win->ring, sizeof(scw_desc_t));
    win->record = (record_t *)calloc((size_t)win->ring, sizeof(record_t));
    win->channel = (int *)calloc((size_t)win->ring * size, sizeof(int));
    win->pending = (pending_t *)calloc((size_t)3 * n_proc, sizeof(pending_t));
    if (floating) {
        win->post_float = (double *)calloc((size_t)win->ring * size, sizeof(double));
        win->state_float = (float_state_t *)calloc((size_t)win->ring * z, sizeof(float_state_t));
        win->read_float = (double *)calloc((size_t)read_size, sizeof(double));
        win->next_state_float = (float_state_t *)calloc((size_t)z, sizeof(float_state_t));
        for (int i = 0; i < 3 * n_proc; i++)
            win->pending[i].delta_float = (double *)calloc((size_t)read_size, sizeof(double));
    } else {
        win->post = (int *)calloc((size_t)win->ring * size, sizeof(int));
        win->state = (scw_cstate_t *)calloc((size_t)win->ring * z, sizeof(scw_cstate_t));
        win->read = (int *)calloc((size_t)read_size, sizeof(int));
        win->next_state = (scw_cstate_t *)calloc((size_t)z, sizeof(scw_cstate_t));
        for (int i = 0; i < 3 * n_proc; i++)
            win->pending[i].delta = (int *)calloc((size_t)read_size, sizeof(int));
    }
    win->exit_hard = (unsigned char *)calloc((size_t)size, 1);
    win->exit_zero = (unsigned char *)calloc((size_t)size, 1);
    win->exit_sign = (unsigned char *)calloc((size_t)size, 1);
    if (floating) win->sum_float = (double *)calloc((size_t)win->ring * size, sizeof(double));
    else win->sum = (int *)calloc((size_t)win->ring * size, sizeof(int));
    win->touched = (unsigned char *)calloc((size_t)win->ring, 1);
    return win;
}

void scw_win_free(scw_win_t *win)
{
    if (!win) return;
    for (int i = 0; i < 3 * win->n_proc; i++) {
        free(win->pending[i].delta);
        free(win->pending[i].delta_float);
    }
    free(win->pending);
    free(win->tag);
    free(win->desc);
    free(win->record);
    free(win->channel);
    free(win->post);
    free(win->post_float);
    free(win->state);
    free(win->state_float);
    free(win->read);
    free(win->read_float);
    free(win->next_state);
    free(win->next_state_float);
    free(win->exit_hard);
    free(win->exit_zero);
    free(win->exit_sign);
    free(win->sum);
    free(win->sum_float);
    free(win->touched);
    free(win);
}

void scw_win_set_prof(scw_win_t *win, int slot, const scw_prof_t *p)
{
    win->prof[slot & 1] = *p;
}

void scw_win_clear(scw_win_t *win)
{
    memset(win->tag, 0, sizeof(scw_tag_t) * (size_t)win->ring);
    memset(win->desc, 0, sizeof(scw_desc_t) * (size_t)win->ring);
    for (int i = 0; i < 3 * win->n_proc; i++) win->pending[i].active = 0;
}

long long scw_win_slot(const scw_win_t *win)
{
    return win->slot;
}

void scw_win_set_stop_run(scw_win_t *win, int run)
{
    win->stop_run = run < 2 ? 2 : run;
}

/* -------------------------------------------------------------------------- */
/* Floating-point check update                                                */
/* -------------------------------------------------------------------------- */

static double float_msg(const float_state_t *s, int row, int edge, double f)
{
    double m = (s->idx[row] == edge) ? s->min2[row] : s->min1[row];
    double mag = m - f > 0.0 ? m - f : 0.0;
    return (s->parity[row] ^ s->sign[edge]) ? -mag : mag;
}

static void float_update(const scw_prof_t *p, int z, int proc_index, const scw_desc_t *d,
                         int stop_armed, const double *post, const float_state_t *st_in,
                         float_state_t *st_out, double *delta, int *sat)
{
    int list_mat[96], list_row[96], list_col[96], list_shift[96], list_edge[96];
    int count = 0, edge = 0;
    int update = 1;
    int satisfied = 1;
    size_t cells = (size_t)96 * z;
    double *old_msg = (double *)malloc(sizeof(double) * cells);
    unsigned char *sgn = (unsigned char *)malloc(cells);
    double *min1 = (double *)malloc(sizeof(double) * 4 * (size_t)z);
    double *min2 = (double *)malloc(sizeof(double) * 4 * (size_t)z);
    int *idx = (int *)malloc(sizeof(int) * 4 * (size_t)z);
    unsigned char *parity = (unsigned char *)calloc(4 * (size_t)z, 1);
    unsigned char *read_sign = (unsigned char *)calloc(4 * (size_t)z, 1);
    float_state_t zero;

    memset(&zero, 0, sizeof(zero));
    for (int j = 0; j < 4; j++) zero.idx[j] = SCW_IDX_NONE;
    for (int c = 0; c < SCW_COLS; c++)
        for (int m = 0; m < SCW_MATS; m++)
            for (int j = 0; j < p->rows && j < 4; j++) {
                if (!p->nz[m][j][c]) continue;
                int masked = (m == 1 && d->mask_b1) || (m == 2 && d->mask_b2) || (m == 3 && d->mask_b3);
                if (!masked && count < 96) {
                    list_mat[count] = m;
                    list_row[count] = j;
                    list_col[count] = c;
                    list_shift[count] = ((p->shift[m][j][c] % z) + z) % z;
                    list_edge[count] = edge;
                    count++;
                }
                edge++;
            }
    memset(delta, 0, sizeof(double) * SCW_MATS * SCW_COLS * z);
    for (int i = 0; i < 4 * z; i++) {
        min1[i] = FLOAT_MIN_START;
        min2[i] = FLOAT_MIN_START;
        idx[i] = SCW_IDX_NONE;
    }

    /* Old messages, minima and signs in edge order */
    for (int i = 0; i < count; i++) {
        const double *src = post + (size_t)(list_mat[i] * SCW_COLS + list_col[i]) * z;
        int j = list_row[i];
        int e = list_edge[i];

        for (int zz = 0; zz < z; zz++) {
            const float_state_t *in = proc_index == 0 ? &zero : &st_in[zz];
            int bit = zz + list_shift[i] < z ? zz + list_shift[i] : zz + list_shift[i] - z;
            double l = src[bit];
            double r_old = float_msg(in, j, e, d->offset);
            double q = l - r_old;
            double mag = q < 0.0 ? -q : q;
            int at = j * z + zz;

            old_msg[(size_t)i * z + zz] = r_old;
            sgn[(size_t)i * z + zz] = q < 0.0;
            parity[at] ^= q < 0.0;
            read_sign[at] ^= l < 0.0;
            if (mag < min1[at]) {
                min2[at] = min1[at];
                min1[at] = mag;
                idx[at] = e;
            } else if (mag < min2[at]) {
                min2[at] = mag;
            }
        }
    }
    for (int i = 0; i < 4 * z; i++)
        if (read_sign[i]) satisfied = 0;
    if (stop_armed && satisfied) update = 0;

    /* New state and write-back */
    if (update) {
        for (int zz = 0; zz < z; zz++) {
            float_state_t *out = &st_out[zz];
            memset(out->sign, 0, sizeof(out->sign));
            for (int j = 0; j < 4; j++) {
                out->min1[j] = min1[j * z + zz];
                out->min2[j] = min2[j * z + zz];
                out->idx[j] = idx[j * z + zz];
                out->parity[j] = parity[j * z + zz];
            }
        }
        for (int i = 0; i < count; i++) {
            double *dst = delta + (size_t)(list_mat[i] * SCW_COLS + list_col[i]) * z;
            int j = list_row[i];
            int e = list_edge[i];

            for (int zz = 0; zz < z; zz++) {
                int bit = zz + list_shift[i] < z ? zz + list_shift[i] : zz + list_shift[i] - z;
                int at = j * z + zz;
                double m = idx[at] == e ? min2[at] : min1[at];
                double r_new = m - d->offset > 0.0 ? m - d->offset : 0.0;
                if (parity[at] ^ sgn[(size_t)i * z + zz]) r_new = -r_new;
                st_out[zz].sign[e] = sgn[(size_t)i * z + zz];
                dst[bit] += r_new - old_msg[(size_t)i * z + zz];
            }
        }
    } else {
        for (int zz = 0; zz < z; zz++) st_out[zz] = proc_index == 0 ? zero : st_in[zz];
    }
    *sat = satisfied;

    free(old_msg);
    free(sgn);
    free(min1);
    free(min2);
    free(idx);
    free(parity);
    free(read_sign);
}

/* -------------------------------------------------------------------------- */
/* Slot step                                                                  */
/* -------------------------------------------------------------------------- */

static int clamp_post(int v)
{
    if (v > SCW_POST_MAX) return SCW_POST_MAX;
    if (v < -SCW_POST_MAX) return -SCW_POST_MAX;
    return v;
}

int scw_win_step(scw_win_t *win, const scw_tag_t *tag, const scw_desc_t *desc,
                 const int *entry, const double *entry_float,
                 const int *channel, scw_exit_t *out)
{
    int z = win->z;
    int size = win->pos_size;
    long long s = win->slot;
    long long leaving = s - 3 * win->n_proc - 4;
    pending_t *due = &win->pending[(s % 3) * win->n_proc];
    int exited = 0;

    /* Write-backs of slot s-3. The B3 delta of processor i and the B0 delta
       of processor i+1 reach one position, so the deltas of a position are
       summed in full precision and limited once. */
    for (int i = 0; i < win->n_proc; i++) {
        if (!due[i].active) continue;
        for (int m = 0; m < SCW_MATS; m++) {
            long long q = due[i].row_block - m;
            int at = (int)(q % win->ring);
            if (q < 0) continue;
            win->touched[at] = 1;
            if (win->floating) {
                double *acc = win->sum_float + (size_t)at * size;
                const double *d = due[i].delta_float + (size_t)m * size;
                for (int b = 0; b < size; b++) acc[b] += d[b];
            } else {
                int *acc = win->sum + (size_t)at * size;
                const int *d = due[i].delta + (size_t)m * size;
                for (int b = 0; b < size; b++) acc[b] += d[b];
            }
        }
        due[i].active = 0;
    }
    for (int at = 0; at < win->ring; at++) {
        if (!win->touched[at]) continue;
        win->touched[at] = 0;
        if (win->floating) {
            double *post = win->post_float + (size_t)at * size;
            double *acc = win->sum_float + (size_t)at * size;
            for (int b = 0; b < size; b++) post[b] += acc[b];
            memset(acc, 0, sizeof(double) * (size_t)size);
        } else {
            int *post = win->post + (size_t)at * size;
            int *acc = win->sum + (size_t)at * size;
            for (int b = 0; b < size; b++) post[b] = clamp_post(post[b] + acc[b]);
            memset(acc, 0, sizeof(int) * (size_t)size);
        }
    }

    /* Exit */
    if (leaving >= 0) {
        int at = (int)(leaving % win->ring);
        for (int b = 0; b < size; b++) {
            if (win->floating) {
                double v = win->post_float[(size_t)at * size + b];
                win->exit_hard[b] = v < 0.0;
                win->exit_zero[b] = v == 0.0;
            } else {
                int v = win->post[(size_t)at * size + b];
                win->exit_hard[b] = v < 0;
                win->exit_zero[b] = v == 0;
            }
            win->exit_sign[b] = win->channel[(size_t)at * size + b] < 0;
        }
        out->number = leaving;
        out->tag = win->tag[at];
        out->desc = win->desc[at];
        out->hist_bin = win->record[at].hist;
        out->stop_proc = win->record[at].stop_proc;
        out->reads = win->record[at].reads;
        out->updates = win->record[at].updates;
        out->hard = win->exit_hard;
        out->zero = win->exit_zero;
        out->channel_sign = win->exit_sign;
        exited = 1;
    }

    /* Entry */
    {
        int at = (int)(s % win->ring);
        win->tag[at] = *tag;
        win->desc[at] = *desc;
        memset(&win->record[at], 0, sizeof(record_t));
        win->record[at].hist = win->n_proc;
        win->record[at].stop_proc = -1;
        for (int b = 0; b < size; b++) {
            if (win->floating) {
                win->post_float[(size_t)at * size + b] = entry_float ? entry_float[b] : 0.0;
                win->channel[(size_t)at * size + b] =
                    channel ? channel[b] : (entry_float && entry_float[b] < 0.0 ? -1 : 0);
            } else {
                win->post[(size_t)at * size + b] = entry ? clamp_post(entry[b]) : 0;
                win->channel[(size_t)at * size + b] = channel ? channel[b] : (entry ? entry[b] : 0);
            }
        }
    }

    /* Processors */
    for (int i = 0; i < win->n_proc; i++) {
        long long r = s - 3 * i - 1;
        int at, sat = 0, armed, stopped;
        const scw_desc_t *d;
        const scw_prof_t *p;
        record_t *rec;
        pending_t *pend = &due[i];

        pend->active = 0;
        if (r < 0) continue;
        at = (int)(r % win->ring);
        d = &win->desc[at];
        p = &win->prof[d->slot & 1];
        rec = &win->record[at];

        /* A processor that does not read the row block leaves it alone and
           clears its previous satisfied find. */
        if (!d->valid || d->skip || rec->stop || i >= d->iters) {
            rec->prev_sat = 0;
            rec->sat_run = 0;
            continue;
        }

        for (int m = 0; m < SCW_MATS; m++) {
            long long q = r - m;
            int qa = (int)(((q % win->ring) + win->ring) % win->ring);
            if (win->floating) {
                if (q < 0) memset(win->read_float + (size_t)m * size, 0, sizeof(double) * size);
                else memcpy(win->read_float + (size_t)m * size, win->post_float + (size_t)qa * size,
                            sizeof(double) * size);
            } else {
                if (q < 0) memset(win->read + (size_t)m * size, 0, sizeof(int) * size);
                else memcpy(win->read + (size_t)m * size, win->post + (size_t)qa * size,
                            sizeof(int) * size);
            }
        }

        armed = d->early_stop && rec->prev_sat && rec->sat_run >= win->stop_run - 1;
        if (win->floating) {
            float_update(p, z, i, d, armed, win->read_float, win->state_float + (size_t)at * z,
                         win->next_state_float, pend->delta_float, &sat);
            memcpy(win->state_float + (size_t)at * z, win->next_state_float,
                   sizeof(float_state_t) * z);
        } else {
            scw_ref_update_stop(p, z, i, armed, d->offset, d->mask_b1, d->mask_b2, d->mask_b3,
                                win->read, win->state + (size_t)at * z, win->next_state,
                                pend->delta, &sat);
            memcpy(win->state + (size_t)at * z, win->next_state, sizeof(scw_cstate_t) * z);
        }

        /* Record after processor i */
        stopped = armed && sat;
        rec->reads++;
        if (sat && rec->hist == win->n_proc) rec->hist = i;
        rec->prev_sat = sat;
        rec->sat_run = sat ? rec->sat_run + 1 : 0;
        if (stopped) {
            rec->stop = 1;
            rec->stop_proc = i;
        } else {
            rec->updates++;
            pend->active = 1;
            pend->row_block = r;
        }
    }

    win->slot++;
    return exited;
}
