/* ========================================================================== */
/* test_align_hits.c                                                          */
/* Alignment word look-alikes near the frame start                            */
/* ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scw_check.h"
#include "scw_frame.h"
#include "scw_ref.h"

#define TAIL_BITS     63
#define FIRST_BITS    640
#define REGION_BITS   (TAIL_BITS + FIRST_BITS + 63)
#define FIELD_BITS    7
#define HIT_MAX_DIST  8
#define SHOW_HITS     4

static scw_check_t result;
static char detail[512];

/* One frame start as the aligner sees it: line bits -63 to 702, each known
   (with its value) or free */
typedef struct {
    unsigned char known[REGION_BITS];
    unsigned char value[REGION_BITS];
} region_t;

typedef struct {
    int slot;
    int fields;
    int blocks;
} frame_case_t;

typedef struct {
    int          dist[2];
    int          free_bits;
    frame_case_t at[2];
} shift_result_t;

typedef struct {
    char name[64];
    int  z;
    int  rate;
    int  xfail;
    char reason[256];
} case_t;

/* -------------------------------------------------------------------------- */
/* Frame start                                                                */
/* -------------------------------------------------------------------------- */

/* The tail of the previous frame is parity of its position 11, which follows
   that frame's payload, so it is taken as free. Client payload of a valid
   slot is free, and an idle slot is zero filled. */
static void build_region(region_t *r, const unsigned char *prbs, unsigned long long aw, int slots,
                         const frame_case_t *c)
{
    memset(r, 0, sizeof(*r));
    for (int n = 0; n < FIRST_BITS + 63; n++) {
        int at = n + TAIL_BITS;
        int bit = 0;

        if (n < SCW_AW_BITS) {
            r->known[at] = 1;
            r->value[at] = (unsigned char)(((aw >> n) & 1u) ^ (unsigned)c->slot);
            continue;
        }
        if (n >= SCW_OH_BITS && c->blocks > 0) continue;
        if (n == SCW_OH_SLOT) bit = c->slot;
        else if (n > SCW_OH_SLOT && n <= SCW_OH_LAST) bit = (c->fields >> (n - SCW_OH_SLOT - 1)) & 1;
        else if (n >= SCW_OH_MAP && n < SCW_OH_MAP + slots) bit = n - SCW_OH_MAP < c->blocks;
        r->known[at] = 1;
        r->value[at] = (unsigned char)(bit ^ prbs[n]);
    }
}

/* Smallest distance to the AW (0) and to its complement (1) of the window
   starting at line bit shift, free bits matching */
static void window_dist(const region_t *r, unsigned long long aw, int shift, int dist[2], int *free_bits)
{
    dist[0] = dist[1] = 0;
    *free_bits = 0;
    for (int i = 0; i < SCW_AW_BITS; i++) {
        int at = shift + i + TAIL_BITS;
        int want = (int)((aw >> i) & 1u);
        if (!r->known[at]) {
            (*free_bits)++;
            continue;
        }
        if (r->value[at] != want) dist[0]++;
        else dist[1]++;
    }
}

/* -------------------------------------------------------------------------- */
/* One circulant size and rate                                                */
/* -------------------------------------------------------------------------- */

static void run_case(const case_t *tc)
{
    int k = SCW_COLS - (tc->rate ? 3 : 4);
    int slots = scw_frame_slots(k, tc->z);
    int shifts = TAIL_BITS + FIRST_BITS;
    unsigned long long aw = scw_ref_align_word();
    unsigned char *prbs = (unsigned char *)malloc((size_t)SCW_WORDS_PER_FRAME * 4 * tc->z);
    shift_result_t *best = (shift_result_t *)malloc(sizeof(shift_result_t) * (size_t)shifts);
    region_t *region = (region_t *)malloc(sizeof(region_t));
    int hits = 0, hits_fixed = 0, shown = 0;
    int fixed_min = SCW_AW_BITS, fixed_shift = 0, fixed_pol = 0;
    int idle_min = SCW_AW_BITS, idle_shift = 0;
    frame_case_t c;

    scw_frame_prbs(prbs, SCW_WORDS_PER_FRAME * 4 * tc->z);
    for (int s = 0; s < shifts; s++) {
        best[s].dist[0] = best[s].dist[1] = SCW_AW_BITS + 1;
        best[s].free_bits = 0;
    }

    /* Every slot, field value and valid-map length */
    for (c.slot = 0; c.slot < 2; c.slot++)
        for (c.fields = 0; c.fields < (1 << FIELD_BITS); c.fields++)
            for (c.blocks = 0; c.blocks <= slots; c.blocks++) {
                build_region(region, prbs, aw, slots, &c);
                for (int s = 0; s < shifts; s++) {
                    int shift = s - TAIL_BITS;
                    int dist[2], free_bits;
                    if (shift == 0) continue;
                    window_dist(region, aw, shift, dist, &free_bits);
                    for (int pol = 0; pol < 2; pol++)
                        if (dist[pol] < best[s].dist[pol]) {
                            best[s].dist[pol] = dist[pol];
                            best[s].at[pol] = c;
                            if (dist[pol] <= HIT_MAX_DIST) best[s].free_bits = free_bits;
                        }
                    if (free_bits == 0)
                        for (int pol = 0; pol < 2; pol++)
                            if (dist[pol] < fixed_min) {
                                fixed_min = dist[pol];
                                fixed_shift = shift;
                                fixed_pol = pol;
                            }
                    if (c.blocks == 0 && shift > 0 && dist[0] < idle_min) {
                        idle_min = dist[0];
                        idle_shift = shift;
                    }
                    if (c.blocks == 0 && shift > 0 && dist[1] < idle_min) {
                        idle_min = dist[1];
                        idle_shift = shift;
                    }
                }
            }

    /* Hits, shown with the field values that give them */
    for (int s = 0; s < shifts; s++) {
        int shift = s - TAIL_BITS;
        if (shift == 0) continue;
        for (int pol = 0; pol < 2; pol++) {
            const frame_case_t *at = &best[s].at[pol];
            if (best[s].dist[pol] > HIT_MAX_DIST) continue;
            hits++;
            if (best[s].free_bits < SCW_AW_BITS - HIT_MAX_DIST) hits_fixed++;
            if (shown < SHOW_HITS || best[s].free_bits < SCW_AW_BITS - HIT_MAX_DIST) {
                shown++;
                printf("hit: %s shift %d, distance %d to the %s, %d free bits, slot %d, "
                       "announce %d, target %d, countdown %d, last %d, %d valid blocks\n",
                       tc->name, shift, best[s].dist[pol], pol ? "complement" : "AW",
                       best[s].free_bits, at->slot, at->fields & 1, (at->fields >> 1) & 1,
                       (at->fields >> 2) & 15, (at->fields >> 6) & 1, at->blocks);
            }
        }
    }

    snprintf(detail, sizeof(detail),
             "Z %d, rate %s, shifts %d to %d, %d possible hits (%d with fewer than %d free bits), "
             "smallest distance %d of windows with no free bit (shift %d, %s), %d over an idle frame "
             "(shift %d)",
             tc->z, tc->rate ? "7/8" : "5/6", -TAIL_BITS, FIRST_BITS - 1, hits, hits_fixed,
             SCW_AW_BITS - HIT_MAX_DIST, fixed_min, fixed_shift, fixed_pol ? "complement" : "AW",
             idle_min, idle_shift);
    /* The overhead fields alone, without payload or the previous frame */
    {
        char name[96];
        int clear = fixed_min > HIT_MAX_DIST && idle_min > HIT_MAX_DIST;
        snprintf(name, sizeof(name), "%s without free bits", tc->name);
        scw_check(&result, clear, name,
                  clear ? "no look-alike over the fixed fields or an idle frame"
                        : "look-alike over the fixed fields or an idle frame");
    }

    if (hits == 0) {
        scw_check(&result, 1, tc->name, detail);
    } else if (tc->xfail) {
        printf("XFAIL %s: %s (%s)\n", tc->name, detail, tc->reason);
    } else {
        scw_check(&result, 0, tc->name, detail);
    }

    free(prbs);
    free(best);
    free(region);
}

/* -------------------------------------------------------------------------- */
/* Case list                                                                  */
/* -------------------------------------------------------------------------- */

static char *trim(char *text)
{
    char *end;
    while (*text == ' ' || *text == '\t') text++;
    end = text + strlen(text);
    while (end > text && (end[-1] == ' ' || end[-1] == '\t' || end[-1] == '\n' || end[-1] == '\r')) end--;
    *end = 0;
    return text;
}

int main(int argc, char **argv)
{
    const char *path = argc > 1 ? argv[1] : "../tests/cases/model_align_hits.txt";
    FILE *f = fopen(path, "r");
    char line[512];
    int cases = 0;

    if (!f) {
        scw_check(&result, 0, "alignment word look-alikes", "case list missing");
        return scw_check_done(&result, "test_align_hits");
    }
    while (fgets(line, sizeof(line), f)) {
        char *field[4];
        char *cursor = line;
        int count = 0;
        case_t tc;

        if (line[0] == '#' || trim(line)[0] == 0) continue;
        while (count < 4 && (field[count] = strtok(count ? NULL : cursor, "|")) != NULL) count++;
        if (count != 4) {
            scw_check(&result, 0, "alignment word look-alikes", "unparsed case line");
            continue;
        }
        memset(&tc, 0, sizeof(tc));
        snprintf(tc.name, sizeof(tc.name), "%s", trim(field[0]));
        tc.z = atoi(trim(field[1]));
        tc.rate = strcmp(trim(field[2]), "7/8") == 0;
        if (strncmp(trim(field[3]), "xfail:", 6) == 0) {
            tc.xfail = 1;
            snprintf(tc.reason, sizeof(tc.reason), "%s", trim(field[3]) + 6);
        } else if (strcmp(trim(field[3]), "ok") != 0) {
            scw_check(&result, 0, tc.name, "unknown status");
            continue;
        }
        if (tc.z != 40 && tc.z != 160) {
            scw_check(&result, 0, tc.name, "circulant size not 40 or 160");
            continue;
        }
        run_case(&tc);
        cases++;
    }
    fclose(f);
    if (cases == 0) scw_check(&result, 0, "alignment word look-alikes", "no case run");
    return scw_check_done(&result, "test_align_hits");
}
