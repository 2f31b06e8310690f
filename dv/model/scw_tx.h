/* ========================================================================== */
/* scw_tx.h                                                                   */
/* Cycle-stepped model of the transmit path                                   */
/* ========================================================================== */

#ifndef SCW_TX_H
#define SCW_TX_H

#include <stdint.h>

#include "scw_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Cycles are counted by the caller on any fixed origin. Calls must come in
   nondecreasing cycle order. Frame f of a run has its start at
   start + 72f - 48 and its word w leaves tx_data at start + 72f + w, where
   start is the cycle given to scw_tx_start. A block handshake at cycle c is
   framed by the first frame start after c. An arm accepted at cycle c is
   taken by the first frame start after c, and is checked against the state
   after any frame start at c. An ARM register write is checked in its setup
   cycle s and acts at the end of its access cycle s + 1. */

typedef struct scw_tx scw_tx_t;

typedef struct {
    int       run;
    int       slot;
    int       pending;
    int       countdown;
    int       chain_frames;
} scw_tx_status_t;

/* Frame record kept for checks and the channel */
typedef struct {
    long long number;
    int       slot;
    int       chain_start;
    int       last;
    int       blocks;
    int       ann_valid;
    int       ann_slot;
    int       countdown;
    long long chain_position;
} scw_tx_frame_t;

scw_tx_t *scw_tx_new(int z);
void      scw_tx_free(scw_tx_t *tx);

/* Slot contents and valid bit as the TX path sees them */
void      scw_tx_set_slot(scw_tx_t *tx, int slot, const scw_prof_t *p, int valid);

/* TX path starts a chain under slot, word 0 of its first frame at cycle */
void      scw_tx_start(scw_tx_t *tx, long long cycle, int slot);

/* TX reset: FIFO emptied, pending switch cancelled, path stopped */
void      scw_tx_reset(scw_tx_t *tx);

/* Block taken at s_axis, 32 words with bit n in word n/32 bit n%32 */
void      scw_tx_block(scw_tx_t *tx, long long cycle, const uint32_t *data);

/* ARM write at cycle. Returns 1 and records the arm when the rules accept
   it, 0 when it is refused. */
int       scw_tx_arm(scw_tx_t *tx, long long cycle, int slot, int lead);

/* ARM register write whose setup cycle is setup, checked against the state
   after the events of that cycle. An accepted arm acts at the end of the
   access cycle, setup + 1, and shows in the status from that cycle on. Must
   be called before any event of a later cycle. */
int       scw_tx_arm_write(scw_tx_t *tx, long long setup, int slot, int lead);

/* Expected tx_data at cycle into (4z+31)/32 words. Returns tx_valid. */
int       scw_tx_word(scw_tx_t *tx, long long cycle, uint32_t *data);

/* Coded bits of the word before scrambling, one per byte, 4z bytes */
int       scw_tx_word_coded(scw_tx_t *tx, long long cycle, unsigned char *bits);

void      scw_tx_status(scw_tx_t *tx, long long cycle, scw_tx_status_t *status);

/* Frame record of the frame whose words leave at cycle, or -1 */
int       scw_tx_frame_at(scw_tx_t *tx, long long cycle, scw_tx_frame_t *frame);

/* Coded bits of position pos of the frame that leaves at cycle, [24][z] */
int       scw_tx_position_bits(scw_tx_t *tx, long long cycle, int pos, unsigned char *bits);

/* Slots in TX use at cycle, bit per slot, after the events of that cycle.
   The active slot and an armed target are in use. After a commit the old
   slot stays in use up to the cycle in which word 0 of the new chain
   leaves tx_data, 48 cycles after its frame start, and is free from the
   next cycle. */
unsigned  scw_tx_in_use(scw_tx_t *tx, long long cycle);

/* Blocks in the client FIFO at cycle: taken before cycle, less those framed
   by frame starts up to and including cycle. s_axis_tready may be high only
   while this is below 80. */
int       scw_tx_fifo_level(scw_tx_t *tx, long long cycle);

/* Client blocks taken and framed so far */
long long scw_tx_blocks_taken(const scw_tx_t *tx);
long long scw_tx_blocks_framed(const scw_tx_t *tx);

#ifdef __cplusplus
}
#endif

#endif
