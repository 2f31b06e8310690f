/* ========================================================================== */
/* test_boundary.c                                                            */
/* Post-FEC errors next to chain boundaries and mid-chain                     */
/* ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scw_chainsim.h"
#include "scw_check.h"
#include "scw_ref.h"

#define N_PROC 12
#define ITERS  12
#define OFFSET 1

typedef struct {
    long long boundary_bits, boundary_errors;
    long long mid_bits, mid_errors;
} split_t;

/* Boundary positions are the first M of a chain and the last M before its
   M termination positions, M being the profile's memory */
static void split(const scw_chainsim_result_t *r, int chain, int memory, split_t *s)
{
    memset(s, 0, sizeof(*s));
    for (int i = 0; i < chain && i < SCW_CHAINSIM_MAX_LEN; i++) {
        if (i < memory || i >= chain - 2 * memory) {
            s->boundary_bits += r->bits_at[i];
            s->boundary_errors += r->errors_at[i];
        } else {
            s->mid_bits += r->bits_at[i];
            s->mid_errors += r->errors_at[i];
        }
    }
}

int main(int argc, char **argv)
{
    const char *path = argc > 1 ? argv[1] : "../tests/cases/model_boundary.txt";
    FILE *f = fopen(path, "r");
    scw_check_t result = {0, 0};
    static scw_chainsim_result_t r;
    char line[256], detail[256];
    int cases = 0;

    if (!f) {
        scw_check(&result, 0, "boundary case file", path);
        return scw_check_done(&result, "test_boundary");
    }
    while (fgets(line, sizeof(line), f)) {
        int z, memory, chain, chains;
        long long seed;
        char rate[8];
        double level[2];
        scw_prof_t prof;
        split_t s[2];

        if (line[0] == '#' || line[0] == '\n') continue;
        if (sscanf(line, "%d %7s %d %lld %d %d %lf %lf", &z, rate, &memory, &seed, &chain, &chains, &level[0],
                   &level[1]) != 8 || (memory != 2 && memory != 3)) {
            scw_check(&result, 0, "boundary case line", line);
            continue;
        }
        scw_ref_prof_reference((strcmp(rate, "5/6") ? 1 : 0) + (memory == 3 ? 2 : 0), z, &prof);
        for (int l = 0; l < 2; l++) {
            scw_chainsim_cfg_t cfg;
            memset(&cfg, 0, sizeof(cfg));
            cfg.prof = &prof;
            cfg.z = z;
            cfg.n_proc = N_PROC;
            cfg.iters = ITERS;
            cfg.offset = OFFSET;
            cfg.ebn0_db = level[l];
            cfg.seed = (uint64_t)seed + (uint64_t)l;
            cfg.chain_len = chain;
            cfg.chains = chains;
            scw_chainsim_run(&cfg, &r, NULL);
            split(&r, chain, memory, &s[l]);
            printf("Z %3d  rate %s  memory %d  %5.2f dB  boundary %6lld errors in %9lld bits (BER %.2e)  "
                   "mid-chain %6lld errors in %9lld bits (BER %.2e)\n",
                   z, rate, memory, level[l], s[l].boundary_errors, s[l].boundary_bits,
                   (double)s[l].boundary_errors / (double)s[l].boundary_bits, s[l].mid_errors, s[l].mid_bits,
                   (double)s[l].mid_errors / (double)s[l].mid_bits);
        }
        snprintf(detail, sizeof(detail), "Z %d, rate %s, memory %d, %.2f dB, mid-chain %lld errors, boundary %lld errors",
                 z, rate, memory, level[0], s[0].mid_errors, s[0].boundary_errors);
        scw_check(&result, s[0].mid_bits > 0 && s[0].mid_errors == 0 && s[0].boundary_errors == 0,
                  "reconfiguration level error-free at boundaries and mid-chain", detail);
        cases++;
    }
    fclose(f);
    if (!cases) scw_check(&result, 0, "boundary cases", "none read");
    return scw_check_done(&result, "test_boundary");
}
