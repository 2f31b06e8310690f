/* ========================================================================== */
/* scw_dpi.c                                                                  */
/* DPI-C entry points of the reference model                                  */
/* ========================================================================== */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "scw_chan.h"
#include "scw_dpi.h"
#include "scw_ref.h"
#include "scw_rx.h"
#include "scw_tx.h"

#define MAX_HANDLES  64
#define MAX_PROFILES 16

enum { KIND_NONE, KIND_TX, KIND_RX, KIND_CHAN };

typedef struct {
    int   kind;
    int   z;
    void *object;
} handle_t;

/* The DPI layer keeps one table for the whole simulation */
static handle_t   handles[MAX_HANDLES];
static scw_prof_t profiles[MAX_PROFILES];

/* Overhead trust of every frame that a receive handle has judged whole, as
   the model's deframer decided it: 1 trusted, 0 untrusted, -1 not known */
typedef struct {
    signed char *trusted;
    long long    size;
} trust_log_t;

static trust_log_t trust_logs[MAX_HANDLES];

static void trust_log_clear(int h)
{
    free(trust_logs[h].trusted);
    trust_logs[h].trusted = NULL;
    trust_logs[h].size = 0;
}

/* -------------------------------------------------------------------------- */
/* Handles                                                                    */
/* -------------------------------------------------------------------------- */

static int new_handle(int kind, int z, void *object)
{
    for (int h = 1; h < MAX_HANDLES; h++)
        if (handles[h].kind == KIND_NONE) {
            handles[h].kind = kind;
            handles[h].z = z;
            handles[h].object = object;
            return h;
        }
    return 0;
}

static void *object_of(int h, int kind)
{
    if (h <= 0 || h >= MAX_HANDLES || handles[h].kind != kind) return NULL;
    return handles[h].object;
}

void scw_dpi_free(int h)
{
    if (h <= 0 || h >= MAX_HANDLES) return;
    switch (handles[h].kind) {
    case KIND_TX:   scw_tx_free((scw_tx_t *)handles[h].object); break;
    case KIND_RX:
        scw_rx_free((scw_rx_t *)handles[h].object);
        trust_log_clear(h);
        break;
    case KIND_CHAN: scw_chan_free((scw_chan_t *)handles[h].object); break;
    default: break;
    }
    handles[h].kind = KIND_NONE;
    handles[h].object = NULL;
}

static scw_prof_t *profile_of(int id)
{
    return (id >= 0 && id < MAX_PROFILES) ? &profiles[id] : NULL;
}

/* -------------------------------------------------------------------------- */
/* Profiles                                                                   */
/* -------------------------------------------------------------------------- */

int scw_dpi_prof_reference(int id, int index, int z)
{
    scw_prof_t *p = profile_of(id);
    return p ? scw_ref_prof_reference(index, z, p) : -1;
}

void scw_dpi_prof_clear(int id, int rows)
{
    scw_prof_t *p = profile_of(id);
    if (!p) return;
    memset(p, 0, sizeof(*p));
    p->memory = 2;
    p->rows = rows;
}

void scw_dpi_prof_set_memory(int id, int memory)
{
    scw_prof_t *p = profile_of(id);
    if (p) p->memory = memory;
}

int scw_dpi_prof_memory(int id)
{
    scw_prof_t *p = profile_of(id);
    return p ? p->memory : 0;
}

void scw_dpi_prof_set(int id, int m, int j, int c, int nz, int shift)
{
    scw_prof_t *p = profile_of(id);
    if (!p || m < 0 || m > 3 || j < 0 || j > 3 || c < 0 || c > 23) return;
    p->nz[m][j][c] = nz != 0;
    p->shift[m][j][c] = shift;
}

void scw_dpi_prof_get(int id, int m, int j, int c, int *nz, int *shift)
{
    scw_prof_t *p = profile_of(id);
    *nz = 0;
    *shift = 0;
    if (!p || m < 0 || m > 3 || j < 0 || j > 3 || c < 0 || c > 23) return;
    *nz = p->nz[m][j][c];
    *shift = p->shift[m][j][c];
}

int scw_dpi_prof_rows(int id)
{
    scw_prof_t *p = profile_of(id);
    return p ? p->rows : 0;
}

int scw_dpi_prof_cause(int id, int z)
{
    scw_prof_t *p = profile_of(id);
    return p ? scw_ref_load(p, z, NULL) : -1;
}

void scw_dpi_prof_lane(int id, int z, int group, int lane, int *valid,
                       int *mat, int *row, int *shift, int *edge)
{
    scw_lane_t lanes[6][16];
    scw_prof_t *p = profile_of(id);

    *valid = *mat = *row = *shift = *edge = 0;
    if (!p || group < 0 || group > 5 || lane < 0 || lane > 15) return;
    scw_ref_load(p, z, lanes);
    *valid = lanes[group][lane].valid;
    *mat = lanes[group][lane].mat;
    *row = lanes[group][lane].row;
    *shift = lanes[group][lane].shift;
    *edge = lanes[group][lane].edge;
}

/* -------------------------------------------------------------------------- */
/* Transmit path                                                              */
/* -------------------------------------------------------------------------- */

int scw_dpi_tx_new(int z)
{
    return new_handle(KIND_TX, z, scw_tx_new(z));
}

void scw_dpi_tx_set_slot(int h, int slot, int id, int valid)
{
    scw_tx_t *tx = (scw_tx_t *)object_of(h, KIND_TX);
    if (tx) scw_tx_set_slot(tx, slot, profile_of(id), valid);
}

void scw_dpi_tx_start(int h, long long cycle, int slot)
{
    scw_tx_t *tx = (scw_tx_t *)object_of(h, KIND_TX);
    if (tx) scw_tx_start(tx, cycle, slot);
}

void scw_dpi_tx_reset(int h)
{
    scw_tx_t *tx = (scw_tx_t *)object_of(h, KIND_TX);
    if (tx) scw_tx_reset(tx);
}

void scw_dpi_tx_block(int h, long long cycle, const svBitVecVal *data)
{
    scw_tx_t *tx = (scw_tx_t *)object_of(h, KIND_TX);
    uint32_t words[32];

    if (!tx) return;
    for (int i = 0; i < 32; i++) words[i] = data[i];
    scw_tx_block(tx, cycle, words);
}

int scw_dpi_tx_arm(int h, long long cycle, int slot, int lead)
{
    scw_tx_t *tx = (scw_tx_t *)object_of(h, KIND_TX);
    return tx ? scw_tx_arm(tx, cycle, slot, lead) : 0;
}

int scw_dpi_tx_arm_write(int h, long long setup, int slot, int lead)
{
    scw_tx_t *tx = (scw_tx_t *)object_of(h, KIND_TX);
    return tx ? scw_tx_arm_write(tx, setup, slot, lead) : 0;
}

int scw_dpi_tx_word(int h, long long cycle, svBitVecVal *data)
{
    scw_tx_t *tx = (scw_tx_t *)object_of(h, KIND_TX);
    int z = handles[h > 0 && h < MAX_HANDLES ? h : 0].z;
    int words = (4 * z + 31) / 32;
    uint32_t *buffer;
    int valid;

    if (!tx) return 0;
    buffer = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)words);
    valid = scw_tx_word(tx, cycle, buffer);
    for (int i = 0; i < words; i++) data[i] = buffer[i];
    free(buffer);
    return valid;
}

void scw_dpi_tx_status(int h, long long cycle, int *run, int *slot,
                       int *pending, int *countdown, int *chain_frames)
{
    scw_tx_t *tx = (scw_tx_t *)object_of(h, KIND_TX);
    scw_tx_status_t s;

    memset(&s, 0, sizeof(s));
    if (tx) scw_tx_status(tx, cycle, &s);
    *run = s.run;
    *slot = s.slot;
    *pending = s.pending;
    *countdown = s.countdown;
    *chain_frames = s.chain_frames;
}

long long scw_dpi_tx_blocks(int h)
{
    scw_tx_t *tx = (scw_tx_t *)object_of(h, KIND_TX);
    return tx ? scw_tx_blocks_taken(tx) : 0;
}

int scw_dpi_tx_fifo_level(int h, long long cycle)
{
    scw_tx_t *tx = (scw_tx_t *)object_of(h, KIND_TX);
    return tx ? scw_tx_fifo_level(tx, cycle) : 0;
}

int scw_dpi_tx_in_use(int h, long long cycle)
{
    scw_tx_t *tx = (scw_tx_t *)object_of(h, KIND_TX);
    return tx ? (int)scw_tx_in_use(tx, cycle) : 0;
}

/* -------------------------------------------------------------------------- */
/* Channel                                                                    */
/* -------------------------------------------------------------------------- */

int scw_dpi_chan_new(int z, double rate, double ebn0_db, long long seed)
{
    return new_handle(KIND_CHAN, z, scw_chan_new(z, rate, ebn0_db, (uint64_t)seed));
}

void scw_dpi_chan_set_ebn0(int h, double ebn0_db)
{
    scw_chan_t *ch = (scw_chan_t *)object_of(h, KIND_CHAN);
    if (ch) scw_chan_set_ebn0(ch, ebn0_db);
}

void scw_dpi_chan_burst(int h, int kind, int words, double ebn0_db)
{
    scw_chan_t *ch = (scw_chan_t *)object_of(h, KIND_CHAN);
    if (ch) scw_chan_burst(ch, kind, words, ebn0_db);
}

void scw_dpi_chan_minus32(int h, int enable)
{
    scw_chan_t *ch = (scw_chan_t *)object_of(h, KIND_CHAN);
    if (ch) scw_chan_use_minus32(ch, enable);
}

int scw_dpi_chan_word(int h, const svBitVecVal *line, svBitVecVal *llr)
{
    scw_chan_t *ch = (scw_chan_t *)object_of(h, KIND_CHAN);
    int z = handles[h > 0 && h < MAX_HANDLES ? h : 0].z;
    int n = 4 * z;
    unsigned char *bits;
    int *values;
    int valid;

    if (!ch) return 0;
    bits = (unsigned char *)calloc((size_t)n + 1, 1);
    values = (int *)malloc(sizeof(int) * (size_t)n);
    for (int i = 0; i < n; i++) bits[i] = (unsigned char)((line[i / 32] >> (i % 32)) & 1u);
    valid = scw_chan_word(ch, bits, values, NULL);
    memset(llr, 0, sizeof(svBitVecVal) * (size_t)((6 * n + 31) / 32));
    for (int i = 0; i < n; i++)
        for (int b = 0; b < 6; b++)
            if (((unsigned)values[i] >> b) & 1u) {
                int at = 6 * i + b;
                llr[at / 32] |= 1u << (at % 32);
            }
    free(bits);
    free(values);
    return valid;
}

/* -------------------------------------------------------------------------- */
/* Receive path                                                               */
/* -------------------------------------------------------------------------- */

/* The model trusts an overhead when position 0 of a delivered frame is not
   uncorrectable, and that verdict is final before the frame hook runs */
static void log_trust(void *user, long long frame_number, int slot, int last,
                      const unsigned char *info_bits, const int *uncorrectable, int k)
{
    int h = (int)(intptr_t)user;
    trust_log_t *log = &trust_logs[h];
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    scw_rx_frame_info_t info;

    (void)slot;
    (void)last;
    (void)info_bits;
    (void)k;
    if (!rx || frame_number < 0 || scw_rx_frame_info(rx, frame_number, &info) != 0) return;
    if (frame_number >= log->size) {
        long long size = log->size ? 2 * log->size : 256;
        while (size <= frame_number) size *= 2;
        log->trusted = (signed char *)realloc(log->trusted, (size_t)size);
        memset(log->trusted + log->size, -1, (size_t)(size - log->size));
        log->size = size;
    }
    /* A priming frame delivers nothing and logs as unjudged */
    log->trusted[frame_number] = (signed char)(info.deliver ? !uncorrectable[0] : -1);
}

int scw_dpi_rx_new(int z, int n_proc)
{
    scw_rx_t *rx = scw_rx_new(z, n_proc);
    int h = new_handle(KIND_RX, z, rx);

    if (h > 0) {
        trust_log_clear(h);
        scw_rx_set_frame_hook(rx, log_trust, (void *)(intptr_t)h);
    }
    return h;
}

void scw_dpi_rx_set_slot(int h, int slot, int id, int valid)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    if (rx) scw_rx_set_slot(rx, slot, profile_of(id), valid);
}

void scw_dpi_rx_set_dec(int h, long long in_word, int iters, int offset, int early_stop)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    if (rx) scw_rx_write_dec(rx, in_word, iters, offset, early_stop);
}

static void rx_push(int h, int timed, long long cycle, const svBitVecVal *llr, int valid)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    int z = handles[h > 0 && h < MAX_HANDLES ? h : 0].z;
    int n = 4 * z;
    int *values;

    if (!rx) return;
    values = (int *)malloc(sizeof(int) * (size_t)n);
    for (int i = 0; i < n; i++) {
        int v = 0;
        for (int b = 0; b < 6; b++) {
            int at = 6 * i + b;
            v |= (int)((llr[at / 32] >> (at % 32)) & 1u) << b;
        }
        values[i] = v >= 32 ? v - 64 : v;
    }
    if (timed) scw_rx_push_at(rx, cycle, values, valid);
    else scw_rx_push(rx, values, valid);
    free(values);
}

void scw_dpi_rx_push(int h, const svBitVecVal *llr, int valid)
{
    rx_push(h, 0, 0, llr, valid);
}

void scw_dpi_rx_push_at(int h, long long cycle, const svBitVecVal *llr, int valid)
{
    rx_push(h, 1, cycle, llr, valid);
}

void scw_dpi_rx_reset(int h)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    if (rx) scw_rx_reset(rx);
}

void scw_dpi_rx_reset_at(int h, long long cycle)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    if (rx) scw_rx_reset_at(rx, cycle);
}

int scw_dpi_rx_pop(int h, svBitVecVal *data, int *marked, int *at_risk,
                   long long *frame_number, int *block)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    scw_rx_block_t b;

    *marked = *at_risk = *block = 0;
    *frame_number = 0;
    if (!rx || !scw_rx_pop(rx, &b)) return 0;
    for (int i = 0; i < 32; i++) data[i] = b.data[i];
    *marked = b.marked;
    *frame_number = b.frame_number;
    *block = b.block;
    return 1;
}

void scw_dpi_rx_drain(int h)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    if (rx) scw_rx_drain(rx);
}

long long scw_dpi_rx_counter(int h, int word)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? (long long)scw_rx_counter(rx, word) : 0;
}

long long scw_dpi_rx_hist(int h, int bin)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? (long long)scw_rx_hist(rx, bin) : 0;
}

int scw_dpi_rx_stop_count(int h, int proc)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? (int)scw_rx_stop_count(rx, proc) : 0;
}

long long scw_dpi_rx_reads(int h)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? (long long)scw_rx_reads(rx) : 0;
}

long long scw_dpi_rx_updates(int h)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? (long long)scw_rx_updates(rx) : 0;
}

void scw_dpi_rx_count_at(int h, int word, long long cycle, long long amount)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    if (rx && amount > 0) scw_rx_count_at(rx, word, cycle, (unsigned long long)amount);
}

void scw_dpi_rx_snapshot(int h, long long cycle, int clear)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    if (rx) scw_rx_snapshot(rx, cycle, clear);
}

int scw_dpi_rx_snap_count(int h)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? scw_rx_snap_count(rx) : 0;
}

long long scw_dpi_rx_snap_counter(int h, int index, int word)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? (long long)scw_rx_snap_counter(rx, index, word) : 0;
}

long long scw_dpi_rx_snap_hist(int h, int index, int bin)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? (long long)scw_rx_snap_hist(rx, index, bin) : 0;
}

int scw_dpi_rx_status(int h)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    scw_rx_status_t s;

    if (!rx) return 0;
    scw_rx_status(rx, &s);
    return s.lock | s.slot << 1 | s.run << 2 | s.armed << 3;
}

int scw_dpi_rx_errors(int h)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? (int)scw_rx_take_errors(rx) : 0;
}

long long scw_dpi_rx_words(int h)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? scw_rx_input_words(rx) : 0;
}

int scw_dpi_rx_errors_between(int h, long long from, long long to)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? (int)scw_rx_errors_between(rx, from, to) : 0;
}

long long scw_dpi_rx_frames(int h)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? scw_rx_frames_entered(rx) : 0;
}

int scw_dpi_rx_frame(int h, long long number, int *slot, int *valid, int *deliver,
                     int *lock_start, long long *closing_cycle, int *blocks)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    scw_rx_frame_info_t info;

    memset(&info, 0, sizeof(info));
    if (!rx || scw_rx_frame_info(rx, number, &info) != 0) return 0;
    *slot = info.slot;
    *valid = info.valid;
    *deliver = info.deliver;
    *lock_start = info.lock_start;
    *closing_cycle = info.closing_cycle;
    *blocks = info.blocks;
    return 1;
}

int scw_dpi_rx_arms(int h)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? scw_rx_arms_made(rx) : 0;
}

int scw_dpi_rx_arm(int h, int index, int *slot, long long *after)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx && scw_rx_arm_info(rx, index, slot, after) == 0;
}

int scw_dpi_rx_arm_hold(int h, int index, int *slot, long long *vote, long long *arrival)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx && scw_rx_arm_hold(rx, index, slot, vote, arrival) == 0;
}

int scw_dpi_rx_armed(int h, long long cycle, int entry_delay, int *defined)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    *defined = rx != NULL;
    return rx ? scw_rx_armed(rx, cycle, entry_delay) : 0;
}

int scw_dpi_rx_in_use(int h, long long cycle, int entry_delay, int *defined)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    unsigned known = 0;
    unsigned held = 0;

    if (rx) held = scw_rx_in_use(rx, cycle, entry_delay, &known);
    *defined = (int)known;
    return (int)held;
}

long long scw_dpi_rx_exit_cycle(int h, long long number, int pos, int entry_delay)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? scw_rx_exit_cycle(rx, number, pos, entry_delay) : -1;
}

int scw_dpi_rx_frame_rows(int h, long long number)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    scw_rx_frame_info_t info;

    if (!rx || scw_rx_frame_info(rx, number, &info) != 0) return 0;
    return info.rows;
}

int scw_dpi_rx_frame_memory(int h, long long number)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    scw_rx_frame_info_t info;

    if (!rx || scw_rx_frame_info(rx, number, &info) != 0) return 0;
    return info.memory;
}

long long scw_dpi_rx_last_cycle(int h)
{
    scw_rx_t *rx = (scw_rx_t *)object_of(h, KIND_RX);
    return rx ? scw_rx_last_cycle(rx) : -1;
}

int scw_dpi_rx_frame_trusted(int h, long long number)
{
    if (!object_of(h, KIND_RX) || number < 0 || number >= trust_logs[h].size) return -1;
    return trust_logs[h].trusted[number];
}
