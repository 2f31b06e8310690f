/* ========================================================================== */
/* scw_rx.h                                                                   */
/* Word-level model of the receive path                                       */
/* ========================================================================== */

#ifndef SCW_RX_H
#define SCW_RX_H

#include <stdint.h>

#include "scw_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Input words are counted from 0 at scw_rx_new and go on counting across
   resets. A position's input word is the input word that completes its
   aligned word 0. The model delivers blocks in order, each with the cycle
   in which it leaves the client port (Interface Specification, section
   4.2). A loss of lock or an RX reset loses every block that would leave
   after its cut, and every other block is exact. */

typedef struct scw_rx scw_rx_t;

/* Counter words as numbered in the counter snapshot */
#define SCW_CNT_CORR        0
#define SCW_CNT_DEC         2
#define SCW_CNT_UNCORR_POS  4
#define SCW_CNT_LOCK_GAIN   5
#define SCW_CNT_LOCK_LOSS   6
#define SCW_CNT_AW_MISS     7
#define SCW_CNT_GAP_WORDS   8
#define SCW_CNT_RX_SWITCHES 9
#define SCW_CNT_UNANNOUNCED 10
#define SCW_CNT_RX_BLOCKS   11
#define SCW_CNT_RX_MARKED   12
#define SCW_CNT_TX_BLOCKS   13
#define SCW_CNT_UPDATES     14
#define SCW_CNT_WORDS       15

/* ERR bits of the receive path */
#define SCW_ERR_RX_SLOT_INV 4
#define SCW_ERR_UNANNOUNCED 5
#define SCW_ERR_UNCORR      8
#define SCW_ERR_LOCK_LOSS   9

/* frame_number counts the frames that entered the window since
   scw_rx_new, from 0, and block is the slot of the block in its frame */
typedef struct {
    uint32_t  data[32];
    int       marked;
    long long delivery;
    long long frame_number;
    int       frame_idx;
    int       block;
    int       slot;
} scw_rx_block_t;

typedef struct {
    int lock;
    int slot;
    int run;
    int armed;
} scw_rx_status_t;

/* Frame as it entered the window. closing_cycle is the cycle of the input
   word that closes its aligned word 0, and blocks counts the blocks that it
   delivered so far. */
typedef struct {
    long long number;
    int       slot;
    int       valid;
    int       deliver;
    int       lock_start;
    int       chain_start;
    long long closing_cycle;
    int       blocks;
    int       rows;
    int       memory;
} scw_rx_frame_info_t;

scw_rx_t *scw_rx_new(int z, int n_proc);
void      scw_rx_free(scw_rx_t *rx);

/* Slot contents and valid bit as the receive path sees them from now on */
void      scw_rx_set_slot(scw_rx_t *rx, int slot, const scw_prof_t *p, int valid);

/* DEC values for every position whose input word is in_word or later.
   scw_rx_set_dec writes EARLY_STOP as 0. */
void      scw_rx_set_dec(scw_rx_t *rx, long long in_word, int iters, int offset);
void      scw_rx_write_dec(scw_rx_t *rx, long long in_word, int iters, int offset, int early_stop);

/* DEC values that a position with the given input word takes */
void      scw_rx_dec_at(const scw_rx_t *rx, long long in_word, int *iters, int *offset);
int       scw_rx_early_stop_at(const scw_rx_t *rx, long long in_word);

/* One input word of 4z LLRs (-32 to 31) with rx_valid. scw_rx_push_at
   names the cycle in which the word was on rx_llr, and scw_rx_push takes
   the cycle after the previous word. */
void      scw_rx_push(scw_rx_t *rx, const int *llr, int valid);
void      scw_rx_push_at(scw_rx_t *rx, long long cycle, const int *llr, int valid);

/* RX reset asserted: aligner to hunt, window flushed, vote cleared.
   scw_rx_reset_at names the first cycle of the reset, and scw_rx_reset
   takes the cycle after the last input word. */
void      scw_rx_reset(scw_rx_t *rx);
void      scw_rx_reset_at(scw_rx_t *rx, long long cycle);

/* Pops the next client block in order. Returns 0 when none is ready. A
   block is held until an input word of its delivery cycle or later has
   been pushed, so that a loss of lock or RX reset before then can still
   cut it off. */
int       scw_rx_pop(scw_rx_t *rx, scw_rx_block_t *block);

/* Releases every held block, for the end of a run */
void      scw_rx_drain(scw_rx_t *rx);

/* Counter word value (48-bit counters whole in their low word index) */
unsigned long long scw_rx_counter(const scw_rx_t *rx, int word);

/* Histogram bin, 0 to n_proc */
unsigned long long scw_rx_hist(const scw_rx_t *rx, int bin);

/* Over the row blocks that the histogram counted so far: those stopped at
   processor proc, and the totals of reads and of updates. The update total
   is UPDATES without its saturation. */
unsigned long long scw_rx_stop_count(const scw_rx_t *rx, int proc);
unsigned long long scw_rx_reads(const scw_rx_t *rx);
unsigned long long scw_rx_updates(const scw_rx_t *rx);

/* Counter snapshots. Every receive-side event is counted in the cycle that
   the counter timing of the Interface Specification gives it, from the
   cycles of the input words. Transfers at the client ports carry their own
   cycle and are told with scw_rx_count_at (RX_BLOCKS, RX_MARKED and
   TX_BLOCKS, which the model does not count by itself). A snapshot taken at
   the end of a cycle holds the events counted before that cycle and, since
   the last clearing snapshot, from that one's cycle on. Values are worked out when read,
   so a port transfer may be told after the snapshot that holds it.
   Snapshots are indexed from 0 in the order taken, and index -1 is the
   last one. Before the first snapshot every word reads 0. */
void      scw_rx_count_at(scw_rx_t *rx, int word, long long cycle, unsigned long long amount);
void      scw_rx_snapshot(scw_rx_t *rx, long long cycle, int clear);
int       scw_rx_snap_count(const scw_rx_t *rx);
unsigned long long scw_rx_snap_counter(const scw_rx_t *rx, int index, int word);
unsigned long long scw_rx_snap_hist(const scw_rx_t *rx, int index, int bin);

void      scw_rx_status(const scw_rx_t *rx, scw_rx_status_t *status);

/* ERR bits raised since the last call (RX_SLOT_INV, UNANNOUNCED, UNCORR,
   LOCK_LOSS at their register positions) */
unsigned  scw_rx_take_errors(scw_rx_t *rx);

/* ERR bits set at the end of cycles from to to, both included, with the
   timing of the Interface Specification (section 2.6). Events that a loss
   of lock or an RX reset cancels are left out. */
unsigned  scw_rx_errors_between(const scw_rx_t *rx, long long from, long long to);

/* Frames entered so far, and the record of frame number. Returns 0 when
   the frame is known. */
long long scw_rx_frames_entered(const scw_rx_t *rx);
int       scw_rx_frame_info(const scw_rx_t *rx, long long number, scw_rx_frame_info_t *info);

/* Arms made by the vote, in order. after is the closing word of the last
   input word that the arm depends on, so the design cannot hold the arm
   before that cycle. Returns 0 when index is known. */
int       scw_rx_arms_made(const scw_rx_t *rx);
int       scw_rx_arm_info(const scw_rx_t *rx, int index, int *slot, long long *after);

/* STATUS.RX_IN_USE in a read whose setup cycle is cycle, by the Interface
   Specification (section 2.5). A valid frame claims its slot as word 0
   enters the window, entry_delay cycles after its closing word, and holds
   it up to 30 cycles after the exit slot of its position 11. A vote arm
   holds its slot from its vote cycle up to the entry of its target frame's
   word 0, or up to its drop, its replacement by a later arm, or a flush.
   Bits that the specification leaves open are clear in defined: the
   release of frames after a loss of lock or an RX reset. A returned bit is
   exact where defined is set. */
unsigned  scw_rx_in_use(const scw_rx_t *rx, long long cycle, int entry_delay, unsigned *defined);

/* STATUS.RX_ARMED in a read whose setup cycle is cycle: high while a vote
   arm holds its slot, under the same rule */
int       scw_rx_armed(const scw_rx_t *rx, long long cycle, int entry_delay);

/* Vote cycle of arm index, and the cycle in which it reaches window entry.
   Returns 0 when index is known. */
int       scw_rx_arm_hold(const scw_rx_t *rx, int index, int *slot, long long *vote,
                          long long *arrival);

/* Last cycle of the exit slot of position pos of frame number */
long long scw_rx_exit_cycle(const scw_rx_t *rx, long long number, int pos, int entry_delay);

long long scw_rx_input_words(const scw_rx_t *rx);
long long scw_rx_last_cycle(const scw_rx_t *rx);

/* Aligner offset while locked or checking, -1 in hunt */
int       scw_rx_align_offset(const scw_rx_t *rx);

/* Decoded information bits of frames, for chain-boundary measurements:
   called with each frame as it is judged, bits are 12KZ bytes */
typedef void (*scw_rx_frame_hook_t)(void *user, long long frame_number, int slot,
                                    int last, const unsigned char *info_bits,
                                    const int *uncorrectable, int k);
void      scw_rx_set_frame_hook(scw_rx_t *rx, scw_rx_frame_hook_t hook, void *user);

#ifdef __cplusplus
}
#endif

#endif
