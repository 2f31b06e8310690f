/* ========================================================================== */
/* scw_ref.h                                                                  */
/* Reference model core: profiles, check update, encoder                      */
/* ========================================================================== */

#ifndef SCW_REF_H
#define SCW_REF_H

#ifdef __cplusplus
extern "C" {
#endif

/* -------------------------------------------------------------------------- */
/* Geometry                                                                   */
/* -------------------------------------------------------------------------- */

#define SCW_COLS          24
#define SCW_MATS          4
#define SCW_ROWS_MAX      4
#define SCW_EDGES_MAX     80
#define SCW_GROUPS        6
#define SCW_LANES         16
#define SCW_IDX_NONE      127
#define SCW_MAG_MAX       15
#define SCW_POST_MAX      127
#define SCW_LLR_MAX       31

/* Legality causes of a profile load */
#define SCW_CAUSE_LEGAL   0
#define SCW_CAUSE_ROWS    1
#define SCW_CAUSE_DEGREE  2
#define SCW_CAUSE_EDGES   3
#define SCW_CAUSE_PARITY  4
#define SCW_CAUSE_SHIFT   5
#define SCW_CAUSE_MEMORY  6

/* Coupling memory */
#define SCW_MEMORY_MIN    2
#define SCW_MEMORY_MAX    3

/* -------------------------------------------------------------------------- */
/* Types                                                                      */
/* -------------------------------------------------------------------------- */

/* Indexed [matrix][row][column] */
typedef struct {
    int memory;
    int rows;
    int nz[4][4][24];
    int shift[4][4][24];
} scw_prof_t;

/* Compressed check state of one check index z of a row block */
typedef struct {
    int min1[4], min2[4], idx[4], parity[4];
    unsigned char sign[80];
} scw_cstate_t;

typedef struct {
    int valid, mat, row, shift, edge;
} scw_lane_t;

/* -------------------------------------------------------------------------- */
/* Functions                                                                  */
/* -------------------------------------------------------------------------- */

/* Returns the first failing legality cause (0 when legal), in the order
   ROWS, MEMORY, DEGREE, EDGES, PARITY, SHIFT. The lane tables [group][lane]
   are filled in whatever the cause, when lanes_out is not NULL. Entries of
   rows at or above p->rows are ignored once ROWS is 3 or 4. */
int scw_ref_load(const scw_prof_t *p, int z, scw_lane_t lanes_out[6][16]);

/* Number of nonzero entries of the first p->rows rows */
int scw_ref_edge_count(const scw_prof_t *p);

/* Edge index of entry (m, j, c), or -1 when the entry is zero */
int scw_ref_edge_index(const scw_prof_t *p, int m, int j, int c);

/* One processor on one row block. post is [4][24][z], the posteriors of
   positions r to r-3 as read. st_in and st_out are [z]. delta is
   [4][24][z] and holds the unsaturated write-back sums, 0 where none. *sat is
   1 when every check of the row block is satisfied by the posterior signs
   read over unmasked edges. It is computed whether or not the processor
   updates. When the processor does not update, st_out is the state it
   received (the zero state for proc_index 0) and delta is all 0. */
void scw_ref_update(const scw_prof_t *p, int z, int proc_index, int valid,
                    int skip, int iters, int offset, int mask_b1, int mask_b2,
                    int mask_b3, const int *post, const scw_cstate_t *st_in,
                    scw_cstate_t *st_out, int *delta, int *sat);

/* A processor that reads the row block. It updates unless stop_armed is set
   and the row block is satisfied, in which case delta is all 0 and st_out
   is the state it received. */
void scw_ref_update_stop(const scw_prof_t *p, int z, int proc_index, int stop_armed,
                         int offset, int mask_b1, int mask_b2, int mask_b3,
                         const int *post, const scw_cstate_t *st_in,
                         scw_cstate_t *st_out, int *delta, int *sat);

/* Message of state s to edge (m, j, c) at its own check, for offset f */
int scw_ref_msg(const scw_prof_t *p, const scw_cstate_t *s, int m, int j,
                int c, int f);

/* Zero state: every message is 0 */
void scw_ref_zero_state(scw_cstate_t *s);

/* Encodes one position. prev[m-1] holds the [24][z] coded bits of position
   t-m (NULL reads as zero). pos is [24][z]: the information columns are read
   and the parity columns are written. Bm is left out when m > chain_pos. */
void scw_ref_encode(const scw_prof_t *p, int z, int chain_pos,
                    const unsigned char *const prev[3], unsigned char *pos);

/* Number of failing checks of row block t on coded bits, with the same
   masking rule as the encoder */
int scw_ref_syndrome(const scw_prof_t *p, int z, int chain_pos,
                     const unsigned char *const prev[3], const unsigned char *pos);

/* Reference profile by index, shifts taken mod z: 0 rate 5/6 memory 2,
   1 rate 7/8 memory 2, 2 rate 5/6 memory 3, 3 rate 7/8 memory 3. Returns 0
   on success. */
int scw_ref_prof_reference(int index, int z, scw_prof_t *out);

/* Alignment word, bit i is line bit i of the frame */
unsigned long long scw_ref_align_word(void);

#ifdef __cplusplus
}
#endif

#endif
