/* ========================================================================== */
/* tb_regs.c                                                                  */
/* Register testbench glue to the reference model                            */
/* ========================================================================== */

#include <string.h>

#include "svdpi.h"
#include "scw_ref.h"
#include "scw_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

static scw_prof_t prof;
static scw_lane_t lanes[SCW_GROUPS][SCW_LANES];

/* -------------------------------------------------------------------------- */
/* Profile buffer                                                             */
/* -------------------------------------------------------------------------- */

void tb_prof_clear(void)
{
    memset(&prof, 0, sizeof(prof));
}

int tb_prof_reference(int rate, int z)
{
    return scw_ref_prof_reference(rate, z, &prof);
}

void tb_prof_set_rows(int rows)
{
    prof.rows = rows;
}

void tb_prof_set(int m, int j, int c, int nz, int shift)
{
    prof.nz[m][j][c] = nz;
    prof.shift[m][j][c] = shift;
}

int tb_prof_rows(void)
{
    return prof.rows;
}

int tb_prof_nz(int m, int j, int c)
{
    return prof.nz[m][j][c];
}

int tb_prof_shift(int m, int j, int c)
{
    return prof.shift[m][j][c];
}

/* -------------------------------------------------------------------------- */
/* Load check                                                                 */
/* -------------------------------------------------------------------------- */

int tb_prof_load(int z)
{
    return scw_ref_load(&prof, z, lanes);
}

int tb_lane(int group, int lane, int field)
{
    const scw_lane_t *l = &lanes[group][lane];

    switch (field) {
    case 0: return l->valid;
    case 1: return l->mat;
    case 2: return l->row;
    default: return l->shift;
    }
}

/* -------------------------------------------------------------------------- */
/* Register header values                                                     */
/* -------------------------------------------------------------------------- */

static const unsigned header_values[] = {
    SCW_REG_ID, SCW_REG_BUILD, SCW_REG_CTRL, SCW_REG_DEC, SCW_REG_STATUS,
    SCW_REG_ERR, SCW_REG_IRQ_EN, SCW_REG_PROF_CMD, SCW_REG_PROF_STATUS,
    SCW_REG_ARM, SCW_REG_SNAP, SCW_REG_CNT(0), SCW_REG_CNT(SCW_CNT_TX_BLOCKS),
    SCW_REG_HIST(0), SCW_SLOT_ROWS(0), SCW_SLOT_ROWS(1), SCW_ID_VALUE,
    SCW_ERR_SLOT_IN_USE | SCW_ERR_PROF_ILLEGAL | SCW_ERR_ARM_REFUSED |
        SCW_ERR_ITER_RANGE | SCW_ERR_RX_SLOT_INV | SCW_ERR_UNANNOUNCED |
        SCW_ERR_TX_SLOT_INV | SCW_ERR_ADDR | SCW_ERR_UNCORR | SCW_ERR_LOCK_LOSS,
    SCW_FIELD_PUT(DEC_ITERS, 5) | SCW_FIELD_PUT(DEC_OFFSET, 3),
    SCW_FIELD_PUT(ARM_SLOT, 1) | SCW_FIELD_PUT(ARM_LEAD, 9),
    SCW_PROF_CMD_LOAD_MASK | SCW_FIELD_PUT(PROF_CMD_SLOT, 1),
    SCW_ENTRY_WORD(1, 0x1A5), SCW_SNAP_TAKE | SCW_SNAP_CLEAR,
    SCW_CTRL_TX_EN_MASK | SCW_CTRL_RX_EN_MASK | SCW_CTRL_TX_SLOT_MASK |
        SCW_CTRL_TX_SRST_MASK | SCW_CTRL_RX_SRST_MASK,
    SCW_STATUS_TX_RUN_MASK | SCW_STATUS_TX_SLOT_MASK | SCW_STATUS_TX_PENDING_MASK |
        SCW_STATUS_RX_LOCK_MASK | SCW_STATUS_RX_SLOT_MASK | SCW_STATUS_RX_RUN_MASK |
        SCW_STATUS_RX_ARMED_MASK | SCW_STATUS_SLOT_VALID_MASK |
        SCW_STATUS_TX_IN_USE_MASK | SCW_STATUS_RX_IN_USE_MASK |
        SCW_STATUS_COUNTDOWN_MASK | SCW_STATUS_CHAIN_FRAMES_MASK,
    SCW_PROF_STATUS_VALID_MASK | SCW_PROF_STATUS_BUSY_MASK |
        SCW_PROF_STATUS_CAUSE0_MASK | SCW_PROF_STATUS_CAUSE1_MASK,
    SCW_PROF_STATUS_CAUSE(0x5300u, 1), SCW_CAUSE_SHIFT
};

int tb_header_count(void)
{
    return (int)(sizeof(header_values) / sizeof(header_values[0]));
}

int tb_header_value(int index)
{
    return (int)header_values[index];
}

int tb_header_entry(int slot, int m, int j, int c)
{
    return (int)SCW_SLOT_ENTRY(slot, m, j, c);
}

#ifdef __cplusplus
}
#endif
