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
    int       chunks;
} tally_t;

/* Eb/N0 where log BER crosses the target between grid points, or NAN */
static double crossing(const case_t *c, const tally_t *t, long long *bracket_errors, int *floor_used)
{
    *floor_used = 0;
    for (int i = 0; i + 1 < c->points; i++) {
        double b0 = (double)t[i].errors / (double)t[i].bits;
        double b1 = (double)t[i + 1].errors / (double)t[i + 1].bits;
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

static void run_chunk(const case_t *c, const scw_prof_t *prof, int point, tally_t *fixed_tally,
                      tally_t *float_tally)
{
    static scw_chainsim_result_t fixed, floating;
    scw_chainsim_cfg_t cfg;

    cfg.prof = prof;
    cfg.z = Z;
    cfg.n_proc = N_PROC;
    cfg.iters = ITERS;
    cfg.offset = OFFSET;
    cfg.ebn0_db = c->ebn0[point];
    cfg.seed = (uint64_t)c->seed * 1000003u + (uint64_t)(point * 1000 + fixed_tally->chunks);
    cfg.chain_len = c->chain;
    cfg.chains = 1;
    scw_chainsim_run(&cfg, &fixed, &floating);
    fixed_tally->bits += fixed.bits;
    fixed_tally->errors += fixed.errors;
    fixed_tally->chunks++;
    float_tally->bits += floating.bits;
    float_tally->errors += floating.errors;
    float_tally->chunks++;
}

int main(int argc, char **argv)
{
    const char *path = argc > 2 ? argv[2] : "../tests/cases/model_accuracy.txt";
    int index = argc > 1 ? atoi(argv[1]) : 0;
    scw_check_t result = {0, 0};
    char detail[256];
    tally_t tf[MAX_POINTS], tq[MAX_POINTS];
    scw_prof_t prof;
    case_t c;
    double x_fixed, x_float;
    long long e_fixed = 0, e_float = 0;
    int floor_fixed, floor_float;
    clock_t start = clock();

    if (read_case(path, index, &c) || (strcmp(c.rate, "5/6") && strcmp(c.rate, "7/8")) ||
        (c.memory != 2 && c.memory != 3)) {
        snprintf(detail, sizeof(detail), "cannot read case %d of %s", index, path);
        scw_check(&result, 0, "accuracy case file", detail);
        return scw_check_done(&result, "test_accuracy");
    }
    scw_ref_prof_reference((strcmp(c.rate, "5/6") ? 1 : 0) + (c.memory == 3 ? 2 : 0), Z, &prof);

    /* Both decoders see the same noise at every point */
    memset(tq, 0, sizeof(tq));
    memset(tf, 0, sizeof(tf));
    for (int i = 0; i < c.points; i++)
        while ((tq[i].errors < c.target_errors || tf[i].errors < c.target_errors) &&
               (long long)tq[i].chunks * c.chain < c.coarse_positions)
            run_chunk(&c, &prof, i, &tq[i], &tf[i]);

    /* More bits at the points around each crossing */
    for (int pass = 0; pass < 64; pass++) {
        int more = -1;
        for (int d = 0; d < 2 && more < 0; d++) {
            tally_t *t = d ? tf : tq;
            long long around = 0;
            int floor_used, at = -1;
            if (isnan(crossing(&c, t, &around, &floor_used))) continue;
            for (int i = 0; i + 1 < c.points; i++)
                if ((double)t[i].errors / (double)t[i].bits >= TARGET_BER &&
                    (double)t[i + 1].errors / (double)t[i + 1].bits < TARGET_BER)
                    at = i;
            if (at < 0 || around >= MIN_ERRORS + MIN_ERRORS / 2) continue;
            for (int i = at; i <= at + 1 && more < 0; i++)
                if ((long long)(tq[i].chunks + 1) * c.chain <= c.max_positions) more = i;
        }
        if (more < 0) break;
        run_chunk(&c, &prof, more, &tq[more], &tf[more]);
    }

    for (int i = 0; i < c.points; i++)
        printf("rate %s memory %d  Eb/N0 %.2f dB  bits %lld  fixed %lld errors BER %.3e  floating %lld errors "
               "BER %.3e\n",
               c.rate, c.memory, c.ebn0[i], tq[i].bits, tq[i].errors, (double)tq[i].errors / (double)tq[i].bits,
               tf[i].errors, (double)tf[i].errors / (double)tf[i].bits);

    x_fixed = crossing(&c, tq, &e_fixed, &floor_fixed);
    x_float = crossing(&c, tf, &e_float, &floor_float);
    printf("rate %s memory %d  crossing of BER 1e-5: fixed %.3f dB, floating %.3f dB, difference %.3f dB "
           "(%.0f s)\n",
           c.rate, c.memory, x_fixed, x_float, x_fixed - x_float, (double)(clock() - start) / CLOCKS_PER_SEC);

    snprintf(detail, sizeof(detail), "rate %s memory %d, fixed %.3f dB, floating %.3f dB", c.rate, c.memory,
             x_fixed, x_float);
    scw_check(&result, !isnan(x_fixed) && !isnan(x_float), "BER 1e-5 crossing inside the grid", detail);
    snprintf(detail, sizeof(detail),
             "rate %s memory %d, %lld fixed and %lld floating errors at the bracketing points%s", c.rate,
             c.memory, e_fixed, e_float, floor_fixed || floor_float ? ", an error-free point bounded by one error" : "");
    scw_check(&result, e_fixed >= MIN_ERRORS && e_float >= MIN_ERRORS, "errors around the crossing", detail);
    snprintf(detail, sizeof(detail), "rate %s memory %d, difference %.3f dB, limit %.2f dB", c.rate, c.memory,
             x_fixed - x_float, MAX_DB_GAP);
    scw_check(&result, !isnan(x_fixed) && !isnan(x_float) && fabs(x_fixed - x_float) <= MAX_DB_GAP,
              "fixed point within 0.15 dB of floating point", detail);
    return scw_check_done(&result, "test_accuracy");
}
