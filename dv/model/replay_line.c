/* ========================================================================== */
/* replay_line.c                                                              */
/* Recorded line replayed through the model with variants                     */
/* ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scw_chainsim.h"
#include "scw_chan.h"
#include "scw_ref.h"
#include "scw_rx.h"
#include "scw_tx.h"

#define N_PROC        12
#define TAG_DELAY     18
#define WORDS         72
#define START_LEAD    48
#define MAX_BITS      640
#define MAX_ARMS      8
#define MAX_FAILED    64

/* ========================================================================== */
/* Record                                                                     */
/* ========================================================================== */

typedef struct {
    long long     cycle;
    int           taken;
    int           rx_valid;
    long long     tag;
    int           tx_valid;
    long long     rx_words;
    unsigned      dec;
    unsigned char tx[MAX_BITS];
    signed char   llr[MAX_BITS];
} record_t;

static record_t *records;
static long      record_count;
static int       word_bits;
static long long first_cycle;
static long long tx_start = -1;

static int hex_value(char c)
{
    if (c >= '0' && c <= '9') return c - '0';
    if (c >= 'a' && c <= 'f') return c - 'a' + 10;
    if (c >= 'A' && c <= 'F') return c - 'A' + 10;
    return -1;
}

/* Bit n of a hex string written most significant digit first */
static int hex_bit(const char *hex, size_t length, int n)
{
    int digit = hex_value(hex[length - 1 - (size_t)(n / 4)]);
    return digit < 0 ? -1 : (digit >> (n % 4)) & 1;
}

static int read_record(const char *path)
{
    FILE *f = fopen(path, "r");
    char line[2048];
    long capacity = 0;

    if (!f) return 0;
    while (fgets(line, sizeof(line), f)) {
        char tx_hex[512], llr_hex[1024];
        record_t *r;
        long long tag;
        size_t tx_length, llr_length;

        if (record_count == capacity) {
            capacity = capacity ? 2 * capacity : 4096;
            records = (record_t *)realloc(records, sizeof(record_t) * (size_t)capacity);
        }
        r = &records[record_count];
        if (sscanf(line, "%lld %d %d %lld %d %lld %x %511s %1023s", &r->cycle, &r->taken, &r->rx_valid,
                   &tag, &r->tx_valid, &r->rx_words, &r->dec, tx_hex, llr_hex) != 9) {
            fprintf(stderr, "record line %ld not read\n", record_count + 1);
            fclose(f);
            return 0;
        }
        r->tag = tag;
        tx_length = strlen(tx_hex);
        llr_length = strlen(llr_hex);
        if (!word_bits) word_bits = (int)tx_length * 4;
        if ((int)tx_length * 4 != word_bits || (int)llr_length * 4 != 6 * word_bits || word_bits > MAX_BITS) {
            fprintf(stderr, "record line %ld has words of another width\n", record_count + 1);
            fclose(f);
            return 0;
        }
        for (int i = 0; i < word_bits; i++) {
            int value = 0;
            r->tx[i] = (unsigned char)hex_bit(tx_hex, tx_length, i);
            for (int b = 0; b < 6; b++) value |= hex_bit(llr_hex, llr_length, 6 * i + b) << b;
            r->llr[i] = (signed char)(value >= 32 ? value - 64 : value);
        }
        if (record_count && r->cycle != records[record_count - 1].cycle + 1) {
            fprintf(stderr, "record line %ld skips a cycle\n", record_count + 1);
            fclose(f);
            return 0;
        }
        if (tx_start < 0 && r->tx_valid) tx_start = r->cycle;
        record_count++;
    }
    fclose(f);
    if (!record_count || tx_start < 0) return 0;
    first_cycle = records[0].cycle;
    return 1;
}

static const record_t *record_at(long long cycle)
{
    if (cycle < first_cycle || cycle >= first_cycle + record_count) return NULL;
    return &records[cycle - first_cycle];
}

/* ========================================================================== */
/* Generated line                                                             */
/* ========================================================================== */

typedef struct {
    int frame;
    int slot;
    int lead;
} arm_t;

/* Line bits of a TX run from the model, one word per cycle of the record.
   Blocks are offered whenever the FIFO has room. */
static unsigned char *generate_line(const scw_prof_t *slot0, const scw_prof_t *slot1, const arm_t *arms,
                                    int arm_count, int z)
{
    scw_tx_t *tx = scw_tx_new(z);
    unsigned char *bits = (unsigned char *)calloc((size_t)record_count * (size_t)word_bits, 1);
    uint64_t state = 0x5DEECE66DULL;
    int next_arm = 0;

    scw_tx_set_slot(tx, 0, slot0, 1);
    scw_tx_set_slot(tx, 1, slot1, 1);
    scw_tx_start(tx, tx_start, 0);
    for (long long cycle = tx_start - 4 * WORDS; cycle < first_cycle + record_count; cycle++) {
        uint32_t data[32];
        uint32_t word[(MAX_BITS + 31) / 32];
        const record_t *r;

        if (scw_tx_fifo_level(tx, cycle) < 80) {
            for (int w = 0; w < 32; w++) {
                state ^= state << 13;
                state ^= state >> 7;
                state ^= state << 17;
                data[w] = (uint32_t)state;
            }
            scw_tx_block(tx, cycle, data);
        }

        /* Arm taken by the start of its first frame */
        if (next_arm < arm_count &&
            cycle == tx_start + (long long)WORDS * arms[next_arm].frame - START_LEAD - 8) {
            if (!scw_tx_arm(tx, cycle, arms[next_arm].slot, arms[next_arm].lead))
                fprintf(stderr, "arm %d refused by the model\n", next_arm);
            next_arm++;
        }

        r = record_at(cycle);
        if (!r || cycle < tx_start) continue;
        memset(word, 0, sizeof(word));
        if (!scw_tx_word(tx, cycle, word)) fprintf(stderr, "no model word at cycle %lld\n", cycle);
        for (int i = 0; i < word_bits; i++)
            bits[(size_t)(cycle - first_cycle) * (size_t)word_bits + (size_t)i] =
                (unsigned char)((word[i / 32] >> (i % 32)) & 1);
    }
    scw_tx_free(tx);
    return bits;
}

/* ========================================================================== */
/* Replay                                                                     */
/* ========================================================================== */

/* A generated line takes the channel either as the same draws on its own
   bits, or as the same noise: each recorded LLR is negated where the
   generated bit differs from the recorded one, so that every line bit has
   the reliability and error that it had in the run. The decoder is symmetric
   in the sign of a codeword, so the second shows whether the same channel
   errors fail on another chain. */
#define LINE_RECORDED   0
#define LINE_RAW        1
#define LINE_SAME_NOISE 2

#define DEC_RECORDED   0
#define DEC_NONE       1
#define DEC_KEEP_ONE   2
#define DEC_FIXED      3

typedef struct {
    const char *name;
    int         line;
    int         dec;
    long long   dec_cycle;
    int         dec_iters;
    int         rx_prof[2];
    int         tx_prof[2];
    arm_t       arms[MAX_ARMS];
    int         arm_count;
} variant_t;

typedef struct {
    long long frame;
    int       slot;
    int       last;
    int       positions;
    int       uncorr[12];
} failed_t;

typedef struct {
    failed_t failed[MAX_FAILED];
    int      count;
    long long judged;
} hook_state_t;

static void frame_hook(void *user, long long frame_number, int slot, int last,
                       const unsigned char *info_bits, const int *uncorrectable, int k)
{
    hook_state_t *h = (hook_state_t *)user;
    int any = 0;
    (void)info_bits;
    (void)k;
    h->judged++;
    for (int p = 0; p < 12; p++) any |= uncorrectable[p];
    if (!any || h->count == MAX_FAILED) return;
    h->failed[h->count].frame = frame_number;
    h->failed[h->count].slot = slot;
    h->failed[h->count].last = last;
    h->failed[h->count].positions = 0;
    for (int p = 0; p < 12; p++) {
        h->failed[h->count].uncorr[p] = uncorrectable[p];
        h->failed[h->count].positions += uncorrectable[p] ? 1 : 0;
    }
    h->count++;
}

/* TX frame whose word 0 closes the model frame, by the record's tags */
static long long tx_frame_of(long long closing)
{
    for (long long c = closing - 2; c <= closing; c++) {
        const record_t *r = record_at(c);
        if (r && r->tag >= tx_start && (r->tag - tx_start) % WORDS == 0) return (r->tag - tx_start) / WORDS;
    }
    return -1;
}

static void run_variant(const variant_t *v, int z, double ebn0, unsigned long long seed, int show)
{
    scw_prof_t rx_prof[2], tx_prof[2];
    scw_rx_t *rx = scw_rx_new(z, N_PROC);
    unsigned char *generated = NULL;
    int *llr = (int *)malloc(sizeof(int) * (size_t)word_bits);
    int *raw_at = NULL;
    static hook_state_t hook;
    unsigned previous = (1u << 8) | N_PROC;
    int traffic = 0;
    long blocks = 0, marked = 0;
    long long *word_of_cycle = (long long *)malloc(sizeof(long long) * (size_t)record_count);
    long long words = 0;
    scw_rx_block_t block;

    memset(&hook, 0, sizeof(hook));
    for (int s = 0; s < 2; s++) {
        scw_ref_prof_reference(v->rx_prof[s], z, &rx_prof[s]);
        scw_ref_prof_reference(v->tx_prof[s], z, &tx_prof[s]);
        scw_rx_set_slot(rx, s, &rx_prof[s], 1);
    }
    scw_rx_set_frame_hook(rx, frame_hook, &hook);

    if (v->line != LINE_RECORDED)
        generated = generate_line(&tx_prof[0], &tx_prof[1], v->arms, v->arm_count, z);

    /* Same draws of the channel on the generated bits, word by word */
    if (v->line == LINE_RAW) {
        scw_chan_t *chan = scw_chan_new(z, tx_prof[0].rows == 4 ? 5.0 / 6.0 : 7.0 / 8.0, ebn0, seed);
        raw_at = (int *)calloc((size_t)record_count * (size_t)word_bits, sizeof(int));
        for (long n = 0; n < record_count; n++) {
            if (!records[n].tx_valid) continue;
            scw_chan_word(chan, &generated[(size_t)n * (size_t)word_bits], &raw_at[(size_t)n * (size_t)word_bits],
                          NULL);
        }
        scw_chan_free(chan);
    }

    for (long n = 0; n < record_count; n++) {
        const record_t *r = &records[n];
        const record_t *source;

        /* DEC write of the previous cycle */
        if (r->dec != previous) {
            int iters = (int)(r->dec & 15u);
            int offset = (int)((r->dec >> 8) & 3u);
            int apply = 1;
            if (v->dec == DEC_NONE && traffic) apply = 0;
            if (v->dec == DEC_KEEP_ONE && r->cycle - 1 == v->dec_cycle) {
                iters = (int)(previous & 15u);
                printf("  DEC ITERS %d at cycle %lld kept at ITERS %d\n", (int)(r->dec & 15u), r->cycle - 1,
                       iters);
            }
            if (v->dec == DEC_FIXED && traffic) iters = v->dec_iters;
            if (apply) scw_rx_set_dec(rx, r->rx_words - TAG_DELAY, iters, offset);
            previous = r->dec;
        }

        word_of_cycle[n] = words;
        if (!r->taken) continue;
        traffic = 1;
        source = r->tag >= 0 ? record_at(r->tag) : NULL;
        for (int i = 0; i < word_bits; i++) {
            int value = r->llr[i];
            if (source && v->line == LINE_SAME_NOISE) {
                int sent = source->tx[i];
                int now = generated[(size_t)(r->tag - first_cycle) * (size_t)word_bits + (size_t)i];
                value = sent == now ? value : -value;
            } else if (source && v->line == LINE_RAW) {
                value = raw_at[(size_t)(r->tag - first_cycle) * (size_t)word_bits + (size_t)i];
            }
            llr[i] = value;
        }
        scw_rx_push_at(rx, r->cycle, llr, r->rx_valid);
        words++;
        while (scw_rx_pop(rx, &block)) {
            blocks++;
            marked += block.marked ? 1 : 0;
        }
    }
    scw_rx_drain(rx);
    while (scw_rx_pop(rx, &block)) {
        blocks++;
        marked += block.marked ? 1 : 0;
    }

    printf("%-34s frames %4lld  blocks %5ld  marked %3ld  UNCORR_POS %3llu  CORR %llu\n", v->name, hook.judged,
           blocks, marked, scw_rx_counter(rx, SCW_CNT_UNCORR_POS), scw_rx_counter(rx, SCW_CNT_CORR));
    for (int i = 0; i < hook.count && show; i++) {
        const failed_t *f = &hook.failed[i];
        scw_rx_frame_info_t info;
        long long tx_frame = -1;
        long long in_word = -1;
        if (scw_rx_frame_info(rx, f->frame, &info) == 0) {
            tx_frame = tx_frame_of(info.closing_cycle);
            if (info.closing_cycle >= first_cycle && info.closing_cycle < first_cycle + record_count)
                in_word = word_of_cycle[info.closing_cycle - first_cycle];
        }
        printf("  model frame %lld (TX frame %lld) slot %d%s memory %d, uncorrectable positions:", f->frame,
               tx_frame, f->slot, f->last ? " last of chain" : "", info.memory);
        for (int p = 0; p < 12; p++) {
            int iters = 0, offset = 0;
            if (!f->uncorr[p]) continue;
            if (in_word >= 0) scw_rx_dec_at(rx, in_word + 6 * p, &iters, &offset);
            printf(" %d (ITERS %d)", p, iters);
        }
        printf("\n");
    }
    free(word_of_cycle);
    free(raw_at);
    free(generated);
    free(llr);
    scw_rx_free(rx);
}

/* ========================================================================== */
/* Main                                                                       */
/* ========================================================================== */

static void usage(void)
{
    fprintf(stderr,
            "usage: replay_line RECORD PROF PROF2 EBN0 SEED [arm FRAME SLOT LEAD]... [keep CYCLE]...\n"
            "       [chains COUNT POSITIONS]\n"
            "  RECORD is written by the probe_chain test with +line_record=FILE. An arm names the\n"
            "  first TX frame that takes it. keep names the cycle of the DEC write that a variant\n"
            "  leaves out.\n"
            "  chains sets the unswitched chains on fresh noise, 40 of 240 positions by default.\n");
}

int main(int argc, char **argv)
{
    variant_t base, v;
    int prof, prof2, z;
    double ebn0;
    unsigned long long seed;
    long long keep_cycle[MAX_ARMS];
    int keep_count = 0;
    long matched = 0, differed = 0;
    int chain_positions = 240, chain_count = 40;

    if (argc < 6) {
        usage();
        return 2;
    }
    prof = atoi(argv[2]);
    prof2 = atoi(argv[3]);
    ebn0 = atof(argv[4]);
    seed = strtoull(argv[5], NULL, 0);
    memset(&base, 0, sizeof(base));
    for (int a = 6; a < argc; a++) {
        if (!strcmp(argv[a], "arm") && a + 3 < argc && base.arm_count < MAX_ARMS) {
            base.arms[base.arm_count].frame = atoi(argv[a + 1]);
            base.arms[base.arm_count].slot = atoi(argv[a + 2]);
            base.arms[base.arm_count].lead = atoi(argv[a + 3]);
            base.arm_count++;
            a += 3;
        } else if (!strcmp(argv[a], "chains") && a + 2 < argc) {
            chain_count = atoi(argv[a + 1]);
            chain_positions = atoi(argv[a + 2]);
            a += 2;
        } else if (!strcmp(argv[a], "keep") && a + 1 < argc && keep_count < MAX_ARMS) {
            keep_cycle[keep_count++] = atoll(argv[++a]);
        } else {
            usage();
            return 2;
        }
    }
    if (!read_record(argv[1])) {
        fprintf(stderr, "record %s not read\n", argv[1]);
        return 1;
    }
    z = word_bits / 4;
    printf("record: %ld cycles from %lld, word 0 of TX frame 0 at cycle %lld, Z %d\n", record_count, first_cycle,
           tx_start, z);

    /* Channel draws again on the recorded TX words against rx_llr */
    {
        scw_prof_t p;
        scw_chan_t *chan;
        int *out = (int *)malloc(sizeof(int) * (size_t)word_bits);
        int *at = (int *)calloc((size_t)record_count * (size_t)word_bits, sizeof(int));
        scw_ref_prof_reference(prof, z, &p);
        chan = scw_chan_new(z, p.rows == 4 ? 5.0 / 6.0 : 7.0 / 8.0, ebn0, seed);
        for (long n = 0; n < record_count; n++) {
            if (!records[n].tx_valid) continue;
            scw_chan_word(chan, records[n].tx, out, NULL);
            memcpy(&at[(size_t)n * (size_t)word_bits], out, sizeof(int) * (size_t)word_bits);
        }
        for (long n = 0; n < record_count; n++) {
            const record_t *r = &records[n];
            if (!r->taken || r->tag < 0 || !record_at(r->tag)) continue;
            {
                int same = 1;
                for (int i = 0; i < word_bits; i++)
                    same &= at[(size_t)(r->tag - first_cycle) * (size_t)word_bits + (size_t)i] == r->llr[i];
                if (same) matched++;
                else differed++;
            }
        }
        printf("channel drawn again: %ld received words equal to rx_llr, %ld differ\n", matched, differed);
        scw_chan_free(chan);
        free(at);
        free(out);
    }

    /* Variants on the recorded channel */
    base.rx_prof[0] = prof;
    base.rx_prof[1] = prof2;
    base.tx_prof[0] = prof;
    base.tx_prof[1] = prof2;

    v = base;
    v.name = "(a) recorded, switch, DEC as run";
    v.line = LINE_RECORDED;
    v.dec = DEC_RECORDED;
    run_variant(&v, z, ebn0, seed, 1);

    v.name = "(a) model TX, switch, same noise";
    v.line = LINE_SAME_NOISE;
    run_variant(&v, z, ebn0, seed, 1);

    for (int k = 0; k < keep_count; k++) {
        v = base;
        v.name = "(c) recorded, switch, one DEC kept";
        v.line = LINE_RECORDED;
        v.dec = DEC_KEEP_ONE;
        v.dec_cycle = keep_cycle[k];
        run_variant(&v, z, ebn0, seed, 1);
    }

    v = base;
    v.name = "(c) recorded, switch, no DEC";
    v.line = LINE_RECORDED;
    v.dec = DEC_NONE;
    run_variant(&v, z, ebn0, seed, 1);

    for (int iters = 4; iters <= N_PROC; iters++) {
        static char names[16][64];
        v = base;
        snprintf(names[iters], sizeof(names[0]), "(a) recorded, switch, ITERS %d", iters);
        v.name = names[iters];
        v.line = LINE_RECORDED;
        v.dec = DEC_FIXED;
        v.dec_iters = iters;
        run_variant(&v, z, ebn0, seed, 1);
    }

    /* Unswitched runs under each profile on the same noise */
    for (int which = 0; which < 2; which++) {
        int id = which ? prof2 : prof;
        static char names[8][64];
        for (int line = LINE_RAW; line <= LINE_SAME_NOISE; line++)
            for (int dec = 0; dec < 2; dec++) {
                int index = 4 * which + 2 * (line - LINE_RAW) + dec;
                v = base;
                v.arm_count = 0;
                v.rx_prof[0] = id;
                v.tx_prof[0] = id;
                v.line = line;
                v.dec = dec ? DEC_FIXED : DEC_RECORDED;
                v.dec_iters = 4;
                snprintf(names[index], sizeof(names[0]), "(b) profile %d, no switch, %s, %s", id,
                         line == LINE_RAW ? "same draws" : "same noise", dec ? "ITERS 4" : "DEC as run");
                v.name = names[index];
                run_variant(&v, z, ebn0, seed, 1);
            }
    }

    /* Unswitched runs at a fixed count on the same noise */
    for (int which = 0; which < 2; which++) {
        static char names[2][16][64];
        int id = which ? prof2 : prof;
        for (int iters = 4; iters <= 8; iters++) {
            v = base;
            v.arm_count = 0;
            v.rx_prof[0] = id;
            v.tx_prof[0] = id;
            v.line = LINE_SAME_NOISE;
            v.dec = DEC_FIXED;
            v.dec_iters = iters;
            snprintf(names[which][iters], sizeof(names[0][0]), "(b) profile %d, no switch, same noise, ITERS %d",
                     id, iters);
            v.name = names[which][iters];
            run_variant(&v, z, ebn0, seed, 0);
        }
    }

    /* Unswitched chains on fresh noise at each count */
    for (int which = 0; which < 2; which++) {
        int id = which ? prof2 : prof;
        scw_prof_t p;
        static scw_chainsim_result_t result;
        scw_ref_prof_reference(id, z, &p);
        for (int iters = 4; iters <= 8; iters++) {
            scw_chainsim_cfg_t cfg;
            memset(&cfg, 0, sizeof(cfg));
            cfg.prof = &p;
            cfg.z = z;
            cfg.n_proc = N_PROC;
            cfg.iters = iters;
            cfg.offset = 1;
            cfg.ebn0_db = ebn0;
            cfg.seed = seed;
            cfg.chain_len = chain_positions;
            cfg.chains = chain_count;
            scw_chainsim_run(&cfg, &result, NULL);
            printf("chains: profile %d, %d chains of %d positions, %.2f dB, ITERS %d: %lld bit errors in %lld bits, "
                   "%lld positions failed\n",
                   id, chain_count, chain_positions, ebn0, iters, result.errors, result.bits,
                   result.failed_positions);
        }
    }
    return 0;
}
