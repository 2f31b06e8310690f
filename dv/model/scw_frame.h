/* ========================================================================== */
/* scw_frame.h                                                                */
/* Frame layout, scrambler and CRC helpers                                    */
/* ========================================================================== */

#ifndef SCW_FRAME_H
#define SCW_FRAME_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SCW_POS_PER_FRAME  12
#define SCW_WORDS_PER_POS  6
#define SCW_WORDS_PER_FRAME 72
#define SCW_OH_BITS        512
#define SCW_BLOCK_BITS     1024
#define SCW_BLOCK_WORDS    32
#define SCW_AW_BITS        64
#define SCW_MAX_SLOTS      38

#define SCW_OH_SLOT        64
#define SCW_OH_ANN_VALID   65
#define SCW_OH_ANN_SLOT    66
#define SCW_OH_COUNT       67
#define SCW_OH_LAST        71
#define SCW_OH_MAP         72

/* Block slots of a frame with k information columns */
int scw_frame_slots(int k, int z);

/* Block slots usable in the last frame of a chain of the given memory */
int scw_frame_last_slots(int k, int z, int memory);

/* Last-frame CRC of a chain of the given memory: it covers information bits
   first to at-1 of the frame and sits in bits at to at+31 */
void scw_frame_crc_place(int k, int z, int memory, int *first, int *at);

/* PRBS31 bits p(0) to p(count-1) of a frame, one per byte */
void scw_frame_prbs(unsigned char *bits, int count);

/* CRC-32 of count bits, one per byte, as the last-frame rule defines it */
uint32_t scw_frame_crc(const unsigned char *bits, int count);

/* Information bit n of a frame as (position, column, bit) */
void scw_frame_info_place(int n, int k, int z, int *pos, int *col, int *bit);

#ifdef __cplusplus
}
#endif

#endif
