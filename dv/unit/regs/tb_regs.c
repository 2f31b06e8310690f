/* ========================================================================== */
/* tb_regs.c                                                                  */
/* Register testbench glue to the reference model                            */
/* ========================================================================== */

#include <string.h>

#include "svdpi.h"
#include "scw_ref.h"
#include "scw_regs.h"
#include "scw_profiles.h"

#ifdef __cplusplus
extern "C" {
#endif

#define BENCH_MATS     4
#define BENCH_ROWS     4
#define BENCH_COLS     24
#define BENCH_GROUPS   6
#define BENCH_LANES    16
#define BENCH_COL_MAX  4

/* The bench keeps its own profile with B3 and the memory field. A model
 * whose profile type holds fewer matrices and no memory field sees it only
 * when it is a memory-2 profile without B3 entries in use. */
#if SCW_MATS >= BENCH_MATS
#define MODEL_HAS_MEMORY 1
#else
#define MODEL_HAS_MEMORY 0
#endif
static struct {
    int memory;
    int rows;
    int nz[BENCH_MATS][BENCH_ROWS][BENCH_COLS];
    int shift[BENCH_MATS][BENCH_ROWS][BENCH_COLS];
} bench;

static scw_lane_t bench_lanes[BENCH_GROUPS][BENCH_LANES];
static scw_prof_t prof;
static scw_lane_t lanes[SCW_GROUPS][SCW_LANES];
static int model_cause;
static int model_lanes_agree;

/* -------------------------------------------------------------------------- */
/* Profile buffer                                                             */
/* -------------------------------------------------------------------------- */

void tb_prof_clear(void)
{
    memset(&bench, 0, sizeof(bench));
    bench.memory = (int)SCW_MEMORY_RESET;
}

/* Index 0 and 1 come from the model, 2 and 3 from the profile header. */
int tb_prof_reference(int index, int z)
{
    const scw_profile_t *src;
    int m, j, c;

    tb_prof_clear();
    if (index == 0 || index == 1) {
        if (scw_ref_prof_reference(index, z, &prof))
            return -1;
        bench.rows = prof.rows;
        for (m = 0; m < SCW_MATS && m < BENCH_MATS; m++)
            for (j = 0; j < BENCH_ROWS; j++)
                for (c = 0; c < BENCH_COLS; c++) {
                    bench.nz[m][j][c] = prof.nz[m][j][c];
                    bench.shift[m][j][c] = prof.shift[m][j][c];
                }
        return 0;
    }
    if (index == 2)
        src = &scw_profile_m3_rate_5_6;
    else if (index == 3)
        src = &scw_profile_m3_rate_7_8;
    else
        return -1;
    if (z <= 0)
        return -1;
    bench.memory = src->memory;
    bench.rows = src->rows;
    for (m = 0; m < BENCH_MATS; m++)
        for (j = 0; j < BENCH_ROWS; j++)
            for (c = 0; c < BENCH_COLS; c++) {
                bench.nz[m][j][c] = src->mask[m][j][c] != 0;
                bench.shift[m][j][c] = src->shift[m][j][c] % z;
            }
    return 0;
}

void tb_prof_set_rows(int rows)
{
    bench.rows = rows;
}

void tb_prof_set_memory(int memory)
{
    bench.memory = memory;
}

void tb_prof_set(int m, int j, int c, int nz, int shift)
{
    bench.nz[m][j][c] = nz;
    bench.shift[m][j][c] = shift;
}

int tb_prof_rows(void)
{
    return bench.rows;
}

int tb_prof_memory(void)
{
    return bench.memory;
}

int tb_prof_nz(int m, int j, int c)
{
    return bench.nz[m][j][c];
}

int tb_prof_shift(int m, int j, int c)
{
    return bench.shift[m][j][c];
}

/* -------------------------------------------------------------------------- */
/* Load rules over B0 to B3                                                   */
/* -------------------------------------------------------------------------- */

static int rows_in_use(void)
{
    if (bench.rows < 0)
        return 0;
    return bench.rows > BENCH_ROWS ? BENCH_ROWS : bench.rows;
}

static int entry_in_use(int m, int j, int c)
{
    return j < rows_in_use() && bench.nz[m][j][c] != 0;
}

static int top_matrix_in_use(void)
{
    int j, c;
    for (j = 0; j < BENCH_ROWS; j++)
        for (c = 0; c < BENCH_COLS; c++)
            if (entry_in_use(BENCH_MATS - 1, j, c))
                return 1;
    return 0;
}

static void bench_lane_table(void)
{
    int m, j, c;

    memset(bench_lanes, 0, sizeof(bench_lanes));
    for (c = 0; c < BENCH_COLS; c++) {
        int nth = 0;
        for (m = 0; m < BENCH_MATS; m++)
            for (j = 0; j < BENCH_ROWS; j++) {
                scw_lane_t *lane;
                if (!entry_in_use(m, j, c))
                    continue;
                if (nth < BENCH_COL_MAX) {
                    lane = &bench_lanes[c / 4][4 * (c % 4) + nth];
                    lane->valid = 1;
                    lane->mat = m;
                    lane->row = j;
                    lane->shift = bench.shift[m][j][c];
                }
                nth++;
            }
    }
}

static int bench_cause(int z)
{
    int rows = rows_in_use();
    int information = BENCH_COLS - rows;
    int edges = 0;
    int m, j, c;

    if (bench.rows != 3 && bench.rows != 4)
        return (int)SCW_CAUSE_ROWS;
    if (bench.memory != (int)SCW_MEMORY_MIN && bench.memory != (int)SCW_MEMORY_MAX)
        return (int)SCW_CAUSE_MEMORY;
    if (bench.memory == (int)SCW_MEMORY_MIN && top_matrix_in_use())
        return (int)SCW_CAUSE_MEMORY;

    for (c = 0; c < BENCH_COLS; c++) {
        int degree = 0;
        for (m = 0; m < BENCH_MATS; m++)
            for (j = 0; j < rows; j++)
                degree += entry_in_use(m, j, c);
        if (degree < 3 || degree > 4)
            return (int)SCW_CAUSE_DEGREE;
        edges += degree;
    }
    if (edges > 80)
        return (int)SCW_CAUSE_EDGES;

    for (c = information; c < BENCH_COLS; c++)
        for (j = 0; j < rows; j++) {
            int wanted = j == c - information || j == c - information + 1;
            if (entry_in_use(0, j, c) != wanted)
                return (int)SCW_CAUSE_PARITY;
        }

    for (m = 0; m < BENCH_MATS; m++)
        for (j = 0; j < rows; j++)
            for (c = 0; c < BENCH_COLS; c++)
                if (entry_in_use(m, j, c) && bench.shift[m][j][c] >= z)
                    return (int)SCW_CAUSE_SHIFT;
    return (int)SCW_CAUSE_LEGAL;
}

/* Returns the bench's cause. The profile also goes through the model where
 * the model can hold it, and the model's cause and lanes are kept for the
 * SV side to compare. */
int tb_prof_load(int z)
{
    int cause = bench_cause(z);
    int m, j, c, g, l;

    bench_lane_table();
    model_cause = -1;
    model_lanes_agree = 1;
    if (!MODEL_HAS_MEMORY &&
        (bench.memory != (int)SCW_MEMORY_MIN || top_matrix_in_use()))
        return cause;

    memset(&prof, 0, sizeof(prof));
#if MODEL_HAS_MEMORY
    prof.memory = bench.memory;
#endif
    prof.rows = bench.rows;
    for (m = 0; m < SCW_MATS && m < BENCH_MATS; m++)
        for (j = 0; j < BENCH_ROWS; j++)
            for (c = 0; c < BENCH_COLS; c++) {
                prof.nz[m][j][c] = bench.nz[m][j][c];
                prof.shift[m][j][c] = bench.shift[m][j][c];
            }
    model_cause = scw_ref_load(&prof, z, lanes);
    for (g = 0; g < BENCH_GROUPS; g++)
        for (l = 0; l < BENCH_LANES; l++) {
            const scw_lane_t *a = &bench_lanes[g][l];
            const scw_lane_t *b = &lanes[g][l];
            if (a->valid != b->valid)
                model_lanes_agree = 0;
            else if (a->valid && (a->mat != b->mat || a->row != b->row ||
                                  a->shift != b->shift))
                model_lanes_agree = 0;
        }
    return cause;
}

int tb_prof_model_cause(void)
{
    return model_cause;
}

int tb_prof_model_lanes_agree(void)
{
    return model_lanes_agree;
}

int tb_lane(int group, int lane, int field)
{
    const scw_lane_t *l = &bench_lanes[group][lane];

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
    SCW_REG_CNT(SCW_CNT_UPDATES), SCW_CNT_WORDS, SCW_DEC_EARLY_STOP_MASK,
    SCW_CTRL_GATE_OPEN_MASK,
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
    SCW_PROF_STATUS_CAUSE(0x5300u, 1), SCW_CAUSE_SHIFT,
    SCW_CAUSE_MEMORY, SCW_SLOT_MEMORY(0), SCW_SLOT_MEMORY(1), SCW_SLOT_MEMORY_MASK,
    SCW_MEMORY_MIN, SCW_MEMORY_MAX, SCW_MEMORY_RESET, SCW_SLOT_MATRICES,
    SCW_ARM_LEAD_MIN, SCW_ARM_LEAD_MAX, SCW_ARM_CHAIN_MIN_M2, SCW_ARM_CHAIN_MIN_M3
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
