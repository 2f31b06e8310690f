/* ========================================================================== */
/* scw_dpi.h                                                                  */
/* DPI-C entry points of the reference model                                  */
/* ========================================================================== */

#ifndef SCW_DPI_H
#define SCW_DPI_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Every model object is named by an int handle, and profiles by an id 0 to
   15 in a table of the DPI layer. Widths that depend on Z are passed as
   packed vectors, declared in SystemVerilog with the build's Z:

     import "DPI-C" function int  scw_dpi_tx_word(input int h, input longint cycle,
                                                  output bit [4*Z-1:0] data);
     import "DPI-C" function void scw_dpi_rx_push(input int h,
                                                  input bit [24*Z-1:0] llr,
                                                  input int valid);

   The SystemVerilog declaration of each function follows its C prototype
   with int for int, longint for long long, real for double, bit [1023:0]
   for a client block, bit [4*Z-1:0] for a line word and bit [24*Z-1:0]
   for a word of LLRs (LLR i in bits 6i+5 to 6i, as on rx_llr). Outputs
   of int are output int. */

/* -------------------------------------------------------------------------- */
/* Handles and profiles                                                       */
/* -------------------------------------------------------------------------- */

void      scw_dpi_free(int h);

/* Reference profile index 0 to 3 (rate 5/6 and 7/8 at memory 2, then at
   memory 3), shifts mod z */
int       scw_dpi_prof_reference(int id, int index, int z);

/* Cleared profile of memory 2 with no entries */
void      scw_dpi_prof_clear(int id, int rows);
void      scw_dpi_prof_set_memory(int id, int memory);
int       scw_dpi_prof_memory(int id);

/* Entry of matrix m (0 to 3), row j, column c */
void      scw_dpi_prof_set(int id, int m, int j, int c, int nz, int shift);
void      scw_dpi_prof_get(int id, int m, int j, int c, int *nz, int *shift);
int       scw_dpi_prof_rows(int id);

/* Legality cause (0 to 6) of profile id at circulant size z */
int       scw_dpi_prof_cause(int id, int z);

/* Lane table entry, group 0 to 5, lane 0 to 15 */
void      scw_dpi_prof_lane(int id, int z, int group, int lane, int *valid,
                            int *mat, int *row, int *shift, int *edge);

/* -------------------------------------------------------------------------- */
/* Transmit path                                                              */
/* -------------------------------------------------------------------------- */

int       scw_dpi_tx_new(int z);
void      scw_dpi_tx_set_slot(int h, int slot, int id, int valid);
void      scw_dpi_tx_start(int h, long long cycle, int slot);
void      scw_dpi_tx_reset(int h);
void      scw_dpi_tx_block(int h, long long cycle, const svBitVecVal *data);
int       scw_dpi_tx_arm(int h, long long cycle, int slot, int lead);

/* ARM register write checked in its setup cycle, see scw_tx_arm_write */
int       scw_dpi_tx_arm_write(int h, long long setup, int slot, int lead);

/* Returns the expected tx_valid and fills data */
int       scw_dpi_tx_word(int h, long long cycle, svBitVecVal *data);
void      scw_dpi_tx_status(int h, long long cycle, int *run, int *slot,
                            int *pending, int *countdown, int *chain_frames);
long long scw_dpi_tx_blocks(int h);

/* Client FIFO level at cycle, see scw_tx_fifo_level */
int       scw_dpi_tx_fifo_level(int h, long long cycle);

/* STATUS.TX_IN_USE at cycle, see scw_tx_in_use */
int       scw_dpi_tx_in_use(int h, long long cycle);

/* -------------------------------------------------------------------------- */
/* Channel                                                                    */
/* -------------------------------------------------------------------------- */

int       scw_dpi_chan_new(int z, double rate, double ebn0_db, long long seed);
void      scw_dpi_chan_set_ebn0(int h, double ebn0_db);

/* kind 1: zero LLRs, 2: heavy noise at ebn0_db, 3: input gap */
void      scw_dpi_chan_burst(int h, int kind, int words, double ebn0_db);
void      scw_dpi_chan_minus32(int h, int enable);

/* Returns rx_valid and fills llr from the line word */
int       scw_dpi_chan_word(int h, const svBitVecVal *line, svBitVecVal *llr);

/* -------------------------------------------------------------------------- */
/* Receive path                                                               */
/* -------------------------------------------------------------------------- */

int       scw_dpi_rx_new(int z, int n_proc);
void      scw_dpi_rx_set_slot(int h, int slot, int id, int valid);
void      scw_dpi_rx_set_dec(int h, long long in_word, int iters, int offset, int early_stop);
void      scw_dpi_rx_push(int h, const svBitVecVal *llr, int valid);
void      scw_dpi_rx_reset(int h);

/* The same with the cycle of the rx_llr word and the first cycle of the
   RX reset, which the counter timing needs */
void      scw_dpi_rx_push_at(int h, long long cycle, const svBitVecVal *llr, int valid);
void      scw_dpi_rx_reset_at(int h, long long cycle);

/* Returns 1 and fills the block when one is ready, 0 otherwise. The cut
   of a loss of lock or an RX reset is exact, so at_risk is always 0. */
int       scw_dpi_rx_pop(int h, svBitVecVal *data, int *marked, int *at_risk,
                         long long *frame_number, int *block);

/* Releases the blocks held up to their delivery cycle, at the end of a run */
void      scw_dpi_rx_drain(int h);

/* Counter word 0 to 14 as in the snapshot (0 and 2 give whole 48-bit
   values, 1 and 3 give the upper 16 bits), histogram bin 0 to N_PROC */
long long scw_dpi_rx_counter(int h, int word);
long long scw_dpi_rx_hist(int h, int bin);

/* Over the row blocks that the histogram counted so far: those stopped at
   processor proc, and the totals of reads and of updates (UPDATES before
   its saturation and clears) */
int       scw_dpi_rx_stop_count(int h, int proc);
long long scw_dpi_rx_reads(int h);
long long scw_dpi_rx_updates(int h);

/* Counter snapshots, see scw_rx_snapshot: a port transfer of word 11, 12 or
   13 in its cycle, a snapshot by the cycle at whose end it is taken, the
   number of snapshots taken, and the words and bins of snapshot index (-1
   for the last) */
void      scw_dpi_rx_count_at(int h, int word, long long cycle, long long amount);
void      scw_dpi_rx_snapshot(int h, long long cycle, int clear);
int       scw_dpi_rx_snap_count(int h);
long long scw_dpi_rx_snap_counter(int h, int index, int word);
long long scw_dpi_rx_snap_hist(int h, int index, int bin);

/* [0] lock, [1] slot, [2] run, [3] armed */
int       scw_dpi_rx_status(int h);

/* ERR bits raised since the last call */
int       scw_dpi_rx_errors(int h);

/* Timed ERR bits and the frame and arm records, see scw_rx.h */
int       scw_dpi_rx_errors_between(int h, long long from, long long to);
long long scw_dpi_rx_frames(int h);
int       scw_dpi_rx_frame(int h, long long number, int *slot, int *valid, int *deliver,
                           int *lock_start, long long *closing_cycle, int *blocks);
int       scw_dpi_rx_arms(int h);

/* STATUS.RX_IN_USE at a setup cycle, see scw_rx_in_use */
int       scw_dpi_rx_in_use(int h, long long cycle, int entry_delay, int *defined);
long long scw_dpi_rx_exit_cycle(int h, long long number, int pos, int entry_delay);
int       scw_dpi_rx_frame_rows(int h, long long number);
int       scw_dpi_rx_frame_memory(int h, long long number);

/* Cycle of the last input word given to the model */
long long scw_dpi_rx_last_cycle(int h);
int       scw_dpi_rx_arm(int h, int index, int *slot, long long *after);

/* Vote and window-entry cycles of arm index, see scw_rx_arm_hold */
int       scw_dpi_rx_arm_hold(int h, int index, int *slot, long long *vote, long long *arrival);

/* STATUS.RX_ARMED at a setup cycle, see scw_rx_armed. defined is 1 where
   the model gives the bit. */
int       scw_dpi_rx_armed(int h, long long cycle, int entry_delay, int *defined);
long long scw_dpi_rx_words(int h);

/* Whether the model's deframer trusted the overhead of frame number: 1
   trusted, 0 untrusted, -1 when the frame delivers nothing (a priming frame
   or one entered invalid) or the model has not judged it to its last
   position (not yet entered, or cut by a loss of lock or an RX reset). A
   frame that reads 0 delivers under an untrusted overhead. */
int       scw_dpi_rx_frame_trusted(int h, long long number);

#ifdef __cplusplus
}
#endif

#endif
