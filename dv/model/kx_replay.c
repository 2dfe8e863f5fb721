/* ==========================================================================
 * kx_replay.c : branch stream replay on the model alone
 * ========================================================================== */

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kx_gshare.h"
#include "kx_model.h"

/* --------------------------------------------------------------------------
 * Sizes
 * -------------------------------------------------------------------------- */

#define REPLAY_SETS        64
#define REPLAY_FTQ_DEPTH   48
#define REPLAY_LOG_DEPTH   96
#define REPLAY_LAG_MAX     40
#define REPLAY_SITES_MAX   256
#define REPLAY_CTRL_ON     0x1Fu

/* --------------------------------------------------------------------------
 * Stream
 * -------------------------------------------------------------------------- */

typedef struct {
    uint64_t pc;
    uint8_t  taken;
    uint8_t  back;
    uint8_t  exit;
    uint8_t  entry;
    uint8_t  main_dir;
    uint8_t  main_conf;
    int16_t  site;
} branch_t;

typedef struct {
    uint64_t pc;
    long     entries;
    long     exits;
    long     miss_gshare;
    long     miss_loop;
    long     overrides;
    long     correct;
} site_t;

typedef struct {
    long branches;
    long overrides;
    long correct;
    long exits;
    long miss_gshare;
    long miss_loop;
} total_t;

static branch_t *stream;
static long      stream_size;
static site_t    sites[REPLAY_SITES_MAX];
static int       site_count;

static int site_of(uint64_t pc)
{
    int s;

    for (s = 0; s < site_count; s++)
        if (sites[s].pc == pc)
            return s;
    if (site_count == REPLAY_SITES_MAX) {
        fprintf(stderr, "kx_replay: more than %d loop sites\n", REPLAY_SITES_MAX);
        exit(1);
    }
    sites[site_count].pc = pc;
    return site_count++;
}

static void load(const char *path, long limit)
{
    FILE *file = fopen(path, "r");
    long  room = 1 << 16;
    char  line[128];
    long  number = 0;

    if (file == NULL) {
        fprintf(stderr, "kx_replay: cannot open %s\n", path);
        exit(1);
    }
    stream = malloc(sizeof(branch_t) * (size_t)room);
    while ((limit <= 0 || stream_size < limit) && fgets(line, sizeof(line), file) != NULL) {
        uint64_t  pc;
        int       taken, back, leave, enter;
        branch_t *b;

        number++;
        if (sscanf(line, "%" SCNx64 " %d %d %d %d", &pc, &taken, &back, &leave, &enter) != 5) {
            fprintf(stderr, "kx_replay: %s line %ld: cannot parse\n", path, number);
            exit(1);
        }
        if (stream_size == room) {
            room *= 2;
            stream = realloc(stream, sizeof(branch_t) * (size_t)room);
        }
        b        = &stream[stream_size++];
        b->pc    = pc >> 1;
        b->taken = (uint8_t)taken;
        b->back  = (uint8_t)back;
        b->exit  = (uint8_t)leave;
        b->entry = (uint8_t)enter;
        b->site  = (int16_t)(back ? site_of(b->pc) : -1);
    }
    fclose(file);
    if (stream_size == 0) {
        fprintf(stderr, "kx_replay: %s holds no branch\n", path);
        exit(1);
    }
}

/* Same gshare sizes and program-order training as the testbench */
static void main_predictions(void)
{
    long i;

    kx_gshare_init(12, 10);
    for (i = 0; i < stream_size; i++) {
        int dir, conf;

        kx_gshare_predict(0, stream[i].pc, &dir, &conf);
        stream[i].main_dir  = (uint8_t)dir;
        stream[i].main_conf = (uint8_t)(conf & 3);
        kx_gshare_update(0, stream[i].pc, stream[i].taken);
    }
}

/* --------------------------------------------------------------------------
 * Replay
 * -------------------------------------------------------------------------- */

typedef struct {
    long first;
    int  count;
    int  ncommit;
    int  ftq;
    int  override_;
    int  loop_dir;
} block_t;

static int ftq_of_pos(int pos)
{
    return pos < REPLAY_FTQ_DEPTH ? pos : 64 + pos - REPLAY_FTQ_DEPTH;
}

static void count(total_t *total, const branch_t *b, int overrode, int loop_dir)
{
    int final_dir = overrode ? loop_dir : b->main_dir;
    int miss      = final_dir != b->taken;

    total->branches++;
    total->overrides += overrode;
    total->correct   += overrode && loop_dir == b->taken;
    if (b->exit) {
        total->exits++;
        total->miss_gshare += b->main_dir != b->taken;
        total->miss_loop   += miss;
    }
    if (b->site >= 0) {
        site_t *s = &sites[b->site];

        s->entries   += b->entry;
        s->overrides += overrode;
        s->correct   += overrode && loop_dir == b->taken;
        if (b->exit) {
            s->exits++;
            s->miss_gshare += b->main_dir != b->taken;
            s->miss_loop   += miss;
        }
    }
}

static void commit(const block_t *blk, long warmup, total_t *total)
{
    int slot;

    for (slot = 0; slot < blk->ncommit; slot++) {
        const branch_t *b = &stream[blk->first + slot];
        int r, o, l, e, c, inv, flip, att, al, ae;

        kx_model_commit(0, blk->ftq, slot, b->pc, b->taken, b->back, b->main_dir,
                        &r, &o, &l, &e, &c, &inv, &flip, &att, &al, &ae);
        if (blk->first + slot >= warmup)
            count(total, b, (blk->override_ >> slot) & 1, (blk->loop_dir >> slot) & 1);
    }
}

/* Blocks are formed as in the testbench. A mispredicted block is redirected
 * at once, so no wrong-path block is fetched, and each block commits when
 * lag younger blocks have been predicted. */
static void replay(long warmup, int lag, total_t *total)
{
    block_t fifo[REPLAY_LAG_MAX + 1];
    int     head = 0;
    int     held = 0;
    int     pos  = 0;
    long    i    = 0;

    kx_model_init(REPLAY_SETS, REPLAY_FTQ_DEPTH, REPLAY_LOG_DEPTH);
    kx_model_reset();
    kx_model_reg_write(0x004, REPLAY_CTRL_ON, 0xF);

    while (i < stream_size) {
        block_t        *blk = &fifo[(head + held) % (REPLAY_LAG_MAX + 1)];
        const branch_t *b   = &stream[i];
        int             hit, slot_off, slot_valid, main_dir, main_conf;

        blk->first = i;
        blk->count = 1;
        if (!b->taken && i + 1 < stream_size && (stream[i + 1].pc >> 4) == (b->pc >> 4) &&
            stream[i + 1].pc > b->pc)
            blk->count = 2;
        slot_valid = blk->count == 2 ? 3 : 1;
        slot_off   = (int)(b->pc & 0xF);
        main_dir   = b->main_dir;
        main_conf  = b->main_conf;
        if (blk->count == 2) {
            slot_off  |= (int)(stream[i + 1].pc & 0xF) << 4;
            main_dir  |= stream[i + 1].main_dir << 1;
            main_conf |= stream[i + 1].main_conf << 2;
        }
        blk->ftq = ftq_of_pos(pos);
        pos = (pos + 1) % REPLAY_LOG_DEPTH;
        kx_model_predict(0, blk->ftq, b->pc >> 4, slot_valid, slot_off, main_dir, main_conf,
                         &hit, &blk->override_, &blk->loop_dir);
        kx_model_deliver(0, blk->ftq);

        /* Block end and first wrong slot */
        blk->ncommit = blk->count;
        {
            int slot;

            for (slot = 0; slot < blk->count; slot++) {
                const branch_t *s = &stream[i + slot];
                int ovr   = (blk->override_ >> slot) & 1;
                int final = ovr ? (blk->loop_dir >> slot) & 1 : s->main_dir;

                if (final != s->taken) {
                    blk->ncommit = slot + 1;
                    kx_model_redirect(0, blk->ftq, slot, 1, s->taken);
                    break;
                }
            }
        }
        i += blk->ncommit;
        held++;

        if (held > lag) {
            commit(&fifo[head], warmup, total);
            head = (head + 1) % (REPLAY_LAG_MAX + 1);
            held--;
        }
    }
    while (held > 0) {
        commit(&fifo[head], warmup, total);
        head = (head + 1) % (REPLAY_LAG_MAX + 1);
        held--;
    }
}

/* --------------------------------------------------------------------------
 * Report
 * -------------------------------------------------------------------------- */

static double ratio(long num, long den)
{
    return den > 0 ? (double)num / (double)den : 0.0;
}

int main(int argc, char **argv)
{
    const char *path;
    const char *kernel;
    long        limit = 0;
    int         lag   = 8;
    int         per_site = 0;
    long        warmup;
    total_t     total;
    int         arg;
    int         s;

    if (argc < 3) {
        fprintf(stderr, "usage: kx_replay kernel stream [-lag N] [-limit N] [-sites]\n");
        return 2;
    }
    kernel = argv[1];
    path   = argv[2];
    for (arg = 3; arg < argc; arg++) {
        if (strcmp(argv[arg], "-lag") == 0 && arg + 1 < argc)
            lag = atoi(argv[++arg]);
        else if (strcmp(argv[arg], "-limit") == 0 && arg + 1 < argc)
            limit = atol(argv[++arg]);
        else if (strcmp(argv[arg], "-sites") == 0)
            per_site = 1;
        else {
            fprintf(stderr, "kx_replay: unknown option %s\n", argv[arg]);
            return 2;
        }
    }
    if (lag < 0 || lag > REPLAY_LAG_MAX) {
        fprintf(stderr, "kx_replay: lag must lie between 0 and %d\n", REPLAY_LAG_MAX);
        return 2;
    }

    load(path, limit);
    main_predictions();
    warmup = stream_size / 10;
    memset(&total, 0, sizeof(total));
    replay(warmup, lag, &total);

    printf("REPLAY %s branches=%ld warmup=%ld overrides=%ld correct=%ld override_accuracy=%.4f "
           "exits=%ld exit_mispredicts_loop=%ld exit_mispredicts_gshare=%ld exit_mispredict_reduction=%.4f\n",
           kernel, stream_size, warmup, total.overrides, total.correct, ratio(total.correct, total.overrides),
           total.exits, total.miss_loop, total.miss_gshare,
           ratio(total.miss_gshare - total.miss_loop, total.miss_gshare));
    if (per_site)
        for (s = 0; s < site_count; s++)
            printf("REPLAY_SITE %s pc=%" PRIx64 " entries=%ld exits=%ld gshare=%ld loop=%ld overrides=%ld "
                   "correct=%ld\n", kernel, sites[s].pc << 1, sites[s].entries, sites[s].exits,
                   sites[s].miss_gshare, sites[s].miss_loop, sites[s].overrides, sites[s].correct);
    return 0;
}
