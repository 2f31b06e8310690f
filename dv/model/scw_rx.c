/* ========================================================================== */
/* scw_rx.c                                                                   */
/* Word-level model of the receive path                                       */
/* ========================================================================== */

#include <limits.h>
#include <stddef.h>
#include <stdlib.h>
#include <string.h>

#include "scw_frame.h"
#include "scw_rx.h"
#include "scw_win.h"

#define ENTRY_DELAY_WORDS 18
#define LOCK_HITS         3
#define LOSS_MISSES       4
#define HIT_MAX_DIST      8
#define ARM_DELAY_SLOTS   4
#define FRAME_RING        4
#define EXIT_RING         32
#define BLOCK_RING        4096
#define CNT_MAX_48        0xFFFFFFFFFFFFull
#define CNT_MAX_32        0xFFFFFFFFull
#define HIST_WORD         SCW_CNT_WORDS
#define ERR_WORD          0x10000

/* Counter timing: cycle of the count less the reference cycle */
#define EXIT_COUNT_DELAY(n_proc)  (18 * (n_proc) + 51)
#define JUDGE_COUNT_DELAY(n_proc) (18 * (n_proc) + 72)
#define ALIGN_COUNT_DELAY 6
#define GAP_COUNT_DELAY   1
#define ENTRY_COUNT_DELAY 25
#define LOSS_EXIT_LAST    9
#define LOSS_JUDGE_LAST   7

/* Client port cycle of the first block that ends in a position, less the
   closing word of the position's aligned word 5 */
#define DELIVERY_DELAY(n_proc) (18 * (n_proc) + 74)

/* Hold of a slot after the exit slot of its last position */
#define RELEASE_HOLD      30

/* Vote cycle and window-entry cycle of a vote arm, less the closing word of
   aligned word 5 of position 0 of the frame that carries the third vote */
#define VOTE_DELAY(n_proc)    (18 * (n_proc) + 72)
#define ARRIVAL_DELAY(n_proc) (18 * (n_proc) + 85)

/* Last cycle in which a flush leaves an arm held, after the AW check that
   drops lock, and after the first cycle of an RX reset */
#define LOSS_ARM_LAST     6
#define RESET_ARM_LAST    0

enum { ALIGN_HUNT, ALIGN_CHECK, ALIGN_LOCK };

/* Aligned word on its way to the window */
typedef struct {
    int      *llr;
    int       word;
    int       hit;
    int       polarity;
    int       lock_start;
    long long in_word;
    long long cycle;
} aligned_t;

typedef struct {
    long long in_word;
    int       iters;
    int       offset;
    int       early_stop;
} dec_change_t;

/* Position after the window exit */
typedef struct {
    long long      number;
    scw_tag_t      tag;
    scw_desc_t     desc;
    unsigned char *hard;
    unsigned char *zero;
    int            fail[4];
    int            judged;
    int            uncorr;
} exited_t;

/* Frame in the deframer */
typedef struct {
    long long      number;
    int            active;
    int            slot;
    int            deliver;
    int            idx;
    int            k;
    int            trusted;
    int            overhead_known;
    int            last;
    int            uncorr[SCW_POS_PER_FRAME];
    int            term[SCW_POS_PER_FRAME];
    int            judged;
    int            next_block;
    long long      closing[SCW_POS_PER_FRAME];
    int            ending[SCW_POS_PER_FRAME];
    unsigned char  map[SCW_MAX_SLOTS];
    unsigned char  map_zero[SCW_MAX_SLOTS];
    unsigned char *info;
} frame_t;

typedef struct {
    scw_rx_block_t block;
    long long      ready_cycle;
} queued_t;

/* Counted event; word is a counter word or HIST_WORD + bin */
typedef struct {
    long long          cycle;
    int                word;
    int                dropped;
    unsigned long long amount;
} event_t;

typedef struct {
    long long cycle;
    int       clear;
} snap_t;

/* Vote arm, with the closing word of the last input that it depends on.
   consumed is the closing word of the target frame's aligned word 0 once
   that frame has entered, and last the last cycle held when a drop, a later
   arm or a flush ends the hold first. */
typedef struct {
    int       slot;
    long long after;
    long long vote;
    long long arrival;
    long long consumed;
    long long last;
} arm_log_t;

struct scw_rx {
    int            z;
    int            n_proc;
    scw_prof_t     prof[2];
    int            valid[2];
    unsigned char *prbs;
    unsigned long long aw;
    long long      in_word;
    long long      cycle;

    /* DEC values */
    dec_change_t  *dec;
    int            dec_count;
    int            dec_size;

    /* Aligner */
    int           *prev;
    int           *cur;
    uint64_t      *window;
    int            align_state;
    int            offset;
    int            hits;
    int            misses;
    long long      next_check;
    int            frame_word;
    int            frame_hit;
    int            frame_polarity;
    int            lock_start;

    /* Entry delay and position assembly */
    aligned_t      delay[ENTRY_DELAY_WORDS];
    int            delay_count;
    int            delay_head;
    aligned_t      newest;
    int           *entry;
    int           *channel;
    scw_tag_t      pos_tag;
    scw_desc_t     pos_desc;
    int            pos_started;

    /* Frame rules */
    int            entered_any;
    int            prev_valid;
    int            prev_slot;
    int            frame_counter;
    long long      frame_number;
    scw_tag_t      frame_tag;
    int            frame_priming;
    int            frame_term;

    /* Vote, the arm waiting in the deframer and the arm at window entry */
    int            vote_count;
    int            vote_slot;
    int            vote_target;
    int            pend_valid;
    int            pend_slot;
    int            pend_target;
    long long      pend_visible;
    int            pend_index;
    int            arm_valid;
    int            arm_slot;
    int            arm_target;
    int            arm_index;

    /* Window and deframer */
    scw_win_t     *win;
    exited_t       exits[EXIT_RING];
    frame_t        frames[FRAME_RING];
    scw_rx_frame_hook_t hook;
    void          *hook_user;

    /* Output */
    queued_t      *queue;
    long long      queue_head;
    long long      queue_tail;

    /* Counters and status */
    unsigned long long cnt[SCW_CNT_WORDS + 1];
    unsigned long long *hist;
    unsigned long long *stops;
    unsigned long long reads;
    unsigned long long updates;
    event_t       *events;
    long long      event_count;
    long long      event_size;
    snap_t        *snaps;
    int            snap_count;
    int            snap_size;
    unsigned       errors;
    scw_rx_frame_info_t *frame_log;
    long long      frame_log_size;
    arm_log_t     *arm_log;
    int            arm_log_count;
    int            arm_log_size;
    long long     *flush_log;
    int            flush_count;
    int            flush_size;
    long long      exit_ref_cycle;
    int            status_slot;
    int            status_run;
};

/* -------------------------------------------------------------------------- */
/* Counters                                                                   */
/* -------------------------------------------------------------------------- */

static unsigned long long count_max(int word)
{
    return (word == SCW_CNT_CORR || word == SCW_CNT_DEC) ? CNT_MAX_48 : CNT_MAX_32;
}

static void log_event(scw_rx_t *rx, int word, long long when, unsigned long long amount)
{
    event_t *e;

    if (rx->event_count == rx->event_size) {
        rx->event_size = rx->event_size ? 2 * rx->event_size : 4096;
        rx->events = (event_t *)realloc(rx->events, sizeof(event_t) * (size_t)rx->event_size);
    }
    e = &rx->events[rx->event_count++];
    e->cycle = when;
    e->word = word;
    e->dropped = 0;
    e->amount = amount;
}

/* Live count, and the event in the cycle in which the design counts it */
static void count(scw_rx_t *rx, int word, unsigned long long amount, long long when)
{
    unsigned long long max = count_max(word);
    unsigned long long v = rx->cnt[word] + amount;
    rx->cnt[word] = v > max ? max : v;
    log_event(rx, word, when, amount);
}

static void count_untimed(scw_rx_t *rx, int word, unsigned long long amount)
{
    unsigned long long max = count_max(word);
    unsigned long long v = rx->cnt[word] + amount;
    rx->cnt[word] = v > max ? max : v;
}

/* Drops the logged events of the chosen words counted after cycle last */
static void drop_events(scw_rx_t *rx, int (*chosen)(int word), long long last)
{
    for (long long i = 0; i < rx->event_count; i++)
        if (rx->events[i].cycle > last && chosen(rx->events[i].word)) rx->events[i].dropped = 1;
}

static int exit_word(int word)
{
    return word == SCW_CNT_CORR || word == SCW_CNT_DEC || word == SCW_CNT_UPDATES ||
           (word >= HIST_WORD && word < ERR_WORD);
}

static int judge_word(int word)
{
    return word == SCW_CNT_UNCORR_POS || word == ERR_WORD + SCW_ERR_UNCORR;
}

/* Error bit set at the end of cycle when */
static void raise_error(scw_rx_t *rx, int bit, long long when)
{
    rx->errors |= 1u << bit;
    log_event(rx, ERR_WORD + bit, when, 1);
}

static int receive_word(int word)
{
    return word != SCW_CNT_RX_BLOCKS && word != SCW_CNT_RX_MARKED && word != SCW_CNT_TX_BLOCKS;
}

void scw_rx_count_at(scw_rx_t *rx, int word, long long cycle, unsigned long long amount)
{
    if (word < 0 || word >= SCW_CNT_WORDS) return;
    log_event(rx, word, cycle, amount);
}

void scw_rx_snapshot(scw_rx_t *rx, long long cycle, int clear)
{
    if (rx->snap_count == rx->snap_size) {
        rx->snap_size = rx->snap_size ? 2 * rx->snap_size : 16;
        rx->snaps = (snap_t *)realloc(rx->snaps, sizeof(snap_t) * (size_t)rx->snap_size);
    }
    rx->snaps[rx->snap_count].cycle = cycle;
    rx->snaps[rx->snap_count].clear = clear;
    rx->snap_count++;
}

/* Sum over the events of snapshot index, from the last clear before it */
static unsigned long long snap_sum(const scw_rx_t *rx, int index, int word, unsigned long long max)
{
    long long from = LLONG_MIN;
    long long to;
    unsigned long long sum = 0;

    if (index < 0) index = rx->snap_count - 1;
    if (index < 0 || index >= rx->snap_count) return 0;
    to = rx->snaps[index].cycle;
    for (int i = index - 1; i >= 0; i--)
        if (rx->snaps[i].clear) {
            from = rx->snaps[i].cycle;
            break;
        }
    for (long long i = 0; i < rx->event_count; i++) {
        const event_t *e = &rx->events[i];
        if (e->word == word && !e->dropped && e->cycle >= from && e->cycle < to) sum += e->amount;
    }
    return sum > max ? max : sum;
}

int scw_rx_snap_count(const scw_rx_t *rx)
{
    return rx->snap_count;
}

unsigned long long scw_rx_snap_counter(const scw_rx_t *rx, int index, int word)
{
    if (word == SCW_CNT_CORR + 1) return snap_sum(rx, index, SCW_CNT_CORR, CNT_MAX_48) >> 32;
    if (word == SCW_CNT_DEC + 1) return snap_sum(rx, index, SCW_CNT_DEC, CNT_MAX_48) >> 32;
    if (word < 0 || word >= SCW_CNT_WORDS) return 0;
    return snap_sum(rx, index, word, count_max(word));
}

unsigned long long scw_rx_snap_hist(const scw_rx_t *rx, int index, int bin)
{
    if (bin < 0 || bin > rx->n_proc) return 0;
    return snap_sum(rx, index, HIST_WORD + bin, CNT_MAX_32);
}

/* -------------------------------------------------------------------------- */
/* Setup                                                                      */
/* -------------------------------------------------------------------------- */

scw_rx_t *scw_rx_new(int z, int n_proc)
{
    scw_rx_t *rx = (scw_rx_t *)calloc(1, sizeof(*rx));
    int word = 4 * z;
    int size = SCW_COLS * z;

    rx->z = z;
    rx->n_proc = n_proc;
    rx->aw = scw_ref_align_word();
    rx->prbs = (unsigned char *)malloc((size_t)SCW_WORDS_PER_FRAME * word);
    scw_frame_prbs(rx->prbs, SCW_WORDS_PER_FRAME * word);
    rx->prev = (int *)calloc((size_t)word, sizeof(int));
    rx->cur = (int *)calloc((size_t)word, sizeof(int));
    rx->window = (uint64_t *)calloc((size_t)(2 * word) / 64 + 2, sizeof(uint64_t));
    for (int i = 0; i < ENTRY_DELAY_WORDS; i++)
        rx->delay[i].llr = (int *)calloc((size_t)word, sizeof(int));
    rx->newest.llr = (int *)calloc((size_t)word, sizeof(int));
    rx->entry = (int *)calloc((size_t)size, sizeof(int));
    rx->channel = (int *)calloc((size_t)size, sizeof(int));
    rx->win = scw_win_new(z, n_proc, 0);
    for (int i = 0; i < EXIT_RING; i++) {
        rx->exits[i].hard = (unsigned char *)calloc((size_t)size, 1);
        rx->exits[i].zero = (unsigned char *)calloc((size_t)size, 1);
        rx->exits[i].number = -1;
    }
    for (int i = 0; i < FRAME_RING; i++)
        rx->frames[i].info = (unsigned char *)calloc((size_t)SCW_POS_PER_FRAME * size, 1);
    rx->queue = (queued_t *)calloc(BLOCK_RING, sizeof(queued_t));
    rx->hist = (unsigned long long *)calloc((size_t)n_proc + 1, sizeof(unsigned long long));
    rx->stops = (unsigned long long *)calloc((size_t)n_proc, sizeof(unsigned long long));
    rx->dec_size = 16;
    rx->dec = (dec_change_t *)calloc((size_t)rx->dec_size, sizeof(dec_change_t));
    rx->dec[0].in_word = LLONG_MIN;
    rx->dec[0].iters = n_proc;
    rx->dec[0].offset = 1;
    rx->dec_count = 1;
    rx->cycle = -1;
    return rx;
}

void scw_rx_free(scw_rx_t *rx)
{
    if (!rx) return;
    for (int i = 0; i < ENTRY_DELAY_WORDS; i++) free(rx->delay[i].llr);
    for (int i = 0; i < EXIT_RING; i++) {
        free(rx->exits[i].hard);
        free(rx->exits[i].zero);
    }
    for (int i = 0; i < FRAME_RING; i++) free(rx->frames[i].info);
    free(rx->newest.llr);
    free(rx->prbs);
    free(rx->prev);
    free(rx->cur);
    free(rx->window);
    free(rx->entry);
    free(rx->channel);
    free(rx->queue);
    free(rx->hist);
    free(rx->stops);
    free(rx->dec);
    free(rx->events);
    free(rx->snaps);
    free(rx->frame_log);
    free(rx->arm_log);
    free(rx->flush_log);
    scw_win_free(rx->win);
    free(rx);
}

void scw_rx_set_slot(scw_rx_t *rx, int slot, const scw_prof_t *p, int valid)
{
    if (p) {
        rx->prof[slot & 1] = *p;
        scw_win_set_prof(rx->win, slot & 1, p);
    }
    rx->valid[slot & 1] = valid;
}

void scw_rx_set_dec(scw_rx_t *rx, long long in_word, int iters, int offset)
{
    scw_rx_write_dec(rx, in_word, iters, offset, 0);
}

void scw_rx_write_dec(scw_rx_t *rx, long long in_word, int iters, int offset, int early_stop)
{
    if (rx->dec_count == rx->dec_size) {
        rx->dec_size *= 2;
        rx->dec = (dec_change_t *)realloc(rx->dec, sizeof(dec_change_t) * (size_t)rx->dec_size);
    }
    rx->dec[rx->dec_count].in_word = in_word;
    rx->dec[rx->dec_count].iters = iters;
    rx->dec[rx->dec_count].offset = offset;
    rx->dec[rx->dec_count].early_stop = early_stop != 0;
    rx->dec_count++;
}

/* The reset values sit at LLONG_MIN, so a write keyed before the first
   input word still overrides them. Equal keys go to the later call. */
static void dec_values(const scw_rx_t *rx, long long in_word, int *iters, int *offset, int *early_stop)
{
    long long best = LLONG_MIN;

    for (int i = 0; i < rx->dec_count; i++)
        if (rx->dec[i].in_word <= in_word && rx->dec[i].in_word >= best) {
            best = rx->dec[i].in_word;
            *iters = rx->dec[i].iters;
            *offset = rx->dec[i].offset;
            *early_stop = rx->dec[i].early_stop;
        }
}

void scw_rx_dec_at(const scw_rx_t *rx, long long in_word, int *iters, int *offset)
{
    int early_stop = 0;

    *iters = rx->n_proc;
    *offset = 1;
    dec_values(rx, in_word, iters, offset, &early_stop);
}

int scw_rx_early_stop_at(const scw_rx_t *rx, long long in_word)
{
    int iters = rx->n_proc, offset = 1, early_stop = 0;

    dec_values(rx, in_word, &iters, &offset, &early_stop);
    return early_stop;
}

/* -------------------------------------------------------------------------- */
/* Output queue                                                               */
/* -------------------------------------------------------------------------- */

static void queue_block(scw_rx_t *rx, const scw_rx_block_t *block)
{
    queued_t *q;

    if (rx->queue_tail - rx->queue_head >= BLOCK_RING) rx->queue_head++;
    q = &rx->queue[rx->queue_tail % BLOCK_RING];
    q->block = *block;
    q->ready_cycle = block->delivery;
    rx->queue_tail++;
}

void scw_rx_drain(scw_rx_t *rx)
{
    for (long long i = rx->queue_head; i < rx->queue_tail; i++)
        rx->queue[i % BLOCK_RING].ready_cycle = LLONG_MIN;
}

/* A block is held until the input reaches its delivery cycle, because a
   loss of lock or an RX reset up to then can still cut it off */
int scw_rx_pop(scw_rx_t *rx, scw_rx_block_t *block)
{
    queued_t *q;

    if (rx->queue_head == rx->queue_tail) return 0;
    q = &rx->queue[rx->queue_head % BLOCK_RING];
    if (q->ready_cycle > rx->cycle) return 0;
    *block = q->block;
    rx->queue_head++;
    return 1;
}

/* -------------------------------------------------------------------------- */
/* Flush on loss of lock or reset                                             */
/* -------------------------------------------------------------------------- */

/* Ends the hold of an arm at cycle last, unless it ends earlier */
static void end_arm(scw_rx_t *rx, int index, long long last)
{
    arm_log_t *arm = &rx->arm_log[index];
    if (last < arm->last) arm->last = last;
}

/* Clears both arms, which hold their slots up to cycle last */
static void clear_arms(scw_rx_t *rx, long long last)
{
    if (rx->pend_valid) end_arm(rx, rx->pend_index, last);
    if (rx->arm_valid) end_arm(rx, rx->arm_index, last);
    rx->pend_valid = 0;
    rx->arm_valid = 0;
}

/* Blocks whose delivery cycle falls after last never leave. Blocks of
   positions not yet judged would leave later still, so the flush loses
   them with the window. Arms hold their slots up to arm_last. */
static void flush_receive(scw_rx_t *rx, long long cycle, long long last, long long arm_last)
{
    long long kept = rx->queue_head;

    if (rx->flush_count == rx->flush_size) {
        rx->flush_size = rx->flush_size ? 2 * rx->flush_size : 16;
        rx->flush_log =
            (long long *)realloc(rx->flush_log, sizeof(long long) * (size_t)rx->flush_size);
    }
    rx->flush_log[rx->flush_count++] = cycle;

    /* Cut of the held blocks */
    for (long long i = rx->queue_head; i < rx->queue_tail; i++) {
        queued_t *q = &rx->queue[i % BLOCK_RING];
        if (q->block.delivery <= last) {
            if (i != kept) rx->queue[kept % BLOCK_RING] = *q;
            kept++;
            continue;
        }
        if (rx->cnt[SCW_CNT_RX_BLOCKS] > 0) rx->cnt[SCW_CNT_RX_BLOCKS]--;
        if (q->block.marked && rx->cnt[SCW_CNT_RX_MARKED] > 0) rx->cnt[SCW_CNT_RX_MARKED]--;
        if (q->block.frame_number < rx->frame_number && rx->frame_log[q->block.frame_number].blocks > 0)
            rx->frame_log[q->block.frame_number].blocks--;
    }
    rx->queue_tail = kept;

    /* Window, entry and vote */
    scw_win_clear(rx->win);
    rx->delay_count = 0;
    rx->delay_head = 0;
    rx->pos_started = 0;
    rx->entered_any = 0;
    rx->prev_valid = 0;
    rx->vote_count = 0;
    clear_arms(rx, arm_last);
    for (int i = 0; i < EXIT_RING; i++) rx->exits[i].number = -1;
    for (int i = 0; i < FRAME_RING; i++) rx->frames[i].active = 0;
}

void scw_rx_reset_at(scw_rx_t *rx, long long cycle)
{
    drop_events(rx, receive_word, cycle);
    flush_receive(rx, cycle, cycle - 1, cycle + RESET_ARM_LAST);
    rx->align_state = ALIGN_HUNT;
    memset(rx->prev, 0, sizeof(int) * 4 * (size_t)rx->z);
}

void scw_rx_reset(scw_rx_t *rx)
{
    scw_rx_reset_at(rx, rx->cycle + 1);
}

/* -------------------------------------------------------------------------- */
/* Deframer                                                                   */
/* -------------------------------------------------------------------------- */

static exited_t *exit_record(scw_rx_t *rx, long long number)
{
    exited_t *e;

    if (number < 0) return NULL;
    e = &rx->exits[number % EXIT_RING];
    return e->number == number ? e : NULL;
}

static frame_t *frame_record(scw_rx_t *rx, long long number)
{
    frame_t *f = &rx->frames[number % FRAME_RING];
    return (f->active && f->number == number) ? f : NULL;
}

static void emit_blocks(scw_rx_t *rx, frame_t *f)
{
    int z = rx->z;
    int k = f->k;
    int slots = scw_frame_slots(k, z);

    while (f->next_block < slots) {
        int b = f->next_block;
        int first = SCW_OH_BITS + SCW_BLOCK_BITS * b;
        int last = first + SCW_BLOCK_BITS - 1;
        int pos_first = first / (k * z);
        int pos_last = last / (k * z);
        scw_rx_block_t block;

        if (pos_last >= f->judged || !f->overhead_known) return;
        f->next_block++;
        if (!f->deliver) continue;

        /* An untrusted overhead also selects every erased valid bit */
        if (!f->map[b] && !(f->map_zero[b] && !f->trusted)) continue;

        memset(&block, 0, sizeof(block));
        for (int i = 0; i < SCW_BLOCK_BITS; i++)
            if (f->info[first + i]) block.data[i / 32] |= 1u << (i % 32);
        /* A selected block with bits in a termination position still
           leaves, marked, because those bits were replaced at entry */
        block.marked = !f->trusted;
        for (int p = pos_first; p <= pos_last; p++)
            if (f->uncorr[p] || f->term[p]) block.marked = 1;
        block.frame_number = f->number;
        block.frame_idx = f->idx;
        block.block = b;
        block.slot = f->slot;
        block.delivery = f->closing[pos_last] + DELIVERY_DELAY(rx->n_proc) + f->ending[pos_last]++;
        count_untimed(rx, SCW_CNT_RX_BLOCKS, 1);
        if (block.marked) count_untimed(rx, SCW_CNT_RX_MARKED, 1);
        if (f->number < rx->frame_number) rx->frame_log[f->number].blocks++;
        queue_block(rx, &block);
    }
}

/* The vote reaches every entered frame at the verdict of its position 0,
   valid or not and trusted or not, and a pair ends when it reaches the frame
   at its target index. Cleared positions reach an empty vote, because a
   flush clears it with them. */
static void reach(scw_rx_t *rx, int frame_idx)
{
    if (rx->vote_count > 0 && rx->vote_target == frame_idx) rx->vote_count = 0;
}

static void vote(scw_rx_t *rx, frame_t *f, long long q)
{
    int ann_valid = f->info[SCW_OH_ANN_VALID];
    int ann_slot = f->info[SCW_OH_ANN_SLOT];
    int countdown = 0;
    int target;

    if (!f->trusted || !ann_valid) return;
    for (int i = 0; i < 4; i++) countdown |= f->info[SCW_OH_COUNT + i] << i;
    target = (f->idx + countdown) % 16;

    if (rx->vote_count >= 3 && rx->vote_slot == ann_slot && rx->vote_target == target) return;
    if (rx->vote_count > 0 && rx->vote_slot == ann_slot && rx->vote_target == target) {
        rx->vote_count++;
    } else {
        rx->vote_count = 1;
        rx->vote_slot = ann_slot;
        rx->vote_target = target;
    }
    if (rx->vote_count == 3) {
        arm_log_t *arm;
        if (rx->arm_log_count == rx->arm_log_size) {
            rx->arm_log_size = rx->arm_log_size ? 2 * rx->arm_log_size : 16;
            rx->arm_log = (arm_log_t *)realloc(rx->arm_log, sizeof(arm_log_t) * (size_t)rx->arm_log_size);
        }

        arm = &rx->arm_log[rx->arm_log_count];
        arm->slot = ann_slot;
        arm->after = rx->exit_ref_cycle;
        arm->vote = f->closing[0] + VOTE_DELAY(rx->n_proc);
        arm->arrival = f->closing[0] + ARRIVAL_DELAY(rx->n_proc);
        arm->consumed = -1;
        arm->last = LLONG_MAX;
        rx->pend_valid = 1;
        rx->pend_slot = ann_slot;
        rx->pend_target = target;
        rx->pend_visible = q + 3 * rx->n_proc + 4 + ARM_DELAY_SLOTS;
        rx->pend_index = rx->arm_log_count;
        rx->arm_log_count++;
    }
}

/* Termination positions of a last frame start at this position */
static int first_term(int memory)
{
    return SCW_POS_PER_FRAME - (memory == 3 ? 3 : 2);
}

/* Position p is judged once row block p+3 has left */
static void judge(scw_rx_t *rx, exited_t *e, int last_frame)
{
    const scw_prof_t *p = &rx->prof[e->tag.slot & 1];
    int z = rx->z;
    int k = SCW_COLS - p->rows;
    int pos = e->tag.pos;
    int term = first_term(e->tag.memory);
    int crc_part = last_frame && pos >= 2 * term - SCW_POS_PER_FRAME && pos < term;
    int uncorr = 0;
    frame_t *f = frame_record(rx, e->tag.frame_number);

    for (int d = 0; d < 4; d++) {
        if (!e->fail[d]) continue;
        if (crc_part && pos + d >= term) continue;
        uncorr = 1;
    }
    for (int b = 0; b < k * z; b++)
        if (e->zero[b]) uncorr = 1;

    if (f && crc_part) {
        int first, crc_at;
        uint32_t crc;
        scw_frame_crc_place(k, z, SCW_POS_PER_FRAME - term, &first, &crc_at);
        crc = scw_frame_crc(f->info + first, crc_at - first);
        int crc_ok = 1;
        for (int i = 0; i < 32; i++)
            if (f->info[crc_at + i] != ((crc >> (31 - i)) & 1u)) crc_ok = 0;
        if (!crc_ok) uncorr = 1;
    }

    e->judged = 1;
    e->uncorr = uncorr;
    if (pos == 0) reach(rx, e->tag.frame_idx);
    if (!e->tag.valid) return;
    if (uncorr && e->tag.deliver) {
        count(rx, SCW_CNT_UNCORR_POS, 1, e->tag.ref_cycle + JUDGE_COUNT_DELAY(rx->n_proc));
        raise_error(rx, SCW_ERR_UNCORR, e->tag.ref_cycle + JUDGE_COUNT_DELAY(rx->n_proc));
    }
    if (!f) return;

    f->uncorr[pos] = uncorr;
    f->term[pos] = e->tag.term;
    f->closing[pos] = e->tag.ref_cycle;
    f->judged = pos + 1;
    if (last_frame) f->last = 1;
    if (pos == 0) {
        f->trusted = !uncorr && f->deliver;
        f->overhead_known = 1;
        for (int b = 0; b < scw_frame_slots(k, z); b++) {
            f->map[b] = f->info[SCW_OH_MAP + b];
            f->map_zero[b] = e->zero[SCW_OH_MAP + b];
        }
        vote(rx, f, e->number + 3);
    }
    emit_blocks(rx, f);
    if (pos == SCW_POS_PER_FRAME - 1) {
        if (rx->hook)
            rx->hook(rx->hook_user, f->number, f->slot, f->last, f->info, f->uncorr, k);
        f->active = 0;
    }
}

static void position_exit(scw_rx_t *rx, const scw_exit_t *out)
{
    int z = rx->z;
    int size = SCW_COLS * z;
    exited_t *e = &rx->exits[out->number % EXIT_RING];
    const scw_desc_t *d = &out->desc;
    long long when = out->tag.ref_cycle + EXIT_COUNT_DELAY(rx->n_proc);

    /* Record and counters */
    rx->exit_ref_cycle = out->tag.ref_cycle;
    e->number = out->number;
    e->tag = out->tag;
    e->desc = out->desc;
    memcpy(e->hard, out->hard, (size_t)size);
    memcpy(e->zero, out->zero, (size_t)size);
    memset(e->fail, 0, sizeof(e->fail));
    e->judged = 0;
    if (out->tag.valid) {
        int corrected = 0;
        for (int b = 0; b < size; b++) corrected += out->hard[b] != out->channel_sign[b];
        count(rx, SCW_CNT_DEC, (unsigned long long)size, when);
        count(rx, SCW_CNT_CORR, (unsigned long long)corrected, when);
    }
    if (d->valid && !d->skip) {
        rx->hist[out->hist_bin]++;
        log_event(rx, HIST_WORD + out->hist_bin, when, 1);
        count(rx, SCW_CNT_UPDATES, (unsigned long long)out->updates, when);
        rx->reads += (unsigned long long)out->reads;
        rx->updates += (unsigned long long)out->updates;
        if (out->stop_proc >= 0) rx->stops[out->stop_proc]++;
    }

    /* Frame record and information bits */
    if (out->tag.valid) {
        frame_t *f = &rx->frames[out->tag.frame_number % FRAME_RING];
        const scw_prof_t *p = &rx->prof[out->tag.slot & 1];
        int k = SCW_COLS - p->rows;
        if (out->tag.pos == 0) {
            memset(f, 0, offsetof(frame_t, info));
            f->active = 1;
            f->number = out->tag.frame_number;
            f->slot = out->tag.slot;
            f->deliver = out->tag.deliver;
            f->idx = out->tag.frame_idx;
            f->k = k;
        }
        if (f->active && f->number == out->tag.frame_number)
            for (int c = 0; c < k; c++)
                memcpy(f->info + (size_t)out->tag.pos * k * z + c * z, out->hard + c * z, (size_t)z);
    }

    /* Syndrome of row block. A row block covers position r-m only when its
       profile has a Bm, so a memory-2 row block never covers r-3. */
    if (d->valid && !d->skip) {
        const scw_prof_t *p = &rx->prof[d->slot & 1];
        exited_t *prev[3];
        const unsigned char *hard[3];
        int chain_pos = d->mask_b1 ? 0 : d->mask_b2 ? 1 : d->mask_b3 ? 2 : 3;
        int memory = p->memory == 3 ? 3 : 2;
        int reach = chain_pos < memory ? chain_pos : memory;
        int fails;
        for (int m = 1; m <= 3; m++) {
            prev[m - 1] = exit_record(rx, out->number - m);
            hard[m - 1] = prev[m - 1] ? prev[m - 1]->hard : NULL;
        }
        fails = scw_ref_syndrome(p, z, chain_pos, hard, e->hard);
        if (fails) {
            e->fail[0] = 1;
            for (int m = 1; m <= reach; m++)
                if (prev[m - 1]) prev[m - 1]->fail[m] = 1;
        }
    }

    /* Judgement of position number - 3 */
    {
        exited_t *j = exit_record(rx, out->number - 3);
        if (j && !j->judged) {
            int term = first_term(j->tag.memory);
            int last = 0;
            exited_t *first = NULL;
            if (j->tag.pos >= 2 * term - SCW_POS_PER_FRAME && j->tag.pos < term)
                first = exit_record(rx, out->number - 3 - j->tag.pos + term);
            if (first && first->tag.frame_number == j->tag.frame_number) last = first->tag.term;
            if (j->tag.pos >= term) last = j->tag.term;
            judge(rx, j, last);
        }
    }
}

/* -------------------------------------------------------------------------- */
/* Window entry                                                               */
/* -------------------------------------------------------------------------- */

/* Moves the waiting arm to window entry in the first slot in which it is
   visible, where it replaces an earlier arm. An arm whose target has already
   entered is dropped there instead. A target 13 to 15 indices ahead of the
   next frame to enter counts as entered, because the 4-bit index cannot
   tell it apart. */
static void arm_check(scw_rx_t *rx)
{
    const arm_log_t *arm;
    int ahead;

    if (!rx->pend_valid || scw_win_slot(rx->win) < rx->pend_visible) return;
    rx->pend_valid = 0;
    arm = &rx->arm_log[rx->pend_index];
    ahead = (rx->pend_target - rx->frame_counter) & 15;
    if (ahead >= 13) {
        end_arm(rx, rx->pend_index, arm->arrival);
        return;
    }
    if (rx->arm_valid) end_arm(rx, rx->arm_index, arm->arrival);
    rx->arm_valid = 1;
    rx->arm_slot = rx->pend_slot;
    rx->arm_target = rx->pend_target;
    rx->arm_index = rx->pend_index;
}

static int arm_visible_for(const scw_rx_t *rx, int frame_idx)
{
    return rx->arm_valid && rx->arm_target == frame_idx;
}

static void frame_rules(scw_rx_t *rx, const aligned_t *a)
{
    int idx, slot, valid, priming, chain_start;

    if (a->lock_start || !rx->entered_any) rx->frame_counter = 0;
    idx = rx->frame_counter & 15;

    /* Rule 1 */
    if (a->hit) slot = a->polarity;
    else if (arm_visible_for(rx, idx)) slot = rx->arm_slot;
    else slot = rx->prev_slot;

    /* Rules 2 to 4 */
    valid = rx->valid[slot];
    if (!valid) raise_error(rx, SCW_ERR_RX_SLOT_INV, a->cycle + ENTRY_COUNT_DELAY);
    priming = !rx->prev_valid;
    chain_start = valid && !priming && slot != rx->prev_slot;
    if (chain_start) {
        count(rx, SCW_CNT_RX_SWITCHES, 1, a->cycle + ENTRY_COUNT_DELAY);
        if (!(arm_visible_for(rx, idx) && rx->arm_slot == slot)) {
            count(rx, SCW_CNT_UNANNOUNCED, 1, a->cycle + ENTRY_COUNT_DELAY);
            raise_error(rx, SCW_ERR_UNANNOUNCED, a->cycle + ENTRY_COUNT_DELAY);
        }
    }
    if (arm_visible_for(rx, idx)) {
        rx->arm_log[rx->arm_index].consumed = a->cycle;
        rx->arm_valid = 0;
    }

    memset(&rx->frame_tag, 0, sizeof(rx->frame_tag));
    rx->frame_tag.valid = valid;
    rx->frame_tag.slot = slot;
    rx->frame_tag.deliver = valid && !priming;
    rx->frame_tag.chain_start = chain_start;
    rx->frame_tag.memory = rx->prof[slot].memory == 3 ? 3 : 2;
    rx->frame_tag.frame_idx = idx;
    rx->frame_tag.frame_number = rx->frame_number;
    rx->frame_priming = priming;
    rx->frame_term = 0;

    if (rx->frame_number >= rx->frame_log_size) {
        rx->frame_log_size = rx->frame_log_size ? 2 * rx->frame_log_size : 256;
        rx->frame_log = (scw_rx_frame_info_t *)realloc(
            rx->frame_log, sizeof(scw_rx_frame_info_t) * (size_t)rx->frame_log_size);
    }
    {
        scw_rx_frame_info_t *info = &rx->frame_log[rx->frame_number];
        info->number = rx->frame_number;
        info->slot = slot;
        info->valid = valid;
        info->deliver = valid && !priming;
        info->lock_start = a->lock_start || !rx->entered_any;
        info->chain_start = chain_start;
        info->closing_cycle = a->cycle;
        info->blocks = 0;
        info->rows = rx->prof[slot].rows;
        info->memory = rx->frame_tag.memory;
    }

    rx->prev_valid = valid;
    rx->prev_slot = slot;
    rx->entered_any = 1;
    rx->status_slot = slot;
    rx->status_run = valid;
    rx->frame_counter++;
    rx->frame_number++;
}

static void enter_word(scw_rx_t *rx, const aligned_t *a)
{
    int z = rx->z;
    int pos = a->word / SCW_WORDS_PER_POS;
    int phase = a->word % SCW_WORDS_PER_POS;

    arm_check(rx);
    if (a->word == 0) frame_rules(rx, a);
    if (!rx->entered_any) return;

    if (phase == 0) {
        int iters = rx->n_proc, offset = 1, early_stop = 0;
        int memory = rx->frame_tag.memory;
        int term = first_term(memory);

        /* Rule 5 from the next frame's AW result. The newest aligned word
           belongs to the next frame, which carries its AW result. */
        if (pos == term) {
            int next_idx = (rx->frame_tag.frame_idx + 1) & 15;
            int next_slot = rx->frame_tag.slot;
            int next_word = SCW_WORDS_PER_POS * pos + ENTRY_DELAY_WORDS - SCW_WORDS_PER_FRAME;
            if (rx->newest.word == next_word && rx->newest.hit) next_slot = rx->newest.polarity;
            else if (arm_visible_for(rx, next_idx)) next_slot = rx->arm_slot;
            rx->frame_term = next_slot != rx->frame_tag.slot;
        }

        dec_values(rx, a->in_word, &iters, &offset, &early_stop);
        rx->pos_tag = rx->frame_tag;
        rx->pos_tag.pos = pos;
        rx->pos_tag.term = pos >= term && rx->frame_term;
        rx->pos_tag.last_frame = rx->frame_term;
        rx->pos_tag.chain_start = rx->frame_tag.chain_start && pos == 0;
        memset(&rx->pos_desc, 0, sizeof(rx->pos_desc));
        rx->pos_desc.valid = rx->frame_tag.valid;
        rx->pos_desc.slot = rx->frame_tag.slot;
        rx->pos_desc.skip = rx->frame_priming && pos < memory;
        rx->pos_desc.mask_b1 = rx->frame_tag.chain_start && pos == 0;
        rx->pos_desc.mask_b2 = rx->frame_tag.chain_start && pos <= 1;
        rx->pos_desc.mask_b3 = rx->frame_tag.chain_start && pos <= 2;
        rx->pos_desc.iters = iters;
        rx->pos_desc.offset = offset;
        rx->pos_desc.early_stop = early_stop;
        rx->pos_started = 1;
    }
    if (!rx->pos_started) return;

    /* Columns 4 phase to 4 phase + 3 */
    {
        int k = SCW_COLS - rx->prof[rx->pos_tag.slot & 1].rows;
        for (int i = 0; i < 4 * z; i++) {
            int col = 4 * phase + i / z;
            int at = col * z + i % z;
            rx->channel[at] = a->llr[i];
            rx->entry[at] = (rx->pos_tag.term && col < k) ? SCW_POST_MAX : a->llr[i];
        }
    }

    if (phase == SCW_WORDS_PER_POS - 1) {
        scw_exit_t out;
        rx->pos_started = 0;
        rx->pos_tag.ref_cycle = a->cycle;
        if (scw_win_step(rx->win, &rx->pos_tag, &rx->pos_desc, rx->entry, NULL, rx->channel, &out))
            position_exit(rx, &out);
    }
}

static void deliver_word(scw_rx_t *rx, const int *llr, int word, int lock_start)
{
    int z = rx->z;
    aligned_t *slot;

    /* Descrambler */
    rx->newest.word = word;
    rx->newest.hit = rx->frame_hit;
    rx->newest.polarity = rx->frame_polarity;
    rx->newest.lock_start = lock_start;
    rx->newest.in_word = rx->in_word;
    rx->newest.cycle = rx->cycle;
    for (int i = 0; i < 4 * z; i++) {
        int n = word * 4 * z + i;
        int v = llr[i];
        if (n >= SCW_AW_BITS && rx->prbs[n]) v = -v;
        rx->newest.llr[i] = v;
    }

    /* Three-slot entry delay */
    if (rx->delay_count == ENTRY_DELAY_WORDS) {
        enter_word(rx, &rx->delay[rx->delay_head]);
        rx->delay_head = (rx->delay_head + 1) % ENTRY_DELAY_WORDS;
        rx->delay_count--;
    }
    slot = &rx->delay[(rx->delay_head + rx->delay_count) % ENTRY_DELAY_WORDS];
    {
        int *keep = slot->llr;
        memcpy(keep, rx->newest.llr, sizeof(int) * 4 * (size_t)z);
        *slot = rx->newest;
        slot->llr = keep;
    }
    rx->delay_count++;
}

/* -------------------------------------------------------------------------- */
/* Aligner                                                                    */
/* -------------------------------------------------------------------------- */

/* Returns -1 for a miss, else the polarity */
static int match_at(const scw_rx_t *rx, int offset)
{
    int at = offset / 64;
    int shift = offset % 64;
    uint64_t bits = rx->window[at] >> shift;
    int dist;

    if (shift) bits |= rx->window[at + 1] << (64 - shift);
    dist = __builtin_popcountll(bits ^ rx->aw);
    if (dist <= HIT_MAX_DIST) return 0;
    if (dist >= SCW_AW_BITS - HIT_MAX_DIST) return 1;
    return -1;
}

static void hunt(scw_rx_t *rx)
{
    for (int o = 0; o < 4 * rx->z; o++)
        if (match_at(rx, o) >= 0) {
            rx->align_state = ALIGN_CHECK;
            rx->offset = o;
            rx->hits = 1;
            rx->next_check = rx->in_word + SCW_WORDS_PER_FRAME;
            return;
        }
    rx->align_state = ALIGN_HUNT;
}

static void aligned_word(const scw_rx_t *rx, int *out)
{
    int n = 4 * rx->z;

    for (int i = 0; i < n; i++) {
        int at = rx->offset + i;
        out[i] = at < n ? rx->prev[at] : rx->cur[at - n];
    }
}

void scw_rx_push(scw_rx_t *rx, const int *llr, int valid)
{
    scw_rx_push_at(rx, rx->cycle + 1, llr, valid);
}

void scw_rx_push_at(scw_rx_t *rx, long long cycle, const int *llr, int valid)
{
    int n = 4 * rx->z;
    int *word = (int *)malloc(sizeof(int) * (size_t)n);

    /* Input word */
    rx->cycle = cycle;
    if (!valid) count(rx, SCW_CNT_GAP_WORDS, 1, cycle + GAP_COUNT_DELAY);
    for (int i = 0; i < n; i++) {
        int v = valid ? llr[i] : 0;
        if (v < -SCW_LLR_MAX) v = -SCW_LLR_MAX;
        if (v > SCW_LLR_MAX) v = SCW_LLR_MAX;
        rx->cur[i] = v;
    }
    memset(rx->window, 0, sizeof(uint64_t) * ((size_t)(2 * n) / 64 + 2));
    for (int i = 0; i < n; i++) {
        if (rx->prev[i] < 0) rx->window[i / 64] |= 1ull << (i % 64);
        if (rx->cur[i] < 0) rx->window[(n + i) / 64] |= 1ull << ((n + i) % 64);
    }

    /* Aligner state */
    switch (rx->align_state) {
    case ALIGN_HUNT:
        hunt(rx);
        break;
    case ALIGN_CHECK:
        if (rx->in_word == rx->next_check) {
            int pol = match_at(rx, rx->offset);
            if (pol < 0) {
                hunt(rx);
            } else if (++rx->hits == LOCK_HITS) {
                rx->align_state = ALIGN_LOCK;
                rx->misses = 0;
                rx->frame_word = 0;
                rx->frame_hit = 1;
                rx->frame_polarity = pol;
                count(rx, SCW_CNT_LOCK_GAIN, 1, cycle + ALIGN_COUNT_DELAY);
                aligned_word(rx, word);
                deliver_word(rx, word, 0, 1);
                rx->frame_word = 1;
            } else {
                rx->next_check += SCW_WORDS_PER_FRAME;
            }
        }
        break;
    default:
        if (rx->frame_word == 0) {
            int pol = match_at(rx, rx->offset);
            if (pol < 0) {
                count(rx, SCW_CNT_AW_MISS, 1, cycle + ALIGN_COUNT_DELAY);
                rx->frame_hit = 0;
                if (++rx->misses == LOSS_MISSES) {
                    count(rx, SCW_CNT_LOCK_LOSS, 1, cycle + ALIGN_COUNT_DELAY);
                    raise_error(rx, SCW_ERR_LOCK_LOSS, cycle + ALIGN_COUNT_DELAY);

                    /* Positions whose count falls after the flush never count */
                    drop_events(rx, exit_word, cycle + LOSS_EXIT_LAST);
                    drop_events(rx, judge_word, cycle + LOSS_JUDGE_LAST);
                    flush_receive(rx, cycle, cycle + LOSS_JUDGE_LAST, cycle + LOSS_ARM_LAST);
                    hunt(rx);
                    break;
                }
            } else {
                rx->misses = 0;
                rx->frame_hit = 1;
                rx->frame_polarity = pol;
            }
        }
        aligned_word(rx, word);
        deliver_word(rx, word, rx->frame_word, 0);
        rx->frame_word = (rx->frame_word + 1) % SCW_WORDS_PER_FRAME;
        break;
    }

    memcpy(rx->prev, rx->cur, sizeof(int) * (size_t)n);
    rx->in_word++;
    free(word);
}

/* -------------------------------------------------------------------------- */
/* Queries                                                                    */
/* -------------------------------------------------------------------------- */

unsigned long long scw_rx_counter(const scw_rx_t *rx, int word)
{
    if (word == SCW_CNT_CORR + 1) return rx->cnt[SCW_CNT_CORR] >> 32;
    if (word == SCW_CNT_DEC + 1) return rx->cnt[SCW_CNT_DEC] >> 32;
    if (word < 0 || word >= SCW_CNT_WORDS) return 0;
    return rx->cnt[word];
}

unsigned long long scw_rx_hist(const scw_rx_t *rx, int bin)
{
    if (bin < 0 || bin > rx->n_proc) return 0;
    return rx->hist[bin];
}

unsigned long long scw_rx_stop_count(const scw_rx_t *rx, int proc)
{
    if (proc < 0 || proc >= rx->n_proc) return 0;
    return rx->stops[proc];
}

unsigned long long scw_rx_reads(const scw_rx_t *rx)
{
    return rx->reads;
}

unsigned long long scw_rx_updates(const scw_rx_t *rx)
{
    return rx->updates;
}

void scw_rx_status(const scw_rx_t *rx, scw_rx_status_t *status)
{
    status->lock = rx->align_state == ALIGN_LOCK;
    status->slot = rx->status_slot;
    status->run = rx->status_run && status->lock;
    status->armed = rx->arm_valid || rx->pend_valid;
}

unsigned scw_rx_take_errors(scw_rx_t *rx)
{
    unsigned e = rx->errors;
    rx->errors = 0;
    return e;
}

long long scw_rx_input_words(const scw_rx_t *rx)
{
    return rx->in_word;
}

int scw_rx_align_offset(const scw_rx_t *rx)
{
    return rx->align_state == ALIGN_HUNT ? -1 : rx->offset;
}

void scw_rx_set_frame_hook(scw_rx_t *rx, scw_rx_frame_hook_t hook, void *user)
{
    rx->hook = hook;
    rx->hook_user = user;
}

unsigned scw_rx_errors_between(const scw_rx_t *rx, long long from, long long to)
{
    unsigned bits = 0;

    for (long long i = 0; i < rx->event_count; i++) {
        const event_t *e = &rx->events[i];
        if (e->word >= ERR_WORD && !e->dropped && e->cycle >= from && e->cycle <= to)
            bits |= 1u << (e->word - ERR_WORD);
    }
    return bits;
}

long long scw_rx_last_cycle(const scw_rx_t *rx)
{
    return rx->cycle;
}

long long scw_rx_frames_entered(const scw_rx_t *rx)
{
    return rx->frame_number;
}

int scw_rx_frame_info(const scw_rx_t *rx, long long number, scw_rx_frame_info_t *info)
{
    if (number < 0 || number >= rx->frame_number) return -1;
    *info = rx->frame_log[number];
    return 0;
}

int scw_rx_arms_made(const scw_rx_t *rx)
{
    return rx->arm_log_count;
}

int scw_rx_arm_info(const scw_rx_t *rx, int index, int *slot, long long *after)
{
    if (index < 0 || index >= rx->arm_log_count) return -1;
    *slot = rx->arm_log[index].slot;
    *after = rx->arm_log[index].after;
    return 0;
}

/* -------------------------------------------------------------------------- */
/* Receive slot use                                                           */
/* -------------------------------------------------------------------------- */

static long long claim_cycle(const scw_rx_frame_info_t *info, int entry_delay)
{
    return info->closing_cycle + entry_delay;
}

/* Last cycle of the exit slot of position pos of a frame */
static long long exit_end(const scw_rx_t *rx, const scw_rx_frame_info_t *info, int pos,
                          int entry_delay)
{
    return claim_cycle(info, entry_delay) +
           (long long)SCW_WORDS_PER_POS * (pos + 3 * rx->n_proc + 4) + SCW_WORDS_PER_POS - 1;
}

long long scw_rx_exit_cycle(const scw_rx_t *rx, long long number, int pos, int entry_delay)
{
    if (number < 0 || number >= rx->frame_number) return -1;
    return exit_end(rx, &rx->frame_log[number], pos, entry_delay);
}

/* First flush at or after cycle from, or -1 */
static long long next_flush(const scw_rx_t *rx, long long from)
{
    for (int i = 0; i < rx->flush_count; i++)
        if (rx->flush_log[i] >= from) return rx->flush_log[i];
    return -1;
}

static unsigned arms_held(const scw_rx_t *rx, long long cycle, int entry_delay);

unsigned scw_rx_in_use(const scw_rx_t *rx, long long cycle, int entry_delay, unsigned *defined)
{
    unsigned held = 0;
    unsigned open = 0;
    long long horizon = (long long)SCW_WORDS_PER_POS * (SCW_POS_PER_FRAME + 3 * rx->n_proc + 5) +
                        RELEASE_HOLD + entry_delay;

    /* Frames from claim to release */
    for (long long n = 0; n < rx->frame_number; n++) {
        const scw_rx_frame_info_t *info = &rx->frame_log[n];
        long long claim, release, flush;
        if (!info->valid) continue;
        claim = claim_cycle(info, entry_delay);
        if (claim > cycle) break;

        /* A flush between the closing word and the claim empties the entry
           delay, so the frame never claims its slot */
        flush = next_flush(rx, info->closing_cycle);
        if (flush >= 0 && flush < claim) continue;

        release = exit_end(rx, info, SCW_POS_PER_FRAME - 1, entry_delay) + RELEASE_HOLD + 1;
        flush = next_flush(rx, claim);
        if (flush >= 0 && flush < release) {
            if (cycle < flush) held |= 1u << info->slot;
            else if (cycle < release) open |= 1u << info->slot;
        } else if (cycle < release) {
            held |= 1u << info->slot;
        }
    }

    /* Frames that were still in the entry delay at a flush, and tags that
       the flush clears at a cycle of its own */
    for (int i = 0; i < rx->flush_count; i++)
        if (cycle >= rx->flush_log[i] && cycle < rx->flush_log[i] + horizon) open = 3;

    /* Vote arms */
    held |= arms_held(rx, cycle, entry_delay);

    *defined = 3u & ~(open & ~held);
    return held;
}

/* Last cycle in which an arm holds its slot, LLONG_MAX while not known */
static long long arm_end(const arm_log_t *arm, int entry_delay)
{
    long long last = arm->last;
    if (arm->consumed >= 0 && arm->consumed + entry_delay < last) last = arm->consumed + entry_delay;
    return last;
}

static unsigned arms_held(const scw_rx_t *rx, long long cycle, int entry_delay)
{
    unsigned held = 0;

    for (int a = 0; a < rx->arm_log_count; a++) {
        const arm_log_t *arm = &rx->arm_log[a];
        if (cycle >= arm->vote && cycle <= arm_end(arm, entry_delay)) held |= 1u << arm->slot;
    }
    return held;
}

int scw_rx_armed(const scw_rx_t *rx, long long cycle, int entry_delay)
{
    return arms_held(rx, cycle, entry_delay) != 0;
}

int scw_rx_arm_hold(const scw_rx_t *rx, int index, int *slot, long long *vote, long long *arrival)
{
    if (index < 0 || index >= rx->arm_log_count) return -1;
    *slot = rx->arm_log[index].slot;
    *vote = rx->arm_log[index].vote;
    *arrival = rx->arm_log[index].arrival;
    return 0;
}
