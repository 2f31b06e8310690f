/* ========================================================================== */
/* tb_txfrm.c                                                                 */
/* Framer testbench checks against the transmit model                        */
/* ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "scw_ref.h"
#include "scw_tx.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FRAME_WORDS 72
#define LEAD        48

static int z;
static scw_tx_t *tx;
static scw_prof_t prof[2];
static scw_lane_t lanes[2][6][16];
static int running;
static long long origin;
static int passed, failed, reported;
static int frame_bad;
static long long words_checked;
static long long arm_cycle = -1;

static void fail(long long cycle, const char *what)
{
    failed++;
    if (reported++ < 25) fprintf(stderr, "FAIL cycle %lld: %s\n", cycle, what);
}

void tb_tx_init(int zz)
{
    z = zz;
    tx = scw_tx_new(z);
    for (int s = 0; s < 2; s++) {
        if (scw_ref_prof_reference(s, z, &prof[s]) != 0 ||
            scw_ref_load(&prof[s], z, lanes[s]) != SCW_CAUSE_LEGAL) {
            fprintf(stderr, "FAIL reference profile %d is not legal\n", s);
            failed++;
        }
        scw_tx_set_slot(tx, s, &prof[s], 1);
    }
}

int tb_tx_rows(int s)
{
    return prof[s & 1].rows;
}

void tb_tx_lane(int s, int group, int lane, int *valid, int *mat, int *row, int *shift)
{
    const scw_lane_t *l = &lanes[s & 1][group][lane];
    *valid = l->valid;
    *mat = l->mat;
    *row = l->row;
    *shift = l->shift;
}

long long tb_tx_align_word(void)
{
    return (long long)scw_ref_align_word();
}

void tb_tx_set_valid(int s, int valid)
{
    scw_tx_set_slot(tx, s, NULL, valid);
}

/* The path starts in the first cycle out of reset with its slot valid. */
void tb_tx_start(long long cycle, int slot)
{
    scw_tx_start(tx, cycle + LEAD, slot);
    running = 1;
    origin = cycle + LEAD;
}

void tb_tx_reset(void)
{
    scw_tx_reset(tx);
    running = 0;
}

void tb_tx_block(long long cycle, const svBitVecVal *data)
{
    uint32_t words[32];
    for (int i = 0; i < 32; i++) words[i] = data[i];
    scw_tx_block(tx, cycle, words);
}

int tb_tx_arm(long long cycle, int slot, int lead)
{
    int taken = scw_tx_arm(tx, cycle, slot, lead);
    if (taken) arm_cycle = cycle;
    return taken;
}

/* Every cycle: line word, chain state and frame start */
void tb_tx_check(long long cycle, int tx_valid, const svBitVecVal *tx_data, int run,
                 int active, int pending, int countdown, int chain_frames, int frame_start,
                 int start_refused, int path_up, int slot_ok)
{
    uint32_t want[(4 * 160 + 31) / 32];
    int words = (4 * z + 31) / 32;
    int valid = scw_tx_word(tx, cycle, want);
    scw_tx_status_t st;
    char text[200];
    int fs_want = running && cycle >= origin - LEAD && (cycle - origin + LEAD) % FRAME_WORDS == 0;

    if (valid != tx_valid) {
        snprintf(text, sizeof(text), "tx_valid %d, model %d", tx_valid, valid);
        fail(cycle, text);
    } else if (valid) {
        int word = (int)((cycle - origin) % FRAME_WORDS);
        int diff = 0, first = -1;
        for (int i = 0; i < words; i++) {
            uint32_t mask = (i == words - 1 && (4 * z) % 32) ? (1u << ((4 * z) % 32)) - 1 : ~0u;
            uint32_t d = (want[i] ^ tx_data[i]) & mask;
            if (d) {
                diff += __builtin_popcount(d);
                if (first < 0) first = 32 * i + __builtin_ctz(d);
            }
        }
        words_checked++;
        if (diff) {
            frame_bad = 1;
            snprintf(text, sizeof(text), "frame word %d differs in %d bits, first bit %d", word,
                     diff, first);
            fail(cycle, text);
        }
        if (word == FRAME_WORDS - 1) {
            if (!frame_bad) passed++;
            frame_bad = 0;
        }
    }

    if (fs_want != frame_start) {
        snprintf(text, sizeof(text), "frame_start %d, expected %d", frame_start, fs_want);
        fail(cycle, text);
    }
    if (start_refused != (path_up && !running && !slot_ok)) fail(cycle, "start_refused");

    /* The framer shows an arm from the cycle after it, the model at once. */
    scw_tx_status(tx, cycle, &st);
    if (cycle == arm_cycle) st.pending = 0;
    if (st.run != run || (run && (st.slot != active || st.pending != pending ||
                                  st.countdown != countdown ||
                                  st.chain_frames != chain_frames))) {
        snprintf(text, sizeof(text),
                 "status run %d slot %d pending %d countdown %d frames %d, model %d %d %d %d %d",
                 run, active, pending, countdown, chain_frames, st.run, st.slot, st.pending,
                 st.countdown, st.chain_frames);
        fail(cycle, text);
    }
}

/* First frame start at or after cycle */
long long tb_tx_next_frame_start(long long cycle)
{
    long long first = origin - LEAD;
    if (cycle <= first) return first;
    return first + (cycle - first + FRAME_WORDS - 1) / FRAME_WORDS * FRAME_WORDS;
}

void tb_tx_fail(long long cycle, const char *what)
{
    fail(cycle, what);
}

void tb_tx_report(int *p, int *f, long long *blocks, long long *checked)
{
    *p = passed;
    *f = failed;
    *blocks = scw_tx_blocks_framed(tx);
    *checked = words_checked;
}

#ifdef __cplusplus
}
#endif
