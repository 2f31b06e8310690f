/* ========================================================================== */
/* scw_frame.c                                                                */
/* Frame layout, scrambler and CRC helpers                                    */
/* ========================================================================== */

#include "scw_frame.h"

int scw_frame_slots(int k, int z)
{
    return (SCW_POS_PER_FRAME * k * z - SCW_OH_BITS) / SCW_BLOCK_BITS;
}

int scw_frame_last_slots(int k, int z, int memory)
{
    int first, at;
    int slots = 0;

    scw_frame_crc_place(k, z, memory, &first, &at);
    while (slots < scw_frame_slots(k, z) && SCW_OH_BITS + SCW_BLOCK_BITS * (slots + 1) <= at)
        slots++;
    return slots;
}

void scw_frame_crc_place(int k, int z, int memory, int *first, int *at)
{
    *first = (SCW_POS_PER_FRAME - 2 * memory) * k * z;
    *at = (SCW_POS_PER_FRAME - memory) * k * z - 32;
}

void scw_frame_prbs(unsigned char *bits, int count)
{
    uint32_t state = 0x7FFFFFFFu;

    for (int n = 0; n < count; n++) {
        unsigned bit = ((state >> 30) ^ (state >> 27)) & 1u;
        bits[n] = (unsigned char)bit;
        state = ((state << 1) | bit) & 0x7FFFFFFFu;
    }
}

uint32_t scw_frame_crc(const unsigned char *bits, int count)
{
    uint32_t crc = 0xFFFFFFFFu;

    for (int n = 0; n < count; n++) {
        unsigned feedback = (crc >> 31) ^ (bits[n] & 1u);
        crc = (crc << 1) ^ (feedback ? 0x04C11DB7u : 0u);
    }
    return crc;
}

void scw_frame_info_place(int n, int k, int z, int *pos, int *col, int *bit)
{
    *pos = n / (k * z);
    *col = (n / z) % k;
    *bit = n % z;
}
