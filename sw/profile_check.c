/* ========================================================================== */
/* profile_check.c                                                            */
/* Legality, girth and AW checks of the reference profiles                    */
/* ========================================================================== */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scw_profiles.h"

#define AW_BITS          64
#define AW_HIT_DISTANCE  8
#define GIRTH_DEPTH      5
#define WINDOW           6
#define CHAIN_POSITIONS  8
#define NO_CYCLE         (2 * GIRTH_DEPTH + 2)

/* -------------------------------------------------------------------------- */
/* Lifted Tanner graph                                                        */
/* -------------------------------------------------------------------------- */

typedef struct {
    int  checks;
    int  nodes;
    int *start;
    int *adjacent;
} graph_t;

typedef struct {
    int  rows;
    int  z;
    int  block_low;
    int  block_high;
    int  position_low;
    int  position_high;
    int  chain;
} layout_t;

static int check_index(const layout_t *l, int t, int j, int z)
{
    return ((t - l->block_low) * l->rows + j) * l->z + z;
}

static int bit_index(const layout_t *l, int checks, int u, int c, int b)
{
    return checks + ((u - l->position_low) * SCW_COLUMNS + c) * l->z + b;
}

static int edge_present(const scw_profile_t *p, const layout_t *l, int m,
                        int j, int c, int t)
{
    int u = t - m;

    if (m > p->memory || !p->mask[m][j][c])
        return 0;
    if (u < l->position_low || u > l->position_high)
        return 0;
    if (l->chain && u < 0)
        return 0;
    return 1;
}

static void build_graph(const scw_profile_t *p, const layout_t *l, graph_t *g)
{
    int blocks = l->block_high - l->block_low + 1;
    int positions = l->position_high - l->position_low + 1;
    int bits = positions * SCW_COLUMNS * l->z;
    int *degree;
    int *fill;
    int total = 0;
    int pass;

    g->checks = blocks * l->rows * l->z;
    g->nodes = g->checks + bits;
    degree = calloc((size_t)g->nodes, sizeof(int));
    fill = calloc((size_t)g->nodes, sizeof(int));
    g->start = calloc((size_t)g->nodes + 1, sizeof(int));
    if (!degree || !fill || !g->start) {
        fprintf(stderr, "profile_check: out of memory\n");
        exit(2);
    }

    /* Count, then place */
    for (pass = 0; pass < 2; pass++) {
        int t;
        for (t = l->block_low; t <= l->block_high; t++) {
            int m, j, c, z;
            for (m = 0; m < SCW_MATRICES; m++)
                for (j = 0; j < l->rows; j++)
                    for (c = 0; c < SCW_COLUMNS; c++) {
                        if (!edge_present(p, l, m, j, c, t))
                            continue;
                        for (z = 0; z < l->z; z++) {
                            int shift = p->shift[m][j][c] % l->z;
                            int check = check_index(l, t, j, z);
                            int bit = bit_index(l, g->checks, t - m, c,
                                                (z + shift) % l->z);
                            if (pass == 0) {
                                degree[check]++;
                                degree[bit]++;
                            } else {
                                g->adjacent[g->start[check] + fill[check]++] = bit;
                                g->adjacent[g->start[bit] + fill[bit]++] = check;
                            }
                        }
                    }
        }
        if (pass == 0) {
            int n;
            for (n = 0; n < g->nodes; n++) {
                g->start[n] = total;
                total += degree[n];
            }
            g->start[g->nodes] = total;
            g->adjacent = malloc((size_t)(total ? total : 1) * sizeof(int));
            if (!g->adjacent) {
                fprintf(stderr, "profile_check: out of memory\n");
                exit(2);
            }
        }
    }
    free(degree);
    free(fill);
}

static void free_graph(graph_t *g)
{
    free(g->start);
    free(g->adjacent);
}

/* -------------------------------------------------------------------------- */
/* Girth by breadth-first search                                              */
/* -------------------------------------------------------------------------- */

/* Returns the shortest cycle through any of the given source checks, or
 * NO_CYCLE when none is shorter than 2 * GIRTH_DEPTH + 2. */
static int girth_from(const graph_t *g, int first, int count)
{
    int *stamp = malloc((size_t)g->nodes * sizeof(int));
    int *depth = malloc((size_t)g->nodes * sizeof(int));
    int *parent = malloc((size_t)g->nodes * sizeof(int));
    int *queue = malloc((size_t)g->nodes * sizeof(int));
    int best = NO_CYCLE;
    int s;

    if (!stamp || !depth || !parent || !queue) {
        fprintf(stderr, "profile_check: out of memory\n");
        exit(2);
    }
    for (s = 0; s < g->nodes; s++)
        stamp[s] = -1;

    for (s = first; s < first + count; s++) {
        int head = 0;
        int tail = 0;

        stamp[s] = s;
        depth[s] = 0;
        parent[s] = -1;
        queue[tail++] = s;
        while (head < tail) {
            int v = queue[head++];
            int e;
            if (depth[v] >= GIRTH_DEPTH || 2 * depth[v] >= best)
                break;
            for (e = g->start[v]; e < g->start[v + 1]; e++) {
                int w = g->adjacent[e];
                if (stamp[w] != s) {
                    stamp[w] = s;
                    depth[w] = depth[v] + 1;
                    parent[w] = v;
                    queue[tail++] = w;
                } else if (w != parent[v]) {
                    int length = depth[v] + depth[w] + 1;
                    if (length < best)
                        best = length;
                }
            }
        }
    }
    free(stamp);
    free(depth);
    free(parent);
    free(queue);
    return best;
}

/* -------------------------------------------------------------------------- */
/* Four-cycle count                                                           */
/* -------------------------------------------------------------------------- */

/* Counts lifted 4-cycles whose lower check lies in the source range, each
 * once, by counting bits shared between every pair of checks. */
static long four_cycles_from(const graph_t *g, int first, int count)
{
    int *shared = calloc((size_t)g->checks, sizeof(int));
    int *touched = malloc((size_t)g->checks * sizeof(int));
    long cycles = 0;
    int a;

    if (!shared || !touched) {
        fprintf(stderr, "profile_check: out of memory\n");
        exit(2);
    }
    for (a = first; a < first + count; a++) {
        int used = 0;
        int e, f, n;
        for (e = g->start[a]; e < g->start[a + 1]; e++) {
            int bit = g->adjacent[e];
            for (f = g->start[bit]; f < g->start[bit + 1]; f++) {
                int b = g->adjacent[f];
                if (b <= a)
                    continue;
                if (shared[b]++ == 0)
                    touched[used++] = b;
            }
        }
        for (n = 0; n < used; n++) {
            long k = shared[touched[n]];
            cycles += k * (k - 1) / 2;
            shared[touched[n]] = 0;
        }
    }
    free(shared);
    free(touched);
    return cycles;
}

/* -------------------------------------------------------------------------- */
/* Legality                                                                   */
/* -------------------------------------------------------------------------- */

static int check_legal(const char *name, const scw_profile_t *p)
{
    int errors = 0;
    int rows = p->rows;
    int information = SCW_COLUMNS - rows;
    int edges = 0;
    int m, j, c;

    if (rows != 3 && rows != 4) {
        printf("%s: FAIL rows = %d\n", name, rows);
        return 1;
    }
    if (p->memory != 2 && p->memory != 3) {
        printf("%s: FAIL memory = %d\n", name, p->memory);
        return 1;
    }

    /* Flags, shifts and unused rows */
    for (m = 0; m < SCW_MATRICES; m++)
        for (j = 0; j < SCW_MAX_ROWS; j++)
            for (c = 0; c < SCW_COLUMNS; c++) {
                int flag = p->mask[m][j][c];
                int shift = p->shift[m][j][c];
                if (flag > 1 || (j >= rows && flag) || (m > p->memory && flag)) {
                    printf("%s: FAIL flag B%d(%d,%d) = %d\n", name, m, j, c, flag);
                    errors++;
                }
                if (shift >= SCW_Z || (!flag && shift)) {
                    printf("%s: FAIL shift B%d(%d,%d) = %d\n", name, m, j, c, shift);
                    errors++;
                }
                edges += flag != 0;
            }

    /* Column degrees */
    for (c = 0; c < SCW_COLUMNS; c++) {
        int degree = 0;
        for (m = 0; m < SCW_MATRICES; m++)
            for (j = 0; j < rows; j++)
                degree += p->mask[m][j][c] != 0;
        if (degree < 3 || degree > 4) {
            printf("%s: FAIL column %d has degree %d\n", name, c, degree);
            errors++;
        }
    }

    if (edges > SCW_MAX_EDGES) {
        printf("%s: FAIL %d edges\n", name, edges);
        errors++;
    }

    /* Bidiagonal parity part of B0 */
    for (c = information; c < SCW_COLUMNS; c++)
        for (j = 0; j < rows; j++) {
            int expected = j == c - information || j == c - information + 1;
            if ((p->mask[0][j][c] != 0) != expected) {
                printf("%s: FAIL B0(%d,%d) breaks the bidiagonal\n", name, j, c);
                errors++;
            }
        }

    /* Every matrix up to the memory carries edges */
    for (m = 0; m <= p->memory; m++) {
        int used = 0;
        for (j = 0; j < rows; j++)
            for (c = 0; c < SCW_COLUMNS; c++)
                used += p->mask[m][j][c] != 0;
        if (!used) {
            printf("%s: FAIL B%d is empty under memory %d\n", name, m, p->memory);
            errors++;
        }
    }

    printf("%s: memory %d, %d rows, %d edges, legality %s\n", name, p->memory,
           rows, edges, errors ? "FAIL" : "pass");
    return errors;
}

/* -------------------------------------------------------------------------- */
/* Girth at both circulant sizes                                              */
/* -------------------------------------------------------------------------- */

static void print_girth(const char *label, int girth)
{
    if (girth >= NO_CYCLE)
        printf("%s girth > %d", label, 2 * GIRTH_DEPTH);
    else
        printf("%s girth %d", label, girth);
}

static int check_girth(const char *name, const scw_profile_t *p, int z,
                       int required)
{
    layout_t coupled;
    layout_t chain;
    graph_t graph;
    int girth_coupled;
    int girth_chain;
    long cycles;

    coupled.rows = p->rows;
    coupled.z = z;
    coupled.block_low = -WINDOW;
    coupled.block_high = WINDOW;
    coupled.position_low = -WINDOW - p->memory;
    coupled.position_high = WINDOW;
    coupled.chain = 0;

    /* Unbounded chain, sources in row block 0 */
    build_graph(p, &coupled, &graph);
    {
        int first = check_index(&coupled, 0, 0, 0);
        int count = p->rows * z;
        girth_coupled = girth_from(&graph, first, count);
        cycles = four_cycles_from(&graph, first, count);
    }
    free_graph(&graph);

    /* Chain start with masked edges, every check a source */
    chain = coupled;
    chain.block_low = 0;
    chain.block_high = CHAIN_POSITIONS - 1;
    chain.position_low = 0;
    chain.position_high = CHAIN_POSITIONS - 1;
    chain.chain = 1;
    build_graph(p, &chain, &graph);
    girth_chain = girth_from(&graph, 0, graph.checks);
    free_graph(&graph);

    printf("%s: Z = %3d, ", name, z);
    print_girth("coupled", girth_coupled);
    printf(", 4-cycles per row block %ld, ", cycles);
    print_girth("chain start", girth_chain);
    printf("\n");

    if (girth_coupled < required || girth_chain < required) {
        printf("%s: FAIL girth below %d at Z = %d\n", name, required, z);
        return 1;
    }
    if ((cycles == 0) != (girth_coupled > 4)) {
        printf("%s: FAIL 4-cycle count disagrees with girth at Z = %d\n", name, z);
        return 1;
    }
    return 0;
}

/* -------------------------------------------------------------------------- */
/* Alignment word                                                             */
/* -------------------------------------------------------------------------- */

static int ones(uint64_t word)
{
    int count = 0;
    while (word) {
        word &= word - 1;
        count++;
    }
    return count;
}

static int is_hit(uint64_t window)
{
    int distance = ones(window ^ (uint64_t)SCW_AW);
    return distance <= AW_HIT_DISTANCE || distance >= AW_BITS - AW_HIT_DISTANCE;
}

static int check_aw(void)
{
    uint64_t aw = (uint64_t)SCW_AW;
    int errors = 0;
    int guard = 0;
    int d;

    if (ones(aw) != AW_BITS / 2) {
        printf("AW: FAIL %d ones\n", ones(aw));
        errors++;
    }
    if (!is_hit(aw) || !is_hit(~aw)) {
        printf("AW: FAIL does not hit itself or its complement\n");
        errors++;
    }

    /* Runs of equal signs */
    if (is_hit(0) || is_hit(~(uint64_t)0)) {
        printf("AW: FAIL a constant window hits\n");
        errors++;
    }
    for (d = 1; d < AW_BITS; d++) {
        uint64_t fill = (((uint64_t)1) << d) - 1;
        uint64_t later = aw >> d;
        uint64_t earlier = aw << d;
        if (is_hit(later) || is_hit(later | (fill << (AW_BITS - d))) ||
            is_hit(earlier) || is_hit(earlier | fill)) {
            printf("AW: FAIL a run of equal signs hits at shift %d\n", d);
            errors++;
        }
    }

    /* Largest shift guarded whatever the neighbouring bits */
    for (d = 1; d < AW_BITS; d++) {
        uint64_t overlap = (((uint64_t)1) << (AW_BITS - d)) - 1;
        int differ = ones((aw ^ (aw >> d)) & overlap);
        int agree = AW_BITS - d - differ;
        if (differ <= AW_HIT_DISTANCE || agree <= AW_HIT_DISTANCE)
            break;
        guard = d;
    }

    printf("AW: 0x%016llX, %d ones, shifts 1 to %d never hit, %s\n",
           (unsigned long long)aw, ones(aw), guard, errors ? "FAIL" : "pass");
    return errors;
}

/* -------------------------------------------------------------------------- */
/* Main                                                                       */
/* -------------------------------------------------------------------------- */

int main(void)
{
    static const struct {
        const char          *name;
        const scw_profile_t *profile;
    } profiles[] = {
        {"rate 5/6 memory 2", &scw_profile_rate_5_6},
        {"rate 7/8 memory 2", &scw_profile_rate_7_8},
        {"rate 5/6 memory 3", &scw_profile_m3_rate_5_6},
        {"rate 7/8 memory 3", &scw_profile_m3_rate_7_8},
    };
    int errors = 0;
    size_t n;

    errors += check_aw();
    for (n = 0; n < sizeof profiles / sizeof profiles[0]; n++) {
        int illegal = check_legal(profiles[n].name, profiles[n].profile);
        errors += illegal;
        if (illegal)
            continue;
        errors += check_girth(profiles[n].name, profiles[n].profile, SCW_Z, 6);
        check_girth(profiles[n].name, profiles[n].profile, SCW_Z_REDUCED, 0);
    }

    printf("%s\n", errors ? "FAIL" : "PASS");
    return errors ? 1 : 0;
}
