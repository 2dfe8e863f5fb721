/* ==========================================================================
 * kx_tg_replay.c : front-end replay of a block stream
 * ========================================================================== */

#include <inttypes.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kx_gshare.h"
#include "kx_tg_model.h"
#include "kx_tg_replay.h"

/* --------------------------------------------------------------------------
 * Sizes
 * -------------------------------------------------------------------------- */

#define THREADS          2
#define SLOTS            2
#define TABLES           4
#define FTQ_DEPTH        48
#define FTQ_INDEX_MASK   0x3F
#define FTQ_WRAP         0x40
#define WINDOW_BYTES     32
#define BLOCK_MASK       ((INT64_C(1) << 34) - 1)
#define TRUTH_BITS       256
#define FOLD_INDEX_W     8
#define FOLD_TAG_W       12
#define FOLD_ALT_W       11
#define RESPONSE_DELAY   2
#define RESOLVE_MIN      2
#define RESOLVE_MAX      12
#define COMMIT_MIN       4
#define COMMIT_MAX       30
#define STALL_CYCLES     20000
#define GSHARE_INDEX     14
#define GSHARE_HISTORY   14
#define REPORT_MAX       10

static const int table_len[TABLES] = {8, 20, 48, 120};

/* --------------------------------------------------------------------------
 * Stream
 * -------------------------------------------------------------------------- */

enum { KIND_COND, KIND_JUMP, KIND_CALL, KIND_RET };

typedef struct {
    uint64_t pc;
    uint64_t target;
    uint64_t seen;
    int      size;
    int      kind;
    int      direct;
} branch_t;

typedef struct {
    uint64_t pc;
    uint64_t target;
    uint8_t  kind;
    uint8_t  taken;
} record_t;

typedef struct {
    uint64_t  start;
    branch_t *map;
    long      map_size;
    record_t *trace;
    long      trace_size;
} stream_t;

/* --------------------------------------------------------------------------
 * Front end
 * -------------------------------------------------------------------------- */

typedef struct {
    int      ftq;
    int      correct;
    uint64_t pc;
    int      slots;
    long     slot_branch[SLOTS];
    long     jump;
    int      third;
    int      slot_valid;
    int      commit_valid;
    int      slot_off;
    int64_t  accepted;
    int      responded;
    int      dir;
    int      taken;
    int64_t  commit_at;
} block_t;

typedef struct {
    int     ftq;
    int     correct;
    int64_t accepted;
} pending_t;

typedef struct {
    long    branches;
    long    blocks;
    long    tg_miss;
    long    gshare_miss;
    long    wrong_blocks;
    long    redirects;
    long    commits;
    long    checks;
    long    check_fail;
    long    order_fail;
} figures_t;

typedef struct {
    stream_t  stream;
    int       active;
    long      next_record;
    int       exhausted;

    /* Next fetch */
    uint64_t  fetch_pc;
    int       fetch_count;
    int       fetch_dir;
    int       waiting;

    /* Wrong path and the redirect that ends it */
    int       wrong;
    int64_t   redirect_at;
    int       point;
    uint64_t  resume_pc;
    int       resume_count;
    int       resume_dir;

    /* FTQ and responses in flight */
    block_t   block[FTQ_DEPTH];
    int       head;
    int       tail;
    int       held;
    int       held_wrong;
    pending_t fifo[FTQ_DEPTH];
    int       fifo_head;
    int       fifo_size;

    /* Correct-path outcomes, most recent at truth_count - 1 */
    uint8_t   truth[TRUTH_BITS];
    long      truth_count;
    int       check;

    figures_t fig;
} thread_t;

static struct {
    thread_t thread[THREADS];
    int      threads;
    long     limit;
    uint64_t random;
    int64_t  now;
    int64_t  progress;
    int      ready;
    int      turn_request;
    int      turn_commit;
    int      opened;
    int      fatal;
    long     messages;
} replay;

/* --------------------------------------------------------------------------
 * Helpers
 * -------------------------------------------------------------------------- */

static uint32_t draw(void)
{
    replay.random ^= replay.random >> 12;
    replay.random ^= replay.random << 25;
    replay.random ^= replay.random >> 27;
    return (uint32_t)((replay.random * UINT64_C(0x2545F4914F6CDD1D)) >> 32);
}

static int draw_range(int low, int high)
{
    return low + (int)(draw() % (uint32_t)(high - low + 1));
}

static int ftq_next(int ftq)
{
    if ((ftq & FTQ_INDEX_MASK) == FTQ_DEPTH - 1)
        return (ftq & FTQ_WRAP) ^ FTQ_WRAP;
    return ftq + 1;
}

static void order_failure(thread_t *th, int fatal, const char *fmt, ...)
    __attribute__((format(printf, 3, 4)));

static void order_failure(thread_t *th, int fatal, const char *fmt, ...)
{
    va_list args;

    th->fig.order_fail++;
    if (replay.messages++ < REPORT_MAX) {
        printf("kx_tg_replay: cycle %" PRId64 ": ", replay.now);
        va_start(args, fmt);
        vprintf(fmt, args);
        va_end(args);
        printf("\n");
    }
    if (fatal)
        replay.fatal = 1;
}

/* --------------------------------------------------------------------------
 * Stream load
 * -------------------------------------------------------------------------- */

static int kind_of(const char *text)
{
    if (strcmp(text, "cond") == 0)
        return KIND_COND;
    if (strcmp(text, "jump") == 0)
        return KIND_JUMP;
    if (strcmp(text, "call") == 0)
        return KIND_CALL;
    if (strcmp(text, "ret") == 0)
        return KIND_RET;
    return -1;
}

static int load(stream_t *s, const char *path)
{
    FILE *file = fopen(path, "r");
    long  map_room   = 256;
    long  trace_room = 1 << 16;
    long  number     = 0;
    int   started    = 0;
    char  line[160];

    if (file == NULL) {
        printf("kx_tg_replay: cannot open %s\n", path);
        return 1;
    }
    s->map   = malloc(sizeof(branch_t) * (size_t)map_room);
    s->trace = malloc(sizeof(record_t) * (size_t)trace_room);

    while (fgets(line, sizeof line, file) != NULL) {
        char     kind[8], target[24];
        uint64_t pc, to;
        int      size, taken, k;

        number++;
        if (line[0] == 'S' && sscanf(line + 1, "%" SCNx64, &s->start) == 1) {
            started = 1;
            continue;
        }
        if (line[0] == 'M' && sscanf(line + 1, "%" SCNx64 " %d %7s %23s", &pc, &size, kind, target) == 4 &&
            (k = kind_of(kind)) >= 0 && (s->map_size == 0 || pc > s->map[s->map_size - 1].pc)) {
            branch_t *b;

            if (s->map_size == map_room) {
                map_room *= 2;
                s->map = realloc(s->map, sizeof(branch_t) * (size_t)map_room);
            }
            b = &s->map[s->map_size++];
            memset(b, 0, sizeof *b);
            b->pc     = pc;
            b->size   = size;
            b->kind   = k;
            b->direct = strcmp(target, "-") != 0;
            if (b->direct)
                b->target = strtoull(target, NULL, 16);
            continue;
        }
        if (line[0] == 'B' && sscanf(line + 1, "%" SCNx64 " %7s %d %" SCNx64, &pc, kind, &taken, &to) == 4 &&
            (k = kind_of(kind)) >= 0) {
            record_t *r;

            if (s->trace_size == trace_room) {
                trace_room *= 2;
                s->trace = realloc(s->trace, sizeof(record_t) * (size_t)trace_room);
            }
            r = &s->trace[s->trace_size++];
            r->pc     = pc;
            r->target = to;
            r->kind   = (uint8_t)k;
            r->taken  = (uint8_t)(taken != 0);
            continue;
        }
        printf("kx_tg_replay: %s line %ld cannot be parsed\n", path, number);
        fclose(file);
        return 1;
    }
    fclose(file);
    if (!started || s->trace_size == 0) {
        printf("kx_tg_replay: %s holds no start address or no record\n", path);
        return 1;
    }
    return 0;
}

/* First map entry at pc or above */
static long map_from(const stream_t *s, uint64_t pc)
{
    long low = 0, high = s->map_size;

    while (low < high) {
        long mid = (low + high) / 2;

        if (s->map[mid].pc < pc)
            low = mid + 1;
        else
            high = mid;
    }
    return low;
}

/* --------------------------------------------------------------------------
 * Blocks
 * -------------------------------------------------------------------------- */

static uint64_t window_end(uint64_t pc)
{
    return (pc & ~(uint64_t)(WINDOW_BYTES - 1)) + WINDOW_BYTES;
}

/* Slots from the static map: the first two conditional branches of the
 * window from pc on, before any unconditional jump */
static void shape(const stream_t *s, block_t *b, uint64_t pc)
{
    uint64_t end = window_end(pc);
    long     at;

    b->pc         = pc;
    b->slots      = 0;
    b->jump       = -1;
    b->third      = 0;
    b->slot_valid = 0;
    b->slot_off   = 0;
    for (at = map_from(s, pc); at < s->map_size && s->map[at].pc < end; at++) {
        const branch_t *br = &s->map[at];

        if (br->kind != KIND_COND) {
            b->jump = at;
            break;
        }
        if (b->slots == SLOTS) {
            b->third = 1;
            break;
        }
        b->slot_branch[b->slots] = at;
        b->slot_valid |= 1 << b->slots;
        b->slot_off   |= (int)((br->pc >> 1) & 0xF) << (4 * b->slots);
        b->slots++;
    }
}

/* Next address and history bits after a block with the given directions,
 * from the static map and the targets seen so far */
static uint64_t follow(const stream_t *s, const block_t *b, int dir, int *count, int *last)
{
    const branch_t *br;
    int             slot;

    for (slot = 0; slot < b->slots; slot++) {
        br = &s->map[b->slot_branch[slot]];
        if (dir >> slot & 1) {
            *count = slot + 1;
            *last  = 1;
            return br->target;
        }
    }
    *count = b->slots;
    *last  = 0;
    if (b->third) {
        br = &s->map[b->slot_branch[SLOTS - 1]];
        return br->pc + (uint64_t)br->size;
    }
    if (b->jump >= 0) {
        br = &s->map[b->jump];
        if (br->direct)
            return br->target;
        return br->seen ? br->seen : br->pc + (uint64_t)br->size;
    }
    return window_end(b->pc);
}

/* --------------------------------------------------------------------------
 * Correct path
 * -------------------------------------------------------------------------- */

static void truth_push(thread_t *th, int taken)
{
    th->truth[th->truth_count % TRUTH_BITS] = (uint8_t)taken;
    th->truth_count++;
}

static int truth_bit(const thread_t *th, long j)
{
    if (j >= th->truth_count)
        return 0;
    return th->truth[(th->truth_count - 1 - j) % TRUTH_BITS];
}

static void gshare_score(thread_t *th, int t, uint64_t pc, int taken)
{
    int dir, conf;

    kx_gshare_predict(t, pc >> 1, &dir, &conf);
    th->fig.gshare_miss += dir != taken;
    kx_gshare_update(t, pc >> 1, taken);
}

static const record_t *record_for(thread_t *th, const branch_t *br)
{
    const stream_t *s = &th->stream;
    const record_t *r;

    if (th->next_record >= s->trace_size) {
        order_failure(th, 1, "the trace ends before the branch at %#" PRIx64, br->pc);
        return NULL;
    }
    r = &s->trace[th->next_record];
    if (r->pc != br->pc || (r->kind == KIND_COND) != (br->kind == KIND_COND)) {
        order_failure(th, 1, "the trace holds %#" PRIx64 " where the map has a branch at %#" PRIx64,
                      r->pc, br->pc);
        return NULL;
    }
    return r;
}

/* Walks the trace through a correct-path block with its predicted
 * directions and sets the next fetch. Returns the first mispredicted slot,
 * or -1 when the block was predicted right. */
static int resolve(thread_t *th, int t, block_t *b)
{
    stream_t       *s = &th->stream;
    branch_t       *br;
    const record_t *r;
    int             slot;

    b->taken = 0;
    b->commit_valid = b->slot_valid;
    for (slot = 0; slot < b->slots; slot++) {
        int predicted = b->dir >> slot & 1;

        br = &s->map[b->slot_branch[slot]];
        if ((r = record_for(th, br)) == NULL)
            return -1;
        th->next_record++;
        b->taken |= r->taken << slot;
        truth_push(th, r->taken);
        gshare_score(th, t, br->pc, r->taken);
        th->fig.branches++;

        if (predicted != r->taken) {
            th->fig.tg_miss++;
            th->resume_pc    = r->taken ? r->target : br->pc + (uint64_t)br->size;
            th->resume_count = slot + 1;
            th->resume_dir   = r->taken;

            /* The block ends at the point, so its commit drops the later
             * slot, which the block fetched after the redirect holds. */
            b->commit_valid = b->slot_valid & ((1 << (slot + 1)) - 1);
            return slot;
        }
        if (r->taken) {
            th->fetch_pc    = r->target;
            th->fetch_count = slot + 1;
            th->fetch_dir   = 1;
            return -1;
        }
    }

    th->fetch_count = b->slots;
    th->fetch_dir   = 0;
    if (b->third) {
        br = &s->map[b->slot_branch[SLOTS - 1]];
        th->fetch_pc = br->pc + (uint64_t)br->size;
    } else if (b->jump >= 0) {
        br = &s->map[b->jump];
        if ((r = record_for(th, br)) == NULL)
            return -1;
        th->next_record++;
        br->seen     = r->target;
        th->fetch_pc = r->target;
    } else {
        th->fetch_pc = window_end(b->pc);
        if (th->next_record < s->trace_size && s->trace[th->next_record].pc < th->fetch_pc)
            order_failure(th, 1, "the trace holds %#" PRIx64 " in a window without a map branch",
                          s->trace[th->next_record].pc);
    }
    return -1;
}

/* --------------------------------------------------------------------------
 * History invariant
 * -------------------------------------------------------------------------- */

static uint32_t fold_of(const thread_t *th, int len, int width)
{
    uint32_t fold = 0;
    int      j;

    for (j = 0; j < len; j++)
        fold ^= (uint32_t)truth_bit(th, j) << (j % width);
    return fold;
}

/* The request accepted in the last cycle was looked up with the model's
 * history as it now stands, which must hold the correct-path outcomes. */
static void check_history(thread_t *th, int t)
{
    static const int width[3] = {FOLD_INDEX_W, FOLD_TAG_W, FOLD_ALT_W};
    int              wrong_bits = 0;
    int              wrong_folds = 0;
    int              j, table, kind;

    for (j = 0; j < table_len[TABLES - 1]; j++)
        wrong_bits += kx_tg_model_history(t, j) != truth_bit(th, j);
    for (table = 0; table < TABLES; table++)
        for (kind = 0; kind < 3; kind++)
            wrong_folds += (uint32_t)kx_tg_model_fold(t, kind, table + 1) !=
                           fold_of(th, table_len[table], width[kind]);

    th->fig.checks++;
    if (wrong_bits || wrong_folds) {
        th->fig.check_fail++;
        if (replay.messages++ < REPORT_MAX)
            printf("kx_tg_replay: cycle %" PRId64 ": thread %d block %#" PRIx64 " after %ld outcomes: "
                   "%d history bits and %d folds differ from the trace\n",
                   replay.now - 1, t, th->block[th->check].pc, th->truth_count, wrong_bits, wrong_folds);
    }
}

/* --------------------------------------------------------------------------
 * Requests and responses
 * -------------------------------------------------------------------------- */

static void start_wrong_path(thread_t *th, block_t *b)
{
    th->wrong       = 1;
    th->redirect_at = replay.now + draw_range(RESOLVE_MIN, RESOLVE_MAX);
    th->point       = b->ftq;
    if (b->commit_at <= th->redirect_at)
        b->commit_at = th->redirect_at + 1;
    th->fetch_pc = follow(&th->stream, b, b->dir, &th->fetch_count, &th->fetch_dir);
}

static int can_request(const thread_t *th)
{
    if (!th->active || th->waiting >= 0 || th->held == FTQ_DEPTH)
        return 0;
    if (th->wrong)
        return replay.now <= th->redirect_at;
    return !th->exhausted;
}

/* Block after the one just fetched, at once when it has no slot to wait for */
static void fetched(thread_t *th, int t, block_t *b)
{
    if (b->slots) {
        th->waiting = b->ftq & FTQ_INDEX_MASK;
        return;
    }
    b->dir = 0;
    if (b->correct)
        resolve(th, t, b);
    else
        th->fetch_pc = follow(&th->stream, b, 0, &th->fetch_count, &th->fetch_dir);
}

static void accept(thread_t *th, int t, const block_t *shaped)
{
    block_t   *b = &th->block[th->tail & FTQ_INDEX_MASK];
    pending_t *p = &th->fifo[(th->fifo_head + th->fifo_size) % FTQ_DEPTH];

    *b           = *shaped;
    b->ftq       = th->tail;
    b->correct   = !th->wrong;
    b->accepted  = replay.now;
    b->responded = 0;
    b->taken     = 0;
    b->commit_at = 0;
    p->ftq       = b->ftq;
    p->correct   = b->correct;
    p->accepted  = replay.now;
    th->fifo_size++;
    th->tail = ftq_next(th->tail);
    th->held++;
    replay.progress = replay.now;

    if (b->correct) {
        th->fig.blocks++;
        th->check = b->ftq & FTQ_INDEX_MASK;
    } else {
        th->held_wrong++;
        th->fig.wrong_blocks++;
    }
    fetched(th, t, b);
    if (b->correct && (th->next_record >= th->stream.trace_size ||
                       (replay.limit > 0 && th->fig.blocks >= replay.limit)))
        th->exhausted = 1;
}

static void respond(int t, int ftq, int dir)
{
    thread_t *th = &replay.thread[t];
    block_t  *b;
    pending_t p;
    int       miss;

    if (th->fifo_size == 0) {
        order_failure(th, 0, "response of thread %d FTQ %#x without a request", t, ftq);
        return;
    }
    p = th->fifo[th->fifo_head];
    th->fifo_head = (th->fifo_head + 1) % FTQ_DEPTH;
    th->fifo_size--;
    if (p.ftq != ftq || p.accepted + RESPONSE_DELAY != replay.now) {
        order_failure(th, 1, "response of thread %d FTQ %#x where FTQ %#x accepted in cycle %" PRId64
                      " was due", t, ftq, p.ftq, p.accepted);
        return;
    }

    b = &th->block[ftq & FTQ_INDEX_MASK];
    b->responded = 1;
    b->dir       = dir & b->slot_valid;
    if (!b->correct) {
        if (th->wrong && th->waiting == (ftq & FTQ_INDEX_MASK)) {
            th->waiting  = -1;
            th->fetch_pc = follow(&th->stream, b, b->dir, &th->fetch_count, &th->fetch_dir);
        }
        return;
    }

    b->commit_at = replay.now + draw_range(COMMIT_MIN, COMMIT_MAX);
    if (th->waiting != (ftq & FTQ_INDEX_MASK))
        return;
    th->waiting = -1;
    miss = resolve(th, t, b);
    if (miss >= 0)
        start_wrong_path(th, b);
    if (th->next_record >= th->stream.trace_size)
        th->exhausted = 1;
}

/* The request of the redirect cycle is squashed with the one before it, and
 * every older wrong-path block has given its response by now. */
static void redirect(thread_t *th, int t)
{
    while (th->fifo_size > 0) {
        pending_t *p = &th->fifo[th->fifo_head];

        if (p->correct || p->accepted + 1 < replay.now)
            order_failure(th, 1, "thread %d FTQ %#x accepted in cycle %" PRId64 " never responded",
                          t, p->ftq, p->accepted);
        th->fifo_head = (th->fifo_head + 1) % FTQ_DEPTH;
        th->fifo_size--;
    }
    th->wrong       = 0;
    th->waiting     = -1;
    th->tail        = ftq_next(th->point);
    th->held       -= th->held_wrong;
    th->held_wrong  = 0;
    th->fetch_pc    = th->resume_pc;
    th->fetch_count = th->resume_count;
    th->fetch_dir   = th->resume_dir;
    th->fig.redirects++;
}

/* --------------------------------------------------------------------------
 * API
 * -------------------------------------------------------------------------- */

static void release(void)
{
    for (int t = 0; t < THREADS; t++) {
        free(replay.thread[t].stream.map);
        free(replay.thread[t].stream.trace);
    }
    memset(&replay, 0, sizeof replay);
}

/* A stream list of two files separated by a comma runs the second one on
 * thread 1. */
int kx_tg_replay_open(const char *stream, int limit, int seed)
{
    char  paths[2048];
    char *next;
    char *path;

    release();
    if (stream == NULL || strlen(stream) >= sizeof paths)
        return 1;
    strcpy(paths, stream);
    replay.limit  = limit > 0 ? limit : 0;
    replay.random = UINT64_C(0x9E3779B97F4A7C15) ^ (uint64_t)(uint32_t)seed;
    if (replay.random == 0)
        replay.random = 1;

    for (path = paths; path != NULL && replay.threads < THREADS; path = next) {
        thread_t *th = &replay.thread[replay.threads];

        next = strchr(path, ',');
        if (next)
            *next++ = '\0';
        if (load(&th->stream, path) != 0)
            return 1;
        th->active   = 1;
        th->waiting  = -1;
        th->check    = -1;
        th->fetch_pc = th->stream.start;
        replay.threads++;
    }
    if (replay.threads == 0)
        return 1;

    kx_gshare_init(GSHARE_INDEX, GSHARE_HISTORY);
    replay.now    = -1;
    replay.opened = 1;
    return 0;
}

void kx_tg_replay_observe(int req_ready, int rsp_valid, int rsp_thread, int rsp_ftq,
                          int rsp_dir, int rsp_conf, int rsp_provider, int rsp_alt)
{
    (void)rsp_conf;
    (void)rsp_provider;
    (void)rsp_alt;
    if (!replay.opened || replay.fatal)
        return;
    replay.now++;
    replay.ready = req_ready & 3;

    for (int t = 0; t < replay.threads; t++) {
        thread_t *th = &replay.thread[t];

        if (th->check >= 0)
            check_history(th, t);
        th->check = -1;
        if (th->fifo_size > 0 && th->fifo[th->fifo_head].accepted + RESPONSE_DELAY < replay.now)
            order_failure(th, 1, "thread %d FTQ %#x gave no response", t, th->fifo[th->fifo_head].ftq);
    }

    if (rsp_valid) {
        if ((rsp_thread & 1) < replay.threads)
            respond(rsp_thread & 1, rsp_ftq & 0x7F, rsp_dir & 3);
        else
            order_failure(&replay.thread[0], 1, "response of thread %d, which fetches nothing", rsp_thread);
    }

    if (replay.now - replay.progress > STALL_CYCLES)
        order_failure(&replay.thread[0], 1, "no request accepted and no block committed for %d cycles",
                      STALL_CYCLES);
}

void kx_tg_replay_drive(int *req_valid, int *req_thread, int *req_ftq, int64_t *req_pc,
                        int *req_slot_valid, int *req_slot_off, int *req_hist_count,
                        int *req_hist_dir, int *cmt_valid, int *cmt_thread, int *cmt_ftq,
                        int64_t *cmt_pc, int *cmt_slot_valid, int *cmt_slot_off,
                        int *cmt_taken, int *rdr_valid, int *rdr_ftq)
{
    int redirects = 0;
    int k;

    *req_valid = *req_thread = *req_ftq = *req_slot_valid = *req_slot_off = 0;
    *req_hist_count = *req_hist_dir = 0;
    *req_pc = 0;
    *cmt_valid = *cmt_thread = *cmt_ftq = *cmt_slot_valid = *cmt_slot_off = *cmt_taken = 0;
    *cmt_pc = 0;
    *rdr_valid = *rdr_ftq = 0;
    if (!replay.opened || replay.fatal)
        return;

    /* Redirects */
    for (int t = 0; t < replay.threads; t++) {
        thread_t *th = &replay.thread[t];

        if (th->wrong && replay.now == th->redirect_at) {
            redirects  |= 1 << t;
            *rdr_valid |= 1 << t;
            *rdr_ftq   |= th->point << (7 * t);
        }
    }

    /* Commit, oldest block of one thread */
    for (k = 0; k < replay.threads; k++) {
        int       t  = (replay.turn_commit + k) % replay.threads;
        thread_t *th = &replay.thread[t];
        block_t  *b  = &th->block[th->head & FTQ_INDEX_MASK];

        if (th->held - th->held_wrong == 0 || !b->responded || replay.now < b->commit_at)
            continue;
        *cmt_valid      = 1;
        *cmt_thread     = t;
        *cmt_ftq        = b->ftq;
        *cmt_pc         = (int64_t)(b->pc >> 5) & BLOCK_MASK;
        *cmt_slot_valid = b->commit_valid;
        *cmt_slot_off   = b->slot_off;
        *cmt_taken      = b->taken & b->commit_valid;
        th->head        = ftq_next(th->head);
        th->held--;
        th->fig.commits++;
        replay.progress    = replay.now;
        replay.turn_commit = (t + 1) % replay.threads;
        break;
    }

    /* Request */
    for (k = 0; k < replay.threads; k++) {
        int       t  = (replay.turn_request + k) % replay.threads;
        thread_t *th = &replay.thread[t];
        block_t   shaped;

        if (!can_request(th))
            continue;
        shape(&th->stream, &shaped, th->fetch_pc);
        *req_valid      = 1;
        *req_thread     = t;
        *req_ftq        = th->tail;
        *req_pc         = (int64_t)(th->fetch_pc >> 5) & BLOCK_MASK;
        *req_slot_valid = shaped.slot_valid;
        *req_slot_off   = shaped.slot_off;
        *req_hist_count = th->fetch_count;
        *req_hist_dir   = th->fetch_dir;
        if (replay.ready >> t & 1) {
            accept(th, t, &shaped);
            replay.turn_request = (t + 1) % replay.threads;
        }
        break;
    }

    for (int t = 0; t < replay.threads; t++)
        if (redirects >> t & 1)
            redirect(&replay.thread[t], t);
}

int kx_tg_replay_done(void)
{
    if (!replay.opened || replay.fatal)
        return 1;
    for (int t = 0; t < replay.threads; t++) {
        const thread_t *th = &replay.thread[t];

        if (!th->exhausted || th->wrong || th->held > 0 || th->fifo_size > 0)
            return 0;
    }
    return 1;
}

/* --------------------------------------------------------------------------
 * Report
 * -------------------------------------------------------------------------- */

static double per_thousand(long count, long branches)
{
    return branches > 0 ? 1000.0 * (double)count / (double)branches : 0.0;
}

int kx_tg_replay_report(const char *kernel)
{
    figures_t sum;
    int       failed;
    int       fewer;
    double    reduction;

    memset(&sum, 0, sizeof sum);
    for (int t = 0; t < replay.threads; t++) {
        const figures_t *f = &replay.thread[t].fig;

        sum.branches     += f->branches;
        sum.blocks       += f->blocks;
        sum.tg_miss      += f->tg_miss;
        sum.gshare_miss  += f->gshare_miss;
        sum.wrong_blocks += f->wrong_blocks;
        sum.redirects    += f->redirects;
        sum.commits      += f->commits;
        sum.checks       += f->checks;
        sum.check_fail   += f->check_fail;
        sum.order_fail   += f->order_fail;
    }
    reduction = sum.gshare_miss > 0 ? 100.0 * (double)(sum.gshare_miss - sum.tg_miss) / (double)sum.gshare_miss
                                    : 0.0;
    fewer = sum.branches > 0 && sum.tg_miss < sum.gshare_miss;
    if (!replay.opened)
        sum.order_fail++;
    if (!kx_tg_replay_done())
        sum.order_fail++;

    printf("FIGURE %s threads %d\n", kernel, replay.threads);
    printf("FIGURE %s cycles %" PRId64 "\n", kernel, replay.now + 1);
    printf("FIGURE %s blocks %ld\n", kernel, sum.blocks);
    printf("FIGURE %s commits %ld\n", kernel, sum.commits);
    printf("FIGURE %s branches %ld\n", kernel, sum.branches);
    printf("FIGURE %s tg_mispredicts %ld\n", kernel, sum.tg_miss);
    printf("FIGURE %s tg_mpki %.3f\n", kernel, per_thousand(sum.tg_miss, sum.branches));
    printf("FIGURE %s gshare_mispredicts %ld\n", kernel, sum.gshare_miss);
    printf("FIGURE %s gshare_mpki %.3f\n", kernel, per_thousand(sum.gshare_miss, sum.branches));
    printf("FIGURE %s reduction_pct %.2f\n", kernel, reduction);
    printf("FIGURE %s wrong_path_blocks %ld\n", kernel, sum.wrong_blocks);
    printf("FIGURE %s redirects %ld\n", kernel, sum.redirects);
    printf("FIGURE %s history_checks %ld\n", kernel, sum.checks);
    printf("FIGURE %s history_failures %ld\n", kernel, sum.check_fail);
    printf("FIGURE %s order_failures %ld\n", kernel, sum.order_fail);
    printf("FIGURE %s target_fewer_than_gshare %s\n", kernel, fewer ? "met" : "missed");
    fflush(stdout);

    failed = (int)(sum.check_fail + sum.order_fail) + !fewer;
    return failed;
}
