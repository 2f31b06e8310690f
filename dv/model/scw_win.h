/* ========================================================================== */
/* scw_win.h                                                                  */
/* Slot-level window decoder, fixed and floating point                        */
/* ========================================================================== */

#ifndef SCW_WIN_H
#define SCW_WIN_H

#include "scw_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Row-block descriptor, made as its own position enters */
typedef struct {
    int valid;
    int slot;
    int skip;
    int mask_b1;
    int mask_b2;
    int mask_b3;
    int iters;
    int offset;
    int early_stop;
} scw_desc_t;

/* Position tag, made at entry */
typedef struct {
    int       valid;
    int       slot;
    int       deliver;
    int       term;
    int       last_frame;
    int       chain_start;
    int       memory;
    int       frame_idx;
    int       pos;
    long long frame_number;
    long long ref_cycle;
} scw_tag_t;

/* Position leaving the window, with the record of its own row block.
   stop_proc is the processor that stopped the row block, or -1. */
typedef struct {
    long long      number;
    scw_tag_t      tag;
    scw_desc_t     desc;
    int            hist_bin;
    int            stop_proc;
    int            reads;
    int            updates;
    unsigned char *hard;
    unsigned char *zero;
    unsigned char *channel_sign;
} scw_exit_t;

typedef struct scw_win scw_win_t;

scw_win_t *scw_win_new(int z, int n_proc, int floating);
void       scw_win_free(scw_win_t *win);
void       scw_win_set_prof(scw_win_t *win, int slot, const scw_prof_t *p);

/* Clears every tag, descriptor and pending write-back */
void       scw_win_clear(scw_win_t *win);

/* One slot. Position number of the slot is counted by the window. The entry
   values are [24][z] and come as ints (fixed) or doubles (floating). Known
   zero information bits must already be set by the caller. channel is the
   [24][z] channel LLR sign source (may equal the entry). Returns 1 when a
   position leaves, filling out. */
int        scw_win_step(scw_win_t *win, const scw_tag_t *tag, const scw_desc_t *desc,
                        const int *entry, const double *entry_float,
                        const int *channel, scw_exit_t *out);

long long  scw_win_slot(const scw_win_t *win);

/* Consecutive satisfied finds that stop a row block, the stopping
   processor's own find included (2 and up, 2 by default) */
void       scw_win_set_stop_run(scw_win_t *win, int run);

#ifdef __cplusplus
}
#endif

#endif
