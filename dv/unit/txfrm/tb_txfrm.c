/* ========================================================================== */
/* tb_txfrm.c                                                                 */
/* Framer testbench checks against the model and the frame layout rules       */
/* ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <stdint.h>
#include <string.h>

#include "svdpi.h"
#include "scw_ref.h"
#include "scw_tx.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FRAME_WORDS 72
#define LEAD        48
#define POSITIONS   12
#define COLS        24
#define MAX_Z       160
#define OH_BITS     512
#define BLOCK_BITS  1024
#define CRC_BITS    32
#define MAX_BLOCKS  38
#define BLOCK_QUEUE 256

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

/* Slot s takes reference profile index[s]: rate 5/6 and 7/8 at memory 2,
   then at memory 3. */
void tb_tx_init(int zz, int index0, int index1)
{
    int index[2] = {index0, index1};

    z = zz;
    tx = scw_tx_new(z);
    for (int s = 0; s < 2; s++) {
        if (scw_ref_prof_reference(index[s], z, &prof[s]) != 0 ||
            scw_ref_load(&prof[s], z, lanes[s]) != SCW_CAUSE_LEGAL) {
            fprintf(stderr, "FAIL reference profile %d is not legal\n", index[s]);
            failed++;
        }
        scw_tx_set_slot(tx, s, &prof[s], 1);
    }
}

int tb_tx_memory(int s)
{
    return prof[s & 1].memory;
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

/* -------------------------------------------------------------------------- */
/* Frame rules                                                                */
/* -------------------------------------------------------------------------- */
/* The framer output is checked word by word before encoding: overhead,
   valid map, block contents and order, termination zeros and the last-frame
   CRC, each by the rules of the frame layout and the profile's memory. */

static unsigned char frame_info[POSITIONS * COLS * MAX_Z];
static int frame_open;
static int frame_rows, frame_memory, frame_slot, frame_last;
static uint32_t blocks[BLOCK_QUEUE][BLOCK_BITS / 32];
static int block_head, block_tail;
static int frames_seen;
static int last_frames[2], last_full[2];

static int frame_slots(int k)
{
    return (POSITIONS * k * z - OH_BITS) / BLOCK_BITS;
}

static int last_slots(int k, int memory)
{
    int count = 0;
    while (count < frame_slots(k) &&
           OH_BITS + BLOCK_BITS * (count + 1) <= (POSITIONS - memory) * k * z - CRC_BITS)
        count++;
    return count;
}

void tb_tx_rules_block(const svBitVecVal *data)
{
    if ((block_tail + 1) % BLOCK_QUEUE == block_head) {
        fail(-1, "bench block queue overflow");
        return;
    }
    for (int i = 0; i < BLOCK_BITS / 32; i++) blocks[block_tail][i] = data[i];
    block_tail = (block_tail + 1) % BLOCK_QUEUE;
}

/* Blocks taken but not yet framed are lost on a reset, and so is the frame
   being built. */
void tb_tx_rules_reset(void)
{
    block_head = block_tail = 0;
    frame_open = 0;
}

static void check_frame(long long cycle)
{
    int k = COLS - frame_rows;
    int info_bits = POSITIONS * k * z;
    int slots = frame_last ? last_slots(k, frame_memory) : frame_slots(k);
    int data_end = frame_last ? (POSITIONS - frame_memory) * k * z - CRC_BITS : info_bits;
    unsigned long long aw = scw_ref_align_word();
    int n = 0, bad = 0;
    char text[160];

    frames_seen++;

    /* Overhead */
    for (int i = 0; i < 64; i++)
        if (frame_info[i] != (int)(((aw >> i) & 1) ^ (unsigned)frame_slot)) bad |= 1;
    if (frame_info[64] != frame_slot) bad |= 1;
    while (n < MAX_BLOCKS && frame_info[72 + n]) n++;
    for (int b = n; b < MAX_BLOCKS; b++)
        if (frame_info[72 + b]) bad |= 2;
    if (n > slots) bad |= 2;

    /* Blocks in order, idle slots and pad zero */
    for (int b = 0; b < n && !(bad & 2); b++) {
        const unsigned char *got = &frame_info[OH_BITS + BLOCK_BITS * b];
        if (block_head == block_tail) {
            bad |= 4;
            break;
        }
        for (int i = 0; i < BLOCK_BITS; i++)
            if (got[i] != ((blocks[block_head][i / 32] >> (i % 32)) & 1)) bad |= 4;
        block_head = (block_head + 1) % BLOCK_QUEUE;
    }
    for (int i = OH_BITS + BLOCK_BITS * n; i < info_bits; i++) {
        if (frame_last && i >= data_end && i < data_end + CRC_BITS) continue;
        if (frame_info[i]) {
            bad |= 8;
            break;
        }
    }

    /* Last-frame CRC over positions 12-2M to 11-M */
    if (frame_last) {
        uint32_t c = 0xFFFFFFFFu;
        for (int i = (POSITIONS - 2 * frame_memory) * k * z; i < data_end; i++) {
            int top = (int)(c >> 31) ^ frame_info[i];
            c = (c << 1) ^ (top ? 0x04C11DB7u : 0u);
        }
        for (int i = 0; i < CRC_BITS; i++)
            if (frame_info[data_end + i] != ((c >> (31 - i)) & 1)) bad |= 16;
        last_frames[frame_memory - 2]++;
        if (n == slots) last_full[frame_memory - 2]++;
    }

    if (bad) {
        snprintf(text, sizeof(text),
                 "frame rules (1 overhead, 2 map, 4 blocks, 8 idle, 16 CRC): %d, "
                 "memory %d rows %d last %d blocks %d of %d", bad, frame_memory, frame_rows,
                 frame_last, n, slots);
        fail(cycle, text);
    }
}

void tb_tx_rules_word(long long cycle, const svBitVecVal *data, int phase, int pos, int slot,
                      int term, int rows, int memory)
{
    char text[120];
    int k;

    if (pos == 0 && phase == 0) {
        frame_open = 1;
        frame_rows = rows;
        frame_memory = memory;
        frame_slot = slot;
        memset(frame_info, 0, sizeof(frame_info));
    }
    if (!frame_open) return;
    k = COLS - frame_rows;

    for (int i = 0; i < 4 * z; i++) {
        int c = 4 * phase + i / z;
        int bit = (data[i / 32] >> (i % 32)) & 1;
        if (c < k) frame_info[(pos * k + c) * z + i % z] = (unsigned char)bit;
        else if (bit) {
            snprintf(text, sizeof(text), "parity placeholder set at position %d word %d", pos,
                     phase);
            fail(cycle, text);
            break;
        }
    }
    if (pos == 0 && phase == 0) frame_last = frame_info[71];
    if (term != (frame_last && pos >= POSITIONS - frame_memory)) {
        snprintf(text, sizeof(text), "termination flag %d at position %d, memory %d", term, pos,
                 frame_memory);
        fail(cycle, text);
    }
    if (pos == POSITIONS - 1 && phase == 5) {
        check_frame(cycle);
        frame_open = 0;
    }
}

/* A last frame with every usable slot filled is required under each memory
   that the run uses. */
int tb_tx_rules_report(int mem0, int mem1)
{
    int missing = 0;
    fprintf(stderr, "%d frames by the frame rules; last frames %d and %d full of %d and %d "
            "(memory 2, memory 3)\n", frames_seen, last_full[0], last_full[1], last_frames[0],
            last_frames[1]);
    for (int m = 2; m <= 3; m++)
        if ((mem0 == m || mem1 == m) && last_full[m - 2] == 0) {
            fprintf(stderr, "FAIL no full last frame under memory %d\n", m);
            missing++;
        }
    return missing;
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
