/* ========================================================================== */
/* test_release.c                                                             */
/* Memory-2 decoding against the recorded release 1.0 model                   */
/* ========================================================================== */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scw_chan.h"
#include "scw_check.h"
#include "scw_ref.h"
#include "scw_rx.h"
#include "scw_tx.h"

#define MAX_LINES  256
#define ORIGIN     100
#define LEAD       8

/* The entry delay, the window and the verdict each grew by one slot, so a
   count of the receive path comes 6, 12 or 18 words later than in release
   1.0. The aligner counts keep their time. */
#define SHIFT_ENTRY 6
#define SHIFT_EXIT  12
#define SHIFT_JUDGE 18

typedef struct {
    const char *name;
    int         z;
    int         n_proc;
    int         frames;
    int         switches;
    double      ebn0;
    long long   dec_word;
    int         dec_iters;
    long long   burst_word;
    int         burst_kind;
    int         burst_words;
    int         kill_commit_aw;
    int         compare_frames;
    int         compare_blocks;
} scenario_t;

/* Memory-2 runs with noise, switches, an iteration change, a zero burst over
   an overhead, an input gap and a lost commit AW, but no loss of lock,
   because the cut of counts at a loss of lock is tied to the aligner */
static const scenario_t scenarios[] = {
    {"z40p12_switch", 40, 12, 70, 2, 4.2, 72 * 10, 4, 72 * 30, SCW_BURST_ZERO, 6, 0, 60, 450},
    {"z40p12_aw_gap", 40, 12, 60, 2, 4.6, -1, 0, 72 * 25 + 12, SCW_BURST_GAP, 6, 1, 50, 380},
    {"z40p3_noisy", 40, 3, 50, 1, 5.2, 72 * 5, 2, -1, 0, 0, 0, 42, 320},
    {"z160p12_noisy", 160, 12, 14, 0, 3.6, -1, 0, -1, 0, 0, 0, 8, 200},
};

#define SCENARIOS ((int)(sizeof(scenarios) / sizeof(scenarios[0])))

/* -------------------------------------------------------------------------- */
/* Digests                                                                    */
/* -------------------------------------------------------------------------- */

static void fnv(uint64_t *h, const void *data, size_t size)
{
    const unsigned char *p = (const unsigned char *)data;
    for (size_t i = 0; i < size; i++) {
        *h ^= p[i];
        *h *= 1099511628211ull;
    }
}

typedef struct {
    int      z;
    int      limit;
    int      frames;
    uint64_t digest;
} frame_digest_t;

static void frame_hook(void *user, long long frame_number, int slot, int last,
                       const unsigned char *info_bits, const int *uncorrectable, int k)
{
    frame_digest_t *d = (frame_digest_t *)user;

    if (frame_number >= d->limit) return;
    fnv(&d->digest, &frame_number, sizeof(frame_number));
    fnv(&d->digest, &slot, sizeof(slot));
    fnv(&d->digest, &last, sizeof(last));
    fnv(&d->digest, &k, sizeof(k));
    fnv(&d->digest, uncorrectable, sizeof(int) * 12);
    fnv(&d->digest, info_bits, (size_t)12 * (size_t)k * (size_t)d->z);
    d->frames++;
}

/* -------------------------------------------------------------------------- */
/* Run                                                                        */
/* -------------------------------------------------------------------------- */

typedef struct {
    char               key[64];
    unsigned long long value;
} line_t;

static void add(line_t *lines, int *n, const char *scenario, const char *key, unsigned long long value)
{
    if (*n >= MAX_LINES) return;
    snprintf(lines[*n].key, sizeof(lines[*n].key), "%s.%s", scenario, key);
    lines[*n].value = value;
    (*n)++;
}

static void read_counters(scw_rx_t *rx, int n_proc, int group, unsigned long long *out)
{
    static const int aligner[] = {SCW_CNT_LOCK_GAIN, SCW_CNT_LOCK_LOSS, SCW_CNT_AW_MISS, SCW_CNT_GAP_WORDS};
    static const int entry[] = {SCW_CNT_RX_SWITCHES, SCW_CNT_UNANNOUNCED};
    static const int exits[] = {SCW_CNT_CORR, SCW_CNT_DEC};
    int n = 0;

    if (group == 0)
        for (int i = 0; i < 4; i++) out[n++] = scw_rx_counter(rx, aligner[i]);
    if (group == 1)
        for (int i = 0; i < 2; i++) out[n++] = scw_rx_counter(rx, entry[i]);
    if (group == 2) {
        for (int i = 0; i < 2; i++) out[n++] = scw_rx_counter(rx, exits[i]);
        for (int b = 0; b <= n_proc; b++) out[n++] = scw_rx_hist(rx, b);
    }
    if (group == 3) out[n++] = scw_rx_counter(rx, SCW_CNT_UNCORR_POS);
}

static int run(const scenario_t *s, int release_timing, line_t *lines, int *n)
{
    static const char *group_names[4] = {"aligner", "entry", "exit", "judge"};
    static const int shifts[4] = {0, SHIFT_ENTRY, SHIFT_EXIT, SHIFT_JUDGE};
    int z = s->z;
    int w = 4 * z;
    long long end = ORIGIN + 72LL * s->frames;
    scw_tx_t *tx = scw_tx_new(z);
    scw_rx_t *rx = scw_rx_new(z, s->n_proc);
    scw_chan_t *ch = scw_chan_new(z, 20.0 / 24.0, s->ebn0, 0x7001);
    scw_rng_t rng;
    frame_digest_t frames = {0, 0, 0, 14695981039346656037ull};
    uint64_t block_digest = 14695981039346656037ull;
    unsigned long long counts[4][16];
    unsigned char *bits = (unsigned char *)calloc((size_t)w, 1);
    int *llr = (int *)malloc(sizeof(int) * (size_t)w);
    uint32_t word[32];
    scw_prof_t prof[2];
    int arms = 0, blocks = 0, ok = 1;

    frames.z = z;
    frames.limit = s->compare_frames;
    scw_rng_seed(&rng, 0x7002);
    for (int slot = 0; slot < 2; slot++) {
        scw_ref_prof_reference(slot, z, &prof[slot]);
        scw_tx_set_slot(tx, slot, &prof[slot], 1);
        scw_rx_set_slot(rx, slot, &prof[slot], 1);
    }
    if (s->dec_word >= 0) {
        scw_rx_set_dec(rx, s->dec_word, s->dec_iters, 1);
        scw_rx_set_dec(rx, s->dec_word + 72 * 4, s->n_proc, 2);
        scw_rx_set_dec(rx, s->dec_word + 72 * 8, s->n_proc, 1);
    }
    scw_rx_set_frame_hook(rx, frame_hook, &frames);
    scw_tx_start(tx, ORIGIN, 0);

    /* Line and client, with the counts taken at their own word */
    for (long long cycle = 0; cycle <= end + SHIFT_JUDGE; cycle++) {
        scw_tx_status_t st;
        scw_rx_block_t blk;

        if (scw_tx_blocks_taken(tx) - scw_tx_blocks_framed(tx) < 79 && scw_rng_next(&rng) % 100 < 50) {
            for (int i = 0; i < 32; i++) word[i] = (uint32_t)scw_rng_next(&rng);
            scw_tx_block(tx, cycle, word);
        }
        scw_tx_status(tx, cycle, &st);
        if (arms < s->switches && !st.pending && st.chain_frames >= 12 && (cycle - ORIGIN) % 72 == 3)
            if (scw_tx_arm(tx, cycle, st.slot ^ 1, LEAD)) arms++;

        for (int g = 0; g < 4; g++)
            if (cycle == end + (release_timing ? 0 : shifts[g])) read_counters(rx, s->n_proc, g, counts[g]);
        if (cycle >= ORIGIN && cycle < end + SHIFT_JUDGE) {
            scw_tx_word(tx, cycle, word);
            for (int i = 0; i < w; i++) bits[i] = (unsigned char)((word[i / 32] >> (i % 32)) & 1u);
            if (cycle - ORIGIN == s->burst_word) scw_chan_burst(ch, s->burst_kind, s->burst_words, 0.0);
            if (s->kill_commit_aw && (cycle - ORIGIN) % 72 == 0) {
                scw_tx_frame_t info;
                if (!scw_tx_frame_at(tx, cycle, &info) && info.chain_start && info.number > 0)
                    scw_chan_burst(ch, SCW_BURST_ZERO, 1, 0.0);
            }
            scw_rx_push(rx, llr, scw_chan_word(ch, bits, llr, NULL));
        }
        while (scw_rx_pop(rx, &blk))
            if (blocks < s->compare_blocks) {
                fnv(&block_digest, blk.data, sizeof(blk.data));
                fnv(&block_digest, &blk.marked, sizeof(blk.marked));
                fnv(&block_digest, &blk.frame_number, sizeof(blk.frame_number));
                fnv(&block_digest, &blk.block, sizeof(blk.block));
                blocks++;
            }
    }

    /* Results */
    add(lines, n, s->name, "frames", frames.digest);
    add(lines, n, s->name, "blocks", block_digest);
    for (int g = 0; g < 4; g++) {
        int count = g == 0 ? 4 : g == 1 ? 2 : g == 2 ? 3 + s->n_proc : 1;
        for (int i = 0; i < count; i++) {
            char key[32];
            snprintf(key, sizeof(key), "%s%d", group_names[g], i);
            add(lines, n, s->name, key, counts[g][i]);
        }
    }
    if (frames.frames < s->compare_frames || blocks < s->compare_blocks) ok = 0;
    printf("%s: %d frames and %d blocks compared, %llu uncorrectable, %llu AW misses, %llu switches\n", s->name,
           frames.frames, blocks, counts[3][0], counts[0][2], counts[1][0]);

    free(bits);
    free(llr);
    scw_tx_free(tx);
    scw_chan_free(ch);
    scw_rx_free(rx);
    return ok;
}

/* -------------------------------------------------------------------------- */
/* Main                                                                       */
/* -------------------------------------------------------------------------- */

int main(int argc, char **argv)
{
    int release_timing = argc > 1 && !strcmp(argv[1], "--record");
    const char *path = argc > 1 && !release_timing ? argv[1] : "../tests/cases/model_release.txt";
    static line_t lines[MAX_LINES];
    scw_check_t result = {0, 0};
    char detail[256];
    int n = 0;

    for (int i = 0; i < SCENARIOS; i++) {
        int ok = run(&scenarios[i], release_timing, lines, &n);
        snprintf(detail, sizeof(detail), "%s", scenarios[i].name);
        if (!release_timing) scw_check(&result, ok, "enough frames and blocks to compare", detail);
    }

    /* Recording mode prints the values of the release model */
    if (release_timing) {
        for (int i = 0; i < n; i++) printf("%-32s 0x%016llx\n", lines[i].key, lines[i].value);
        return 0;
    }

    {
        FILE *f = fopen(path, "r");
        char text[256];
        int found = 0, differ = 0;
        if (!f) {
            scw_check(&result, 0, "recorded release values", path);
            return scw_check_done(&result, "test_release");
        }
        long long moved[SCENARIOS];
        int bins_moved = 0;
        memset(moved, 0, sizeof(moved));
        while (fgets(text, sizeof(text), f)) {
            char key[64];
            unsigned long long value;
            if (text[0] == '#' || sscanf(text, "%63s %llx", key, &value) != 2) continue;
            for (int i = 0; i < n; i++)
                if (!strcmp(lines[i].key, key)) {
                    int scenario = -1, bin = -1, low = 0;
                    found++;
                    if (lines[i].value == value) continue;

                    /* A row block no longer counts in the bin of a processor at
                       or above its iteration count, which does not read it,
                       and moves to bin N_PROC. */
                    for (int k = 0; k < SCENARIOS; k++) {
                        size_t len = strlen(scenarios[k].name);
                        if (!strncmp(key, scenarios[k].name, len) && !strncmp(key + len, ".exit", 5)) {
                            scenario = k;
                            bin = atoi(key + len + 5) - 2;
                        }
                    }
                    if (scenario >= 0 && scenarios[scenario].dec_word >= 0) low = scenarios[scenario].dec_iters;
                    if (low && bin >= low && bin < scenarios[scenario].n_proc && lines[i].value < value) {
                        moved[scenario] += (long long)(value - lines[i].value);
                        bins_moved++;
                        continue;
                    }
                    if (low && bin == scenarios[scenario].n_proc && lines[i].value > value) {
                        moved[scenario] -= (long long)(lines[i].value - value);
                        bins_moved++;
                        continue;
                    }
                    differ++;
                    printf("differs: %s recorded 0x%016llx, now 0x%016llx\n", key, value, lines[i].value);
                }
        }
        fclose(f);
        for (int k = 0; k < SCENARIOS; k++)
            if (moved[k]) {
                differ++;
                printf("differs: %s histogram total moved by %lld\n", scenarios[k].name, moved[k]);
            }
        printf("%d histogram bins at or above a lowered iteration count moved to bin N_PROC\n", bins_moved);
        snprintf(detail, sizeof(detail), "%d of %d values found, %d differ", found, n, differ);
        scw_check(&result, found == n && differ == 0, "memory-2 frames, blocks and counters equal release 1.0",
                  detail);
    }
    return scw_check_done(&result, "test_release");
}
