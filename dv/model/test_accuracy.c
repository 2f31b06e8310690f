/* ========================================================================== */
/* test_accuracy.c                                                            */
/* Fixed against floating point at post-FEC BER 1e-5                          */
/* ========================================================================== */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "scw_chainsim.h"
#include "scw_check.h"
#include "scw_ref.h"

#define Z            160
#define N_PROC       12
#define ITERS        12
#define OFFSET       1
#define TARGET_BER   1.0e-5
#define MAX_DB_GAP   0.15
#define MIN_ERRORS   100
#define MAX_POINTS   16
#define CLEAN_EBN0   6.0

typedef struct {
    char      rate[8];
    int       memory;
    long long seed;
    int       chain;
    int       coarse_positions;
    int       max_positions;
    int       target_errors;
    int       points;
    double    ebn0[MAX_POINTS];
} case_t;

static int read_case(const char *path, int index, case_t *c)
{
    FILE *f = fopen(path, "r");
    char line[512];
    int row = 0;

    if (!f) return -1;
    while (fgets(line, sizeof(line), f)) {
        char *at = line;
        int used;
        if (line[0] == '#' || line[0] == '\n') continue;
        if (row++ != index) continue;
        memset(c, 0, sizeof(*c));
        if (sscanf(at, "%7s %d %lld %d %d %d %d%n", c->rate, &c->memory, &c->seed, &c->chain,
                   &c->coarse_positions, &c->max_positions, &c->target_errors, &used) != 7)
            break;
        at += used;
        while (c->points < MAX_POINTS && sscanf(at, "%lf%n", &c->ebn0[c->points], &used) == 1) {
            c->points++;
            at += used;
        }
        fclose(f);
        return c->points >= 2 ? 0 : -1;
    }
    fclose(f);
    return -1;
}

typedef struct {
    long long bits;
    long long errors;
    long long row_blocks;
    long long updates;
    int       chunks;
} tally_t;

/* Decoders of a chunk */
#define RUN_PLAIN 1
#define RUN_STOP  2
#define RUN_FIXED 4

static int stop_run = 0;

/* Eb/N0 where log BER crosses the target between grid points, or NAN */
static double crossing(const case_t *c, const tally_t *t, long long *bracket_errors, int *floor_used)
{
    *floor_used = 0;
    for (int i = 0; i + 1 < c->points; i++) {
        double b0, b1;
        if (!t[i].bits || !t[i + 1].bits) continue;
        b0 = (double)t[i].errors / (double)t[i].bits;
        b1 = (double)t[i + 1].errors / (double)t[i + 1].bits;
        if (b0 >= TARGET_BER && b1 < TARGET_BER) {
            double l0, l1;
            if (t[i + 1].errors == 0) {
                /* One error is taken as the upper bound of an error-free point */
                b1 = 1.0 / (double)t[i + 1].bits;
                *floor_used = 1;
                if (b1 >= TARGET_BER) return NAN;
            }
            l0 = log10(b0);
            l1 = log10(b1);
            *bracket_errors = t[i].errors + t[i + 1].errors;
            return c->ebn0[i] + (log10(TARGET_BER) - l0) / (l1 - l0) * (c->ebn0[i + 1] - c->ebn0[i]);
        }
    }
    return NAN;
}

/* Lower grid point of the crossing, or -1 */
static int bracket(const case_t *c, const tally_t *t)
{
    int at = -1;
    for (int i = 0; i + 1 < c->points; i++)
        if (t[i].bits && t[i + 1].bits && (double)t[i].errors / (double)t[i].bits >= TARGET_BER &&
            (double)t[i + 1].errors / (double)t[i + 1].bits < TARGET_BER)
            at = i;
    return at;
}

static void add(tally_t *t, const scw_chainsim_result_t *r)
{
    t->bits += r->bits;
    t->errors += r->errors;
    t->row_blocks += r->row_blocks;
    t->updates += r->updates;
    t->chunks++;
}

/* Chunk k of a point carries the same noise in every decoder */
static void chunk_config(const case_t *c, const scw_prof_t *prof, int point, int chunk,
                         scw_chainsim_cfg_t *cfg)
{
    memset(cfg, 0, sizeof(*cfg));
    cfg->prof = prof;
    cfg->z = Z;
    cfg->n_proc = N_PROC;
    cfg->iters = ITERS;
    cfg->offset = OFFSET;
    cfg->ebn0_db = c->ebn0[point];
    cfg->seed = (uint64_t)c->seed * 1000003u + (uint64_t)(point * 1000 + chunk);
    cfg->chain_len = c->chain;
    cfg->chains = 1;
    cfg->stop_run = stop_run;
}

static void run_chunk(const case_t *c, const scw_prof_t *prof, int point, int which, tally_t *fixed_tally,
                      tally_t *float_tally, tally_t *stop_tally)
{
    static scw_chainsim_result_t fixed, floating;
    scw_chainsim_cfg_t cfg;

    if (which & RUN_PLAIN) {
        chunk_config(c, prof, point, fixed_tally->chunks, &cfg);
        scw_chainsim_run(&cfg, &fixed, &floating);
        add(fixed_tally, &fixed);
        add(float_tally, &floating);
    }
    if (which & RUN_STOP) {
        chunk_config(c, prof, point, stop_tally->chunks, &cfg);
        cfg.early_stop = 1;
        scw_chainsim_run(&cfg, &fixed, NULL);
        add(stop_tally, &fixed);
    }
    if (which & RUN_FIXED) {
        chunk_config(c, prof, point, fixed_tally->chunks, &cfg);
        scw_chainsim_run(&cfg, &fixed, NULL);
        add(fixed_tally, &fixed);
    }
}

/* More chunks at the two points around the crossing of t, on the decoders
   of which, until the bracket holds enough errors. Returns 0 when done. */
static int refine(const case_t *c, const scw_prof_t *prof, const tally_t *t, const tally_t *count, int which,
                  tally_t *tq, tally_t *tf, tally_t *ts)
{
    long long around = 0;
    int floor_used, at;

    if (isnan(crossing(c, t, &around, &floor_used))) return 0;
    at = bracket(c, t);
    if (at < 0 || around >= MIN_ERRORS + MIN_ERRORS / 2) return 0;
    for (int i = at; i <= at + 1; i++)
        if ((long long)(count[i].chunks + 1) * c->chain <= c->max_positions) {
            run_chunk(c, prof, i, which, &tq[i], &tf[i], &ts[i]);
            return 1;
        }
    return 0;
}

static int check_crossing(scw_check_t *result, const case_t *c, const char *name, const tally_t *fixed,
                          const tally_t *floating, double *gap)
{
    char detail[256];
    double x_fixed, x_float;
    long long e_fixed = 0, e_float = 0;
    int floor_fixed, floor_float;

    x_fixed = crossing(c, fixed, &e_fixed, &floor_fixed);
    x_float = crossing(c, floating, &e_float, &floor_float);
    *gap = x_fixed - x_float;
    printf("rate %s memory %d  crossing of BER 1e-5, %s: fixed %.3f dB, floating %.3f dB, difference %.3f dB\n",
           c->rate, c->memory, name, x_fixed, x_float, x_fixed - x_float);

    snprintf(detail, sizeof(detail), "rate %s memory %d, %s, fixed %.3f dB, floating %.3f dB", c->rate,
             c->memory, name, x_fixed, x_float);
    scw_check(result, !isnan(x_fixed) && !isnan(x_float), "BER 1e-5 crossing inside the grid", detail);
    snprintf(detail, sizeof(detail), "rate %s memory %d, %s, %lld fixed and %lld floating errors at the "
             "bracketing points%s", c->rate, c->memory, name, e_fixed, e_float,
             floor_fixed || floor_float ? ", an error-free point bounded by one error" : "");
    scw_check(result, e_fixed >= MIN_ERRORS && e_float >= MIN_ERRORS, "errors around the crossing", detail);
    snprintf(detail, sizeof(detail), "rate %s memory %d, %s, difference %.3f dB, limit %.2f dB", c->rate,
             c->memory, name, x_fixed - x_float, MAX_DB_GAP);
    scw_check(result, !isnan(x_fixed) && !isnan(x_float) && fabs(x_fixed - x_float) <= MAX_DB_GAP,
              "fixed point within 0.15 dB of floating point", detail);
    return 0;
}

int main(int argc, char **argv)
{
    const char *path = "../tests/cases/model_accuracy.txt";
    int index = 0;
    scw_check_t result = {0, 0};
    char detail[256];
    tally_t tf[MAX_POINTS], tq[MAX_POINTS], ts[MAX_POINTS];
    scw_prof_t prof;
    case_t c;
    double gap_plain, gap_stop;
    int which;
    clock_t start = clock(), plain_end;
    double plain_seconds;

    for (int a = 1, plain = 0; a < argc; a++) {
        if (!strcmp(argv[a], "--stop-run") && a + 1 < argc) stop_run = atoi(argv[++a]);
        else if (plain++ == 0) index = atoi(argv[a]);
        else path = argv[a];
    }

    if (read_case(path, index, &c) || (strcmp(c.rate, "5/6") && strcmp(c.rate, "7/8")) ||
        (c.memory != 2 && c.memory != 3)) {
        snprintf(detail, sizeof(detail), "cannot read case %d of %s", index, path);
        scw_check(&result, 0, "accuracy case file", detail);
        return scw_check_done(&result, "test_accuracy");
    }
    scw_ref_prof_reference((strcmp(c.rate, "5/6") ? 1 : 0) + (c.memory == 3 ? 2 : 0), Z, &prof);
    memset(tq, 0, sizeof(tq));
    memset(tf, 0, sizeof(tf));
    memset(ts, 0, sizeof(ts));

    /* Both decoders without stopping see the same noise at every point */
    for (int i = 0; i < c.points; i++)
        while ((tq[i].errors < c.target_errors || tf[i].errors < c.target_errors) &&
               (long long)tq[i].chunks * c.chain < c.coarse_positions)
            run_chunk(&c, &prof, i, RUN_PLAIN, &tq[i], &tf[i], &ts[i]);
    for (int pass = 0; pass < 64; pass++)
        if (!refine(&c, &prof, tq, tq, RUN_PLAIN, tq, tf, ts) && !refine(&c, &prof, tf, tq, RUN_PLAIN, tq, tf, ts))
            break;
    plain_end = clock();
    plain_seconds = (double)(plain_end - start) / CLOCKS_PER_SEC;

    /* Fixed point with early stopping, on the same noise chunk by chunk.
       The points around the crossing without stopping go first, and the
       others run only when the crossing lies elsewhere. */
    which = bracket(&c, tq);
    for (int round = 0; round < 2; round++) {
        long long around;
        int floor_used;
        for (int i = 0; i < c.points; i++) {
            if (round == 0 && which >= 0 && i != which && i != which + 1) continue;
            while (ts[i].chunks < tq[i].chunks)
                run_chunk(&c, &prof, i, RUN_STOP, &tq[i], &tf[i], &ts[i]);
        }
        if (!isnan(crossing(&c, ts, &around, &floor_used))) break;
    }
    for (int pass = 0; pass < 64; pass++)
        if (!refine(&c, &prof, ts, ts, RUN_STOP, tq, tf, ts)) break;

    for (int i = 0; i < c.points; i++) {
        printf("rate %s memory %d  Eb/N0 %.2f dB  bits %lld  fixed %lld errors BER %.3e  floating %lld errors "
               "BER %.3e  iterations %.3f\n",
               c.rate, c.memory, c.ebn0[i], tq[i].bits, tq[i].errors, (double)tq[i].errors / (double)tq[i].bits,
               tf[i].errors, (double)tf[i].errors / (double)tf[i].bits,
               (double)tq[i].updates / (double)tq[i].row_blocks);
        if (ts[i].bits)
            printf("rate %s memory %d  Eb/N0 %.2f dB  bits %lld  fixed with stopping %lld errors BER %.3e  "
                   "iterations %.3f\n",
                   c.rate, c.memory, c.ebn0[i], ts[i].bits, ts[i].errors, (double)ts[i].errors / (double)ts[i].bits,
                   (double)ts[i].updates / (double)ts[i].row_blocks);
    }

    check_crossing(&result, &c, "stopping off", tq, tf, &gap_plain);
    check_crossing(&result, &c, "fixed point with stopping", ts, tf, &gap_stop);

    /* Iterations at the reconfiguration level */
    {
        tally_t clean[2];
        case_t level = c;
        level.ebn0[0] = CLEAN_EBN0;
        memset(clean, 0, sizeof(clean));
        run_chunk(&level, &prof, 0, RUN_FIXED | RUN_STOP, &clean[0], NULL, &clean[1]);
        printf("rate %s memory %d  Eb/N0 %.2f dB  bits %lld  errors %lld without and %lld with stopping  "
               "iterations %.3f without and %.3f with stopping\n",
               c.rate, c.memory, CLEAN_EBN0, clean[1].bits, clean[0].errors, clean[1].errors,
               (double)clean[0].updates / (double)clean[0].row_blocks,
               (double)clean[1].updates / (double)clean[1].row_blocks);
        snprintf(detail, sizeof(detail), "rate %s memory %d, %.1f dB, %lld bits, %lld errors, %.3f iterations",
                 c.rate, c.memory, CLEAN_EBN0, clean[1].bits, clean[1].errors,
                 (double)clean[1].updates / (double)clean[1].row_blocks);
        scw_check(&result, clean[1].bits > 0 && clean[1].errors == 0 && clean[0].errors == 0,
                  "error-free with stopping at the reconfiguration level", detail);
    }
    printf("rate %s memory %d  stopping adds %.3f dB; %.0f s without stopping, %.0f s with it\n", c.rate,
           c.memory, gap_stop - gap_plain, plain_seconds, (double)(clock() - plain_end) / CLOCKS_PER_SEC);
    return scw_check_done(&result, "test_accuracy");
}
