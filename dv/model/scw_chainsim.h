/* ========================================================================== */
/* scw_chainsim.h                                                             */
/* Coded chains through the channel and both decoders                         */
/* ========================================================================== */

#ifndef SCW_CHAINSIM_H
#define SCW_CHAINSIM_H

#include <stdint.h>

#include "scw_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SCW_CHAINSIM_MAX_LEN 4096

/* Information bit errors per position in chain, over every chain of a run.
   A chain ends with as many termination positions as the profile's memory,
   which carry no information and count no bits. */
typedef struct {
    long long bits;
    long long errors;
    long long failed_positions;
    long long row_blocks;
    long long reads;
    long long updates;
    long long bits_at[SCW_CHAINSIM_MAX_LEN];
    long long errors_at[SCW_CHAINSIM_MAX_LEN];
} scw_chainsim_result_t;

typedef struct {
    const scw_prof_t *prof;
    int               z;
    int               n_proc;
    int               iters;
    int               offset;
    double            ebn0_db;
    uint64_t          seed;
    int               chain_len;
    int               chains;
    int               early_stop;
    int               early_stop_float;
    int               stop_run;
} scw_chainsim_cfg_t;

/* Runs the fixed-point decoder (fixed may be NULL) and the floating-point
   decoder (floating may be NULL) on the same noise. The Eb/N0 uses the
   code rate K/24. early_stop and early_stop_float turn early stopping on in
   either decoder, and stop_run is the window's stop run (0 keeps the
   default). */
void scw_chainsim_run(const scw_chainsim_cfg_t *cfg, scw_chainsim_result_t *fixed,
                      scw_chainsim_result_t *floating);

#ifdef __cplusplus
}
#endif

#endif
