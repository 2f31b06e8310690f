/* ========================================================================== */
/* scw_tx.c                                                                   */
/* Cycle-stepped model of the transmit path                                   */
/* ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "scw_frame.h"
#include "scw_tx.h"

#define TX_MAP_LEAD   48
#define TX_FIFO_DEPTH 80
#define FRAME_RING    4
#define MIN_LEAD      8
#define MAX_LEAD      15
#define MIN_CHAIN_M2  20
#define MIN_CHAIN_M3  28

typedef struct {
    long long      cycle;
    uint32_t       data[SCW_BLOCK_WORDS];
} tx_block_t;

typedef struct {
    scw_tx_frame_t info;
    unsigned char *coded;     /* [12][24][z] */
    unsigned char *line;      /* [72][4z] scrambled */
} tx_frame_t;

struct scw_tx {
    int            z;
    scw_prof_t     prof[2];
    int            valid[2];
    unsigned char *prbs;

    /* Run state */
    int            running;
    long long      origin;
    long long      next_frame;
    int            slot;
    int            chain_frames;
    long long      chain_position;
    int            new_chain;
    unsigned char *prev[3];

    /* Switch */
    int            arm_pending;
    int            arm_slot;
    int            arm_lead;
    long long      arm_cycle;
    int            counting;
    int            count_slot;
    int            count_next;
    int            committed_pending;
    int            last_countdown;
    int            old_slot;
    long long      old_until;

    /* Client FIFO */
    tx_block_t    *fifo;
    long long      taken;
    long long      framed;

    tx_frame_t     frames[FRAME_RING];
};

/* -------------------------------------------------------------------------- */
/* Setup                                                                      */
/* -------------------------------------------------------------------------- */

scw_tx_t *scw_tx_new(int z)
{
    scw_tx_t *tx = (scw_tx_t *)calloc(1, sizeof(*tx));
    int frame_bits = SCW_WORDS_PER_FRAME * 4 * z;

    tx->z = z;
    tx->prbs = (unsigned char *)malloc((size_t)frame_bits);
    scw_frame_prbs(tx->prbs, frame_bits);
    for (int m = 0; m < 3; m++) tx->prev[m] = (unsigned char *)calloc((size_t)SCW_COLS * z, 1);
    tx->fifo = (tx_block_t *)calloc(TX_FIFO_DEPTH * 4, sizeof(tx_block_t));
    for (int i = 0; i < FRAME_RING; i++) {
        tx->frames[i].coded = (unsigned char *)calloc((size_t)SCW_POS_PER_FRAME * SCW_COLS * z, 1);
        tx->frames[i].line = (unsigned char *)calloc((size_t)frame_bits, 1);
        tx->frames[i].info.number = -1;
    }
    return tx;
}

void scw_tx_free(scw_tx_t *tx)
{
    if (!tx) return;
    for (int i = 0; i < FRAME_RING; i++) {
        free(tx->frames[i].coded);
        free(tx->frames[i].line);
    }
    free(tx->prbs);
    for (int m = 0; m < 3; m++) free(tx->prev[m]);
    free(tx->fifo);
    free(tx);
}

void scw_tx_set_slot(scw_tx_t *tx, int slot, const scw_prof_t *p, int valid)
{
    if (p) tx->prof[slot & 1] = *p;
    tx->valid[slot & 1] = valid;
}

void scw_tx_reset(scw_tx_t *tx)
{
    tx->running = 0;
    tx->arm_pending = 0;
    tx->counting = 0;
    tx->committed_pending = 0;
    tx->old_until = 0;
    tx->framed = tx->taken;
    for (int i = 0; i < FRAME_RING; i++) tx->frames[i].info.number = -1;
}

void scw_tx_start(scw_tx_t *tx, long long cycle, int slot)
{
    tx->running = 1;
    tx->origin = cycle;
    tx->next_frame = 0;
    tx->slot = slot & 1;
    tx->chain_frames = 0;
    tx->new_chain = 1;
    tx->arm_pending = 0;
    tx->counting = 0;
    tx->committed_pending = 0;
    tx->last_countdown = 0;
    tx->old_until = 0;
    for (int i = 0; i < FRAME_RING; i++) tx->frames[i].info.number = -1;
}

/* -------------------------------------------------------------------------- */
/* Frame builder                                                              */
/* -------------------------------------------------------------------------- */

static long long frame_start(const scw_tx_t *tx, long long frame)
{
    return tx->origin + SCW_WORDS_PER_FRAME * frame - TX_MAP_LEAD;
}

static void build_frame(scw_tx_t *tx)
{
    int z = tx->z;
    long long number = tx->next_frame;
    long long start = frame_start(tx, number);
    tx_frame_t *frame = &tx->frames[number % FRAME_RING];
    scw_tx_frame_t *info = &frame->info;
    const scw_prof_t *p;
    int k, slots, ready, info_bits;
    unsigned char *bits;

    /* Chain and switch state */
    if (tx->new_chain) {
        if (tx->committed_pending) {
            tx->old_slot = tx->slot;
            tx->old_until = start + TX_MAP_LEAD + 1;
            tx->slot = tx->count_slot;
        }
        tx->chain_frames = 0;
        tx->chain_position = 0;
        tx->committed_pending = 0;
        for (int m = 0; m < 3; m++) memset(tx->prev[m], 0, (size_t)SCW_COLS * z);
    }
    memset(info, 0, sizeof(*info));
    info->number = number;
    info->chain_start = tx->new_chain;
    tx->new_chain = 0;
    if (tx->chain_frames < 1000000) tx->chain_frames++;

    if (tx->arm_pending && tx->arm_cycle < start && !tx->counting) {
        tx->counting = 1;
        tx->count_slot = tx->arm_slot;
        tx->count_next = tx->arm_lead;
        tx->arm_pending = 0;
        tx->committed_pending = 1;
    }
    info->slot = tx->slot;
    if (tx->counting) {
        info->ann_valid = 1;
        info->ann_slot = tx->count_slot;
        info->countdown = tx->count_next;
        info->last = tx->count_next == 1;
    }
    tx->last_countdown = info->countdown;
    info->chain_position = tx->chain_position;

    p = &tx->prof[tx->slot];
    k = SCW_COLS - p->rows;
    slots = info->last ? scw_frame_last_slots(k, z, p->memory) : scw_frame_slots(k, z);

    /* Blocks taken before the frame start */
    ready = 0;
    while (tx->framed + ready < tx->taken &&
           tx->fifo[(tx->framed + ready) % (TX_FIFO_DEPTH * 4)].cycle < start)
        ready++;
    info->blocks = ready < slots ? ready : slots;

    /* Information bits */
    info_bits = SCW_POS_PER_FRAME * k * z;
    bits = (unsigned char *)calloc((size_t)info_bits, 1);
    {
        unsigned long long aw = scw_ref_align_word();
        for (int i = 0; i < SCW_AW_BITS; i++)
            bits[i] = (unsigned char)(((aw >> i) & 1u) ^ (unsigned)tx->slot);
    }
    bits[SCW_OH_SLOT] = (unsigned char)tx->slot;
    bits[SCW_OH_ANN_VALID] = (unsigned char)info->ann_valid;
    bits[SCW_OH_ANN_SLOT] = (unsigned char)(info->ann_valid ? info->ann_slot : 0);
    for (int i = 0; i < 4; i++)
        bits[SCW_OH_COUNT + i] = (unsigned char)((info->countdown >> i) & 1);
    bits[SCW_OH_LAST] = (unsigned char)info->last;
    for (int b = 0; b < info->blocks; b++) {
        const tx_block_t *blk = &tx->fifo[(tx->framed + b) % (TX_FIFO_DEPTH * 4)];
        bits[SCW_OH_MAP + b] = 1;
        for (int i = 0; i < SCW_BLOCK_BITS; i++)
            bits[SCW_OH_BITS + SCW_BLOCK_BITS * b + i] =
                (unsigned char)((blk->data[i / 32] >> (i % 32)) & 1u);
    }
    tx->framed += info->blocks;
    if (info->last) {
        int first, crc_at;
        uint32_t crc;
        scw_frame_crc_place(k, z, p->memory, &first, &crc_at);
        memset(bits + crc_at + 32, 0, (size_t)(p->memory * k * z));
        crc = scw_frame_crc(bits + first, crc_at - first);
        for (int i = 0; i < 32; i++)
            bits[crc_at + i] = (unsigned char)((crc >> (31 - i)) & 1u);
    }

    /* Encoder */
    for (int pos = 0; pos < SCW_POS_PER_FRAME; pos++) {
        unsigned char *coded = frame->coded + (size_t)pos * SCW_COLS * z;
        unsigned char *oldest = tx->prev[2];
        long long cp = tx->chain_position + pos;
        memset(coded, 0, (size_t)SCW_COLS * z);
        for (int c = 0; c < k; c++)
            memcpy(coded + c * z, bits + (size_t)pos * k * z + c * z, (size_t)z);
        scw_ref_encode(p, z, cp > 3 ? 3 : (int)cp, (const unsigned char *const *)tx->prev, coded);
        tx->prev[2] = tx->prev[1];
        tx->prev[1] = tx->prev[0];
        tx->prev[0] = oldest;
        memcpy(tx->prev[0], coded, (size_t)SCW_COLS * z);
    }
    tx->chain_position += SCW_POS_PER_FRAME;
    free(bits);

    /* Line words and scrambler */
    for (int word = 0; word < SCW_WORDS_PER_FRAME; word++) {
        const unsigned char *coded = frame->coded + (size_t)(word / 6) * SCW_COLS * z;
        int w = word % 6;
        for (int i = 0; i < 4 * z; i++) {
            int n = word * 4 * z + i;
            int bit = coded[(4 * w + i / z) * z + i % z];
            if (n >= SCW_AW_BITS) bit ^= tx->prbs[n];
            frame->line[n] = (unsigned char)bit;
        }
    }

    /* Countdown and commit */
    if (tx->counting) {
        tx->count_next--;
        if (info->last) {
            tx->counting = 0;
            tx->new_chain = 1;
        }
    }
    tx->next_frame++;
}

static void advance(scw_tx_t *tx, long long cycle)
{
    if (!tx->running) return;
    while (frame_start(tx, tx->next_frame) <= cycle) build_frame(tx);
}

/* -------------------------------------------------------------------------- */
/* Port events                                                                */
/* -------------------------------------------------------------------------- */

void scw_tx_block(scw_tx_t *tx, long long cycle, const uint32_t *data)
{
    tx_block_t *blk;

    advance(tx, cycle);
    blk = &tx->fifo[tx->taken % (TX_FIFO_DEPTH * 4)];
    blk->cycle = cycle;
    memcpy(blk->data, data, sizeof(blk->data));
    tx->taken++;
}

static int arm_allowed(scw_tx_t *tx, long long cycle, int slot, int lead)
{
    int frames;

    advance(tx, cycle);
    frames = tx->chain_frames > 255 ? 255 : tx->chain_frames;
    if (!tx->running) return 0;
    if (slot < 0 || slot > 1 || !tx->valid[slot] || slot == tx->slot) return 0;
    if (tx->arm_pending || tx->committed_pending) return 0;
    if (lead < MIN_LEAD || lead > MAX_LEAD) return 0;
    if (frames + lead < (tx->prof[tx->slot].memory == 3 ? MIN_CHAIN_M3 : MIN_CHAIN_M2)) return 0;
    return 1;
}

static void arm_record(scw_tx_t *tx, int slot, int lead, long long acts)
{
    tx->arm_pending = 1;
    tx->arm_slot = slot;
    tx->arm_lead = lead;
    tx->arm_cycle = acts;
}

int scw_tx_arm(scw_tx_t *tx, long long cycle, int slot, int lead)
{
    if (!arm_allowed(tx, cycle, slot, lead)) return 0;
    arm_record(tx, slot, lead, cycle);
    return 1;
}

int scw_tx_arm_write(scw_tx_t *tx, long long setup, int slot, int lead)
{
    if (!arm_allowed(tx, setup, slot, lead)) return 0;
    arm_record(tx, slot, lead, setup + 1);
    return 1;
}

static tx_frame_t *frame_at(scw_tx_t *tx, long long cycle, int *word)
{
    long long number;
    tx_frame_t *frame;

    if (!tx->running || cycle < tx->origin) return NULL;
    advance(tx, cycle);
    number = (cycle - tx->origin) / SCW_WORDS_PER_FRAME;
    frame = &tx->frames[number % FRAME_RING];
    if (frame->info.number != number) return NULL;
    if (word) *word = (int)((cycle - tx->origin) % SCW_WORDS_PER_FRAME);
    return frame;
}

int scw_tx_word(scw_tx_t *tx, long long cycle, uint32_t *data)
{
    int z = tx->z;
    int word;
    tx_frame_t *frame = frame_at(tx, cycle, &word);

    memset(data, 0, sizeof(uint32_t) * (size_t)((4 * z + 31) / 32));
    if (!frame) return 0;
    for (int i = 0; i < 4 * z; i++)
        if (frame->line[word * 4 * z + i]) data[i / 32] |= 1u << (i % 32);
    return 1;
}

int scw_tx_word_coded(scw_tx_t *tx, long long cycle, unsigned char *bits)
{
    int z = tx->z;
    int word;
    tx_frame_t *frame = frame_at(tx, cycle, &word);

    if (!frame) return 0;
    {
        const unsigned char *coded = frame->coded + (size_t)(word / 6) * SCW_COLS * z;
        int w = word % 6;
        for (int i = 0; i < 4 * z; i++) bits[i] = coded[(4 * w + i / z) * z + i % z];
    }
    return 1;
}

int scw_tx_frame_at(scw_tx_t *tx, long long cycle, scw_tx_frame_t *info)
{
    tx_frame_t *frame = frame_at(tx, cycle, NULL);

    if (!frame) return -1;
    *info = frame->info;
    return 0;
}

int scw_tx_position_bits(scw_tx_t *tx, long long cycle, int pos, unsigned char *bits)
{
    tx_frame_t *frame = frame_at(tx, cycle, NULL);

    if (!frame) return -1;
    memcpy(bits, frame->coded + (size_t)pos * SCW_COLS * tx->z, (size_t)SCW_COLS * tx->z);
    return 0;
}

void scw_tx_status(scw_tx_t *tx, long long cycle, scw_tx_status_t *status)
{
    advance(tx, cycle);
    status->run = tx->running;
    status->slot = tx->slot;
    status->pending = (tx->arm_pending && cycle >= tx->arm_cycle) || tx->committed_pending;
    status->countdown = tx->last_countdown;
    status->chain_frames = tx->chain_frames > 255 ? 255 : tx->chain_frames;
}

unsigned scw_tx_in_use(scw_tx_t *tx, long long cycle)
{
    unsigned mask;

    advance(tx, cycle);
    if (!tx->running) return 0;
    mask = 1u << tx->slot;
    if (tx->arm_pending && cycle >= tx->arm_cycle) mask |= 1u << tx->arm_slot;
    if (tx->committed_pending) mask |= 1u << tx->count_slot;
    if (cycle < tx->old_until) mask |= 1u << tx->old_slot;
    return mask;
}

int scw_tx_fifo_level(scw_tx_t *tx, long long cycle)
{
    long long level;

    advance(tx, cycle);
    level = tx->taken - tx->framed;
    for (long long i = tx->framed; i < tx->taken; i++)
        if (tx->fifo[i % (TX_FIFO_DEPTH * 4)].cycle >= cycle) level--;
    return (int)level;
}

long long scw_tx_blocks_taken(const scw_tx_t *tx)
{
    return tx->taken;
}

long long scw_tx_blocks_framed(const scw_tx_t *tx)
{
    return tx->framed;
}
