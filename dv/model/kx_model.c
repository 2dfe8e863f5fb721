/* ==========================================================================
 * kx_model.c : Kalix-LP transaction-level reference model
 * ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kx_model.h"

/* --------------------------------------------------------------------------
 * Constants
 * -------------------------------------------------------------------------- */

#define KX_WAYS           4
#define KX_THREADS        2
#define KX_COUNT_MAX      16383
#define KX_CONF_FULL      7
#define KX_AGE_MAX        7
#define KX_AGE_ALLOC      3
#define KX_TAG_W          12
#define KX_PC_MSB         38
#define KX_BLK_W          34
#define KX_USEFUL_MIN     (-128)
#define KX_USEFUL_MAX     127
#define KX_ORPHAN_MAX     255

#define KX_REG_ID         0x00
#define KX_REG_CTRL       0x01
#define KX_REG_QUOTA      0x02
#define KX_REG_TOKEN      0x03
#define KX_REG_DOMAIN     0x04
#define KX_REG_STATUS     0x05
#define KX_REG_USEFUL     0x06
#define KX_REG_OCCUPANCY  0x07
#define KX_REG_OVR_CNT0   0x08
#define KX_REG_OVR_CNT1   0x09
#define KX_REG_OVR_OK0    0x0A
#define KX_REG_OVR_OK1    0x0B
#define KX_REG_DBG_INDEX  0x0C
#define KX_REG_DBG_ENTRY  0x0D
#define KX_REG_DBG_TRIP   0x0E
#define KX_REG_DBG_COUNT  0x0F

#define KX_ID_VALUE       0x4B580100u
#define KX_CTRL_RESET     0x0000003Fu
#define KX_CTRL_MASK      0x0000003Fu
#define KX_QUOTA_RESET    0x00000422u
#define KX_QUOTA_MASK     0x00000777u
#define KX_TOKEN_RESET    0x00000804u
#define KX_TOKEN_MASK     0x0000FF0Fu
#define KX_DOMAIN_RESET   0x00000000u
#define KX_DOMAIN_MASK    0x000000FFu
#define KX_DBG_ENTRY_ALL  0x1777FFF7u
#define KX_DBG_ENTRY_BARE 0x10000001u
#define KX_DBG_TRIP_ALL   0x00003FFFu
#define KX_DBG_COUNT_ALL  0x3FFF3FFFu

/* --------------------------------------------------------------------------
 * State
 * -------------------------------------------------------------------------- */

typedef struct {
    int valid;
    int thread;
    int domain;
    int tag;
    int dir;
    int trip;
    int conf;
    int age;
    int gen;
    int spec;
    int commit;
} kx_entry_t;

typedef struct {
    int ftq;
    int slot;
    int entry;
    int gen;
    int old;
    int loop_dir;
    int main_dir;
    int overrode;
    int confident;
    int domain;
    int dead;
    int final_dir;
    int pending;
} kx_record_t;

typedef struct {
    kx_record_t *ring;
    int          head;
    int          count;
} kx_log_t;

typedef struct {
    int          ready;
    int          sets;
    int          set_w;
    int          ftq_depth;
    int          index_w;
    int          log_depth;

    kx_entry_t  *entries;
    kx_log_t     logs[KX_THREADS];
    int         *block_domain[KX_THREADS];

    uint32_t     ctrl;
    uint32_t     quota;
    uint32_t     token;
    uint32_t     domain;
    uint32_t     ovr_cnt[KX_THREADS];
    uint32_t     ovr_ok[KX_THREADS];
    int          orphan;
    uint32_t     dbg_index;

    /* Debug snapshot, with the bits that the specification defines */
    uint32_t     dbg_entry;
    uint32_t     dbg_trip;
    uint32_t     dbg_count;
    uint32_t     dbg_entry_defined;
    uint32_t     dbg_trip_defined;
    uint32_t     dbg_count_defined;

    int          useful[KX_THREADS];
    int          tokens[KX_THREADS];
    int          refill[KX_THREADS];

    int          log_full_warned;
} kx_state_t;

static kx_state_t kx;

/* --------------------------------------------------------------------------
 * Life cycle
 * -------------------------------------------------------------------------- */

static void release(void)
{
    int t;

    free(kx.entries);
    kx.entries = NULL;
    for (t = 0; t < KX_THREADS; t++) {
        free(kx.logs[t].ring);
        free(kx.block_domain[t]);
        kx.logs[t].ring     = NULL;
        kx.block_domain[t]  = NULL;
    }
    kx.ready = 0;
}

void kx_model_init(int sets, int ftq_depth, int log_depth)
{
    int t;

    release();

    if (sets < 1)
        sets = 64;
    if (ftq_depth < 1)
        ftq_depth = 48;
    if (log_depth < 1)
        log_depth = 2 * ftq_depth;

    kx.sets      = sets;
    kx.ftq_depth = ftq_depth;
    kx.log_depth = log_depth;

    kx.set_w = 0;
    while ((1 << kx.set_w) < sets)
        kx.set_w++;

    /* The index field is wide enough for FTQ_DEPTH - 1, never narrower than
     * one bit, and the wrap bit sits directly above it. */
    kx.index_w = 1;
    while ((1 << kx.index_w) < ftq_depth)
        kx.index_w++;

    kx.entries = (kx_entry_t *)calloc((size_t)(sets * KX_WAYS),
                                      sizeof(kx_entry_t));
    for (t = 0; t < KX_THREADS; t++) {
        kx.logs[t].ring = (kx_record_t *)calloc((size_t)log_depth,
                                                sizeof(kx_record_t));
        kx.block_domain[t] = (int *)calloc((size_t)ftq_depth, sizeof(int));
    }
    if (kx.entries == NULL || kx.logs[0].ring == NULL ||
        kx.logs[1].ring == NULL || kx.block_domain[0] == NULL ||
        kx.block_domain[1] == NULL) {
        fprintf(stderr, "kx_model: out of memory\n");
        abort();
    }

    kx.ready = 1;
    kx_model_reset();
}

static void ensure_ready(void)
{
    if (!kx.ready)
        kx_model_init(64, 48, 96);
}

void kx_model_reset(void)
{
    int t;

    ensure_ready();

    memset(kx.entries, 0,
           (size_t)(kx.sets * KX_WAYS) * sizeof(kx_entry_t));
    for (t = 0; t < KX_THREADS; t++) {
        kx.logs[t].head  = 0;
        kx.logs[t].count = 0;
        memset(kx.block_domain[t], 0, (size_t)kx.ftq_depth * sizeof(int));
        kx.ovr_cnt[t] = 0;
        kx.ovr_ok[t]  = 0;
        kx.useful[t]  = 0;
        kx.refill[t]  = 0;
    }

    kx.ctrl   = KX_CTRL_RESET;
    kx.quota  = KX_QUOTA_RESET;
    kx.token  = KX_TOKEN_RESET;
    kx.domain = KX_DOMAIN_RESET;
    kx.orphan = 0;

    kx.dbg_index         = 0;
    kx.dbg_entry         = 0;
    kx.dbg_trip          = 0;
    kx.dbg_count         = 0;
    kx.dbg_entry_defined = 0xFFFFFFFFu;
    kx.dbg_trip_defined  = 0xFFFFFFFFu;
    kx.dbg_count_defined = 0xFFFFFFFFu;

    for (t = 0; t < KX_THREADS; t++)
        kx.tokens[t] = (int)(kx.token & 0xFu);

    kx.log_full_warned = 0;
}

/* --------------------------------------------------------------------------
 * Formats
 * -------------------------------------------------------------------------- */

static int fold_set(uint64_t pc)
{
    int set = 0;
    int i;

    if (kx.set_w == 0)
        return 0;
    for (i = 2; i <= KX_PC_MSB; i++)
        if ((pc >> i) & 1u)
            set ^= 1 << ((i - 2) % kx.set_w);
    return set;
}

static int fold_tag(uint64_t pc)
{
    int tag = 0;
    int i;

    for (i = 8; i <= KX_PC_MSB; i++)
        if ((pc >> i) & 1u)
            tag ^= 1 << ((i - 8) % KX_TAG_W);
    return tag;
}

static int ptr_mask(void)
{
    return (1 << (kx.index_w + 1)) - 1;
}

static int ptr_index(int ftq)
{
    return (ftq & ((1 << kx.index_w) - 1)) % kx.ftq_depth;
}

static int ptr_pos(int ftq)
{
    return ptr_index(ftq) + kx.ftq_depth * ((ftq >> kx.index_w) & 1);
}

static int ptr_younger(int a, int b)
{
    int span = 2 * kx.ftq_depth;
    int diff = ((ptr_pos(a) - ptr_pos(b)) % span + span) % span;

    return diff >= 1 && diff <= kx.ftq_depth;
}

static int point_younger(int a, int slot_a, int b, int slot_b)
{
    if (ptr_younger(a, b))
        return 1;
    return ptr_pos(a) == ptr_pos(b) && slot_a == 1 && slot_b == 0;
}

static int point_equal(int a, int slot_a, int b, int slot_b)
{
    return ptr_pos(a) == ptr_pos(b) && slot_a == slot_b;
}

/* Advance by direction dir of an entry whose loop continues in loop_dir */
static int adv(int count, int dir, int loop_dir)
{
    if (dir != loop_dir)
        return 0;
    return count < KX_COUNT_MAX ? count + 1 : KX_COUNT_MAX;
}

/* --------------------------------------------------------------------------
 * Logs
 * -------------------------------------------------------------------------- */

static kx_record_t *log_at(int thread, int position)
{
    kx_log_t *log = &kx.logs[thread];

    return &log->ring[(log->head + position) % kx.log_depth];
}

static kx_record_t *log_oldest(int thread)
{
    return kx.logs[thread].count > 0 ? log_at(thread, 0) : NULL;
}

static kx_record_t *log_youngest(int thread)
{
    int count = kx.logs[thread].count;

    return count > 0 ? log_at(thread, count - 1) : NULL;
}

static void log_pop_oldest(int thread)
{
    kx_log_t *log = &kx.logs[thread];

    log->head = (log->head + 1) % kx.log_depth;
    log->count--;
}

static void log_pop_youngest(int thread)
{
    kx.logs[thread].count--;
}

static int record_live(const kx_record_t *record)
{
    return !record->dead && record->gen == kx.entries[record->entry].gen;
}

static void kill_entry_records(int entry)
{
    int t;
    int i;

    for (t = 0; t < KX_THREADS; t++)
        for (i = 0; i < kx.logs[t].count; i++)
            if (log_at(t, i)->entry == entry)
                log_at(t, i)->dead = 1;
}

/* --------------------------------------------------------------------------
 * Table
 * -------------------------------------------------------------------------- */

static int lookup(int set, int thread, int domain, int tag)
{
    int way;

    for (way = 0; way < KX_WAYS; way++) {
        const kx_entry_t *e = &kx.entries[set * KX_WAYS + way];

        if (e->valid && e->thread == thread && e->domain == domain &&
            e->tag == tag)
            return set * KX_WAYS + way;
    }
    return -1;
}

static void invalidate(int entry)
{
    kx.entries[entry].valid = 0;
    kx.entries[entry].gen ^= 1;
}

static int effective_quota(uint32_t ctrl, uint32_t quota, int thread)
{
    int other_active = (int)((ctrl >> (4 + (1 - thread))) & 1u);
    int q            = (int)((quota >> (4 * thread)) & 7u);

    if (!other_active)
        return KX_WAYS;
    return q < KX_WAYS ? q : KX_WAYS;
}

/* --------------------------------------------------------------------------
 * Allocation
 * -------------------------------------------------------------------------- */

/* Returns 1 when a token was taken; *entry_out is the allocated entry or -1. */
static int allocation_attempt(int thread, int domain, int set, int tag,
                              const int quota[KX_THREADS], int *entry_out)
{
    int other = 1 - thread;
    int held[KX_THREADS];
    int candidate[KX_WAYS];
    int chosen = -1;
    int way;

    *entry_out = -1;
    if (kx.tokens[thread] == 0)
        return 0;
    kx.tokens[thread]--;

    /* Candidate ways */
    held[0] = 0;
    held[1] = 0;
    for (way = 0; way < KX_WAYS; way++) {
        const kx_entry_t *e = &kx.entries[set * KX_WAYS + way];

        if (e->valid)
            held[e->thread]++;
    }
    for (way = 0; way < KX_WAYS; way++) {
        const kx_entry_t *e = &kx.entries[set * KX_WAYS + way];

        if (held[thread] < quota[thread])
            candidate[way] = !e->valid || e->thread == thread ||
                             (e->thread == other &&
                              held[other] > quota[other]);
        else
            candidate[way] = e->valid && e->thread == thread;
    }

    /* Victim choice */
    for (way = 0; way < KX_WAYS && chosen < 0; way++)
        if (candidate[way] && !kx.entries[set * KX_WAYS + way].valid)
            chosen = way;
    for (way = 0; way < KX_WAYS && chosen < 0; way++)
        if (candidate[way] && kx.entries[set * KX_WAYS + way].age == 0)
            chosen = way;

    if (chosen < 0) {
        for (way = 0; way < KX_WAYS; way++)
            if (candidate[way])
                kx.entries[set * KX_WAYS + way].age--;
        return 1;
    }

    /* Entry write */
    {
        int         entry = set * KX_WAYS + chosen;
        kx_entry_t *e     = &kx.entries[entry];

        kill_entry_records(entry);
        e->gen ^= 1;
        e->valid  = 1;
        e->thread = thread;
        e->domain = domain;
        e->tag    = tag;
        e->dir    = 1;
        e->trip   = 0;
        e->conf   = 0;
        e->age    = KX_AGE_ALLOC;
        e->spec   = 0;
        e->commit = 0;
        *entry_out = entry;
    }
    return 1;
}

/* --------------------------------------------------------------------------
 * Flush
 * -------------------------------------------------------------------------- */

void kx_model_flush(int kind, int thread, int domain)
{
    int entry;
    int t;
    int i;

    ensure_ready();
    thread &= 1;
    domain &= 0xF;
    if (kind < 0 || kind > 2)
        return;

    /* Entries */
    for (entry = 0; entry < kx.sets * KX_WAYS; entry++) {
        const kx_entry_t *e = &kx.entries[entry];
        int match;

        if (!e->valid)
            continue;
        match = kind == 2 || (kind == 0 && e->thread == thread) ||
                (kind == 1 && e->domain == domain);
        if (match)
            invalidate(entry);
    }

    /* Records */
    for (t = 0; t < KX_THREADS; t++)
        for (i = 0; i < kx.logs[t].count; i++) {
            kx_record_t *r = log_at(t, i);

            if (kind == 2 || (kind == 0 && t == thread) ||
                (kind == 1 && r->domain == domain))
                r->dead = 1;
        }
}

/* --------------------------------------------------------------------------
 * Prediction
 * -------------------------------------------------------------------------- */

void kx_model_predict(int thread, int ftq, uint64_t blk, int slot_valid,
                      int slot_off, int main_dir, int main_conf,
                      int *hit, int *override_, int *loop_dir)
{
    int      t;
    int      domain;
    int      enable;
    int      override_enable;
    int      conf_limit;
    int      slot0_present;
    int      slot0_final = 0;
    int      slot0_entry = -1;
    int      slot0_count = 0;
    int      slot;
    uint64_t block_pc;

    ensure_ready();
    t               = thread & 1;
    ftq            &= ptr_mask();
    domain          = (int)((kx.domain >> (4 * t)) & 0xFu);
    enable          = (int)(kx.ctrl & 1u);
    override_enable = (int)((kx.ctrl >> (1 + t)) & 1u);
    conf_limit      = (int)((kx.quota >> 8) & 7u);
    slot0_present   = slot_valid & 1;
    block_pc        = (blk & ((1ull << KX_BLK_W) - 1)) << 5;

    *hit       = 0;
    *override_ = 0;
    *loop_dir  = 0;

    kx.block_domain[t][ptr_index(ftq)] = domain;

    for (slot = 0; slot < 2; slot++) {
        int         present = (slot_valid >> slot) & 1;
        int         live;
        int         slot_main_dir  = (main_dir >> slot) & 1;
        int         slot_main_conf = (main_conf >> (2 * slot)) & 3;
        int         final_dir      = slot_main_dir;
        int         entry          = -1;
        uint64_t    pc;

        if (!present)
            continue;
        if (slot == 0)
            live = 1;
        else
            live = !slot0_present || !slot0_final;

        pc = block_pc | ((uint64_t)((slot_off >> (4 * slot)) & 0xF) << 1);
        if (enable)
            entry = lookup(fold_set(pc), t, domain, fold_tag(pc));

        if (entry >= 0) {
            kx_entry_t *e     = &kx.entries[entry];
            int         count = e->spec;
            int         dir;
            int         ovr   = e->conf == KX_CONF_FULL &&
                                kx.useful[t] >= 0 && override_enable &&
                                slot_main_conf < conf_limit;

            /* Slot 1 on slot 0's entry sees the count that a not-taken
             * slot 0 leaves, whatever slot 0's final direction. */
            if (slot == 1 && entry == slot0_entry)
                count = adv(slot0_count, 0, e->dir);
            dir = count == e->trip ? !e->dir : e->dir;

            final_dir = ovr ? dir : slot_main_dir;

            *hit      |= 1 << slot;
            *override_ |= ovr << slot;
            *loop_dir |= dir << slot;

            if (slot == 0) {
                slot0_entry = entry;
                slot0_count = count;
            }

            /* Record and bump, for a live slot only */
            if (live && kx.logs[t].count < kx.log_depth) {
                kx_record_t *r;

                kx.logs[t].count++;
                r = log_youngest(t);
                r->ftq       = ftq;
                r->slot      = slot;
                r->entry     = entry;
                r->gen       = e->gen;
                r->old       = count;
                r->loop_dir  = dir;
                r->main_dir  = slot_main_dir;
                r->overrode  = ovr;
                r->confident = e->conf == KX_CONF_FULL;
                r->domain    = domain;
                r->dead      = 0;
                r->final_dir = final_dir;
                r->pending   = 1;
                e->spec = adv(count, final_dir, e->dir);
            } else if (live && !kx.log_full_warned) {
                /* Ready would have been low, so the testbench broke the
                 * handshake. The record is dropped and the count kept. */
                fprintf(stderr, "kx_model: prediction into a full log of "
                                "thread %d\n", t);
                kx.log_full_warned = 1;
            }
        }

        if (slot == 0)
            slot0_final = final_dir;
    }
}

/* --------------------------------------------------------------------------
 * Response delivery
 * -------------------------------------------------------------------------- */

/* Records of a block stay out of reach of commits until its response has
 * been delivered, because a commit accepted in or before that cycle finds
 * no record (section 12). They are the youngest records of the thread. */
void kx_model_deliver(int thread, int ftq)
{
    int t;
    int i;

    ensure_ready();
    t    = thread & 1;
    ftq &= ptr_mask();
    for (i = kx.logs[t].count - 1; i >= 0; i--) {
        kx_record_t *r = log_at(t, i);

        if (!r->pending)
            break;
        if (ptr_pos(r->ftq) == ptr_pos(ftq))
            r->pending = 0;
    }
}

/* A squashed request appends no record and changes no count (section 5.3).
 * A legal redirect has removed its records already; one that names an
 * undelivered block leaves them, so they are undone here. */
void kx_model_squash(int thread, int ftq)
{
    int          t;
    kx_record_t *r;

    ensure_ready();
    t    = thread & 1;
    ftq &= ptr_mask();
    while ((r = log_youngest(t)) != NULL && r->pending &&
           ptr_pos(r->ftq) == ptr_pos(ftq)) {
        if (record_live(r))
            kx.entries[r->entry].spec = r->old;
        log_pop_youngest(t);
    }
}

/* --------------------------------------------------------------------------
 * Redirect
 * -------------------------------------------------------------------------- */

void kx_model_redirect(int thread, int ftq, int slot, int mispredict,
                       int taken)
{
    int          t;
    kx_record_t *r;

    ensure_ready();
    t     = thread & 1;
    ftq  &= ptr_mask();
    slot &= 1;

    /* Rewind youngest first */
    while ((r = log_youngest(t)) != NULL &&
           point_younger(r->ftq, r->slot, ftq, slot)) {
        if (record_live(r))
            kx.entries[r->entry].spec = r->old;
        log_pop_youngest(t);
    }

    /* Correction at the point */
    r = log_youngest(t);
    if (mispredict && r != NULL && point_equal(r->ftq, r->slot, ftq, slot) &&
        record_live(r)) {
        kx.entries[r->entry].spec = adv(r->old, taken & 1,
                                        kx.entries[r->entry].dir);
        r->final_dir = taken & 1;
    }
}

/* --------------------------------------------------------------------------
 * Commit
 * -------------------------------------------------------------------------- */

void kx_model_commit(int thread, int ftq, int slot, uint64_t pc, int taken,
                     int backward, int main_dir,
                     int *retire, int *orphan, int *live, int *entry,
                     int *count, int *inval, int *invert, int *attempt,
                     int *alloc, int *alloc_entry)
{
    int          t;
    int          domain;
    int          train_enable;
    int          quota[KX_THREADS];
    int          refill_limit;
    int          depth;
    int          set;
    int          tag;
    int          retired = 0;
    kx_record_t  record;
    kx_record_t *oldest;
    uint64_t     branch_pc;

    ensure_ready();
    t         = thread & 1;
    ftq      &= ptr_mask();
    slot     &= 1;
    taken    &= 1;
    main_dir &= 1;
    backward &= 1;
    branch_pc = (pc & ((1ull << KX_PC_MSB) - 1)) << 1;
    set       = fold_set(branch_pc);
    tag       = fold_tag(branch_pc);
    domain    = kx.block_domain[t][ptr_index(ftq)];

    /* Fields captured at acceptance */
    train_enable = (int)((kx.ctrl >> 3) & 1u);
    quota[0]     = effective_quota(kx.ctrl, kx.quota, 0);
    quota[1]     = effective_quota(kx.ctrl, kx.quota, 1);
    depth        = (int)(kx.token & 0xFu);
    refill_limit = (int)((kx.token >> 8) & 0xFFu);
    if (refill_limit == 0)
        refill_limit = 1;

    *retire      = 0;
    *orphan      = 0;
    *live        = 0;
    *entry       = 0;
    *count       = 0;
    *inval       = 0;
    *invert      = 0;
    *attempt     = 0;
    *alloc       = 0;
    *alloc_entry = 0;

    /* Step 1, retire */
    memset(&record, 0, sizeof(record));
    oldest = log_oldest(t);
    if (oldest != NULL && oldest->pending)
        oldest = NULL;
    if (oldest != NULL) {
        if (point_equal(oldest->ftq, oldest->slot, ftq, slot)) {
            record  = *oldest;
            retired = 1;
            log_pop_oldest(t);
            *retire = 1;
            *entry  = record.entry;
        } else if (point_younger(ftq, slot, oldest->ftq, oldest->slot)) {
            log_pop_oldest(t);
            if (kx.orphan < KX_ORPHAN_MAX)
                kx.orphan++;
            *orphan = 1;
        }
    }

    /* Step 2, usefulness and counters */
    if (retired) {
        int correct = record.loop_dir == taken;

        if (record.confident && record.loop_dir != record.main_dir) {
            if (correct && kx.useful[t] < KX_USEFUL_MAX)
                kx.useful[t]++;
            if (!correct && kx.useful[t] > KX_USEFUL_MIN)
                kx.useful[t]--;
        }
        if (record.overrode) {
            kx.ovr_cnt[t]++;
            if (correct)
                kx.ovr_ok[t]++;
        }
    }

    /* Step 3, learning */
    if (retired && record_live(&record) && record.entry / KX_WAYS == set) {
        kx_entry_t *e = &kx.entries[record.entry];
        int         c = e->commit;

        *live = 1;
        if (taken == e->dir && c == KX_COUNT_MAX) {
            kill_entry_records(record.entry);
            invalidate(record.entry);
            *inval = 1;
        } else if (taken == e->dir) {
            e->commit = c + 1;
            if (e->conf != 0 && c + 1 > e->trip)
                e->conf = 0;
        } else if (c == 0) {
            kill_entry_records(record.entry);
            e->gen ^= 1;
            e->dir ^= 1;
            e->trip   = 0;
            e->conf   = 0;
            e->spec   = 1;
            e->commit = 1;
            *invert = 1;
        } else if (c == e->trip) {
            if (e->conf < KX_CONF_FULL)
                e->conf++;
            e->commit = 0;
        } else {
            e->trip   = c;
            e->conf   = 0;
            e->commit = 0;
        }

        if (!*inval && record.overrode && record.loop_dir == taken &&
            record.main_dir != taken && e->age < KX_AGE_MAX)
            e->age++;

        *count = e->commit;
    }

    /* Step 4, allocation, never beside an overflow or an inversion */
    if (backward && main_dir != taken && train_enable && !*inval && !*invert &&
        lookup(set, t, domain, tag) < 0) {
        int victim;

        *attempt = allocation_attempt(t, domain, set, tag, quota, &victim);
        if (victim >= 0) {
            *alloc       = 1;
            *alloc_entry = victim;
        }
    }

    /* Step 5, refill */
    kx.refill[t]++;
    if (kx.refill[t] >= refill_limit) {
        kx.refill[t] = 0;
        if (kx.tokens[t] < depth)
            kx.tokens[t]++;
    }
}

/* --------------------------------------------------------------------------
 * Registers
 * -------------------------------------------------------------------------- */

/* Every thread whose ACTIVE bit the write clears, or whose effective quota
 * it lowers, is flushed as by a flush of kind thread. The flush belongs to
 * the next cycle, ahead of its other transactions, and nothing can come
 * between, so it is applied here. */
static void mode_change(uint32_t old_ctrl, uint32_t old_quota)
{
    int flush[KX_THREADS];
    int t;

    for (t = 0; t < KX_THREADS; t++) {
        int idle    = ((old_ctrl >> (4 + t)) & 1u) &&
                      !((kx.ctrl >> (4 + t)) & 1u);
        int lowered = effective_quota(kx.ctrl, kx.quota, t) <
                      effective_quota(old_ctrl, old_quota, t);

        flush[t] = idle || lowered;
    }
    for (t = 0; t < KX_THREADS; t++)
        if (flush[t])
            kx_model_flush(0, t, 0);
}

static uint32_t entry_mask(void)
{
    return (uint32_t)(kx.sets * KX_WAYS - 1) & 0xFFu;
}

static uint32_t merge_bytes(uint32_t old, uint32_t data, int strb,
                            uint32_t mask)
{
    uint32_t bytes = 0;
    int      i;

    for (i = 0; i < 4; i++)
        if ((strb >> i) & 1)
            bytes |= 0xFFu << (8 * i);
    return ((old & ~bytes) | (data & bytes)) & mask;
}

void kx_model_reg_write(int addr, uint32_t data, int strb)
{
    int      any_strobe = (strb & 0xF) != 0;
    uint32_t old_ctrl;
    uint32_t old_quota;
    int      t;

    ensure_ready();
    old_ctrl  = kx.ctrl;
    old_quota = kx.quota;
    switch ((addr & 0xFFF) >> 2) {
    case KX_REG_CTRL:
        kx.ctrl = merge_bytes(kx.ctrl, data, strb, KX_CTRL_MASK);
        mode_change(old_ctrl, old_quota);
        break;
    case KX_REG_QUOTA:
        kx.quota = merge_bytes(kx.quota, data, strb, KX_QUOTA_MASK);
        mode_change(old_ctrl, old_quota);
        break;
    case KX_REG_TOKEN:
        kx.token = merge_bytes(kx.token, data, strb, KX_TOKEN_MASK);
        for (t = 0; t < KX_THREADS && any_strobe; t++) {
            kx.tokens[t] = (int)(kx.token & 0xFu);
            kx.refill[t] = 0;
        }
        break;
    case KX_REG_DOMAIN:
        kx.domain = merge_bytes(kx.domain, data, strb, KX_DOMAIN_MASK);
        break;
    case KX_REG_OVR_CNT0:
        if (any_strobe)
            kx.ovr_cnt[0] = 0;
        break;
    case KX_REG_OVR_CNT1:
        if (any_strobe)
            kx.ovr_cnt[1] = 0;
        break;
    case KX_REG_OVR_OK0:
        if (any_strobe)
            kx.ovr_ok[0] = 0;
        break;
    case KX_REG_OVR_OK1:
        if (any_strobe)
            kx.ovr_ok[1] = 0;
        break;
    case KX_REG_DBG_INDEX:
        kx.dbg_index = merge_bytes(kx.dbg_index, data, strb, entry_mask());
        break;
    default:
        break;
    }
}

static uint32_t occupancy(int thread)
{
    uint32_t held = 0;
    int      entry;

    for (entry = 0; entry < kx.sets * KX_WAYS; entry++)
        if (kx.entries[entry].valid && kx.entries[entry].thread == thread)
            held++;
    return held;
}

uint32_t kx_model_reg_read(int addr)
{
    ensure_ready();
    switch ((addr & 0xFFF) >> 2) {
    case KX_REG_ID:        return KX_ID_VALUE;
    case KX_REG_CTRL:      return kx.ctrl;
    case KX_REG_QUOTA:     return kx.quota;
    case KX_REG_TOKEN:     return kx.token;
    case KX_REG_DOMAIN:    return kx.domain;
    case KX_REG_STATUS:    return (uint32_t)kx.orphan << 24;
    case KX_REG_USEFUL:    return ((uint32_t)kx.useful[0] & 0xFFu) |
                                  (((uint32_t)kx.useful[1] & 0xFFu) << 8);
    case KX_REG_OCCUPANCY: return (occupancy(0) & 0x1FFu) |
                                  ((occupancy(1) & 0x1FFu) << 16);
    case KX_REG_OVR_CNT0:  return kx.ovr_cnt[0];
    case KX_REG_OVR_CNT1:  return kx.ovr_cnt[1];
    case KX_REG_OVR_OK0:   return kx.ovr_ok[0];
    case KX_REG_OVR_OK1:   return kx.ovr_ok[1];
    case KX_REG_DBG_INDEX: return kx.dbg_index;
    case KX_REG_DBG_ENTRY: return kx.dbg_entry;
    case KX_REG_DBG_TRIP:  return kx.dbg_trip;
    case KX_REG_DBG_COUNT: return kx.dbg_count;
    default:               return 0;
    }
}

uint32_t kx_model_reg_defined(int addr)
{
    ensure_ready();
    switch ((addr & 0xFFF) >> 2) {
    case KX_REG_STATUS:    return 0xFF000000u;
    case KX_REG_DBG_ENTRY: return kx.dbg_entry_defined;
    case KX_REG_DBG_TRIP:  return kx.dbg_trip_defined;
    case KX_REG_DBG_COUNT: return kx.dbg_count_defined;
    default:               return 0xFFFFFFFFu;
    }
}

/* Only VALID and GEN of an invalid entry are defined, so the other bits of
 * its snapshot are held at 0 and masked out. */
uint32_t kx_model_debug_read(void)
{
    const kx_entry_t *e;

    ensure_ready();
    e = &kx.entries[kx.dbg_index % (uint32_t)(kx.sets * KX_WAYS)];
    if (e->valid) {
        kx.dbg_entry = 1u | ((uint32_t)e->thread << 1) |
                       ((uint32_t)e->dir << 2) | ((uint32_t)e->domain << 4) |
                       ((uint32_t)e->tag << 8) | ((uint32_t)e->conf << 20) |
                       ((uint32_t)e->age << 24) | ((uint32_t)e->gen << 28);
        kx.dbg_trip  = (uint32_t)e->trip;
        kx.dbg_count = (uint32_t)e->spec | ((uint32_t)e->commit << 16);
        kx.dbg_entry_defined = KX_DBG_ENTRY_ALL;
        kx.dbg_trip_defined  = KX_DBG_TRIP_ALL;
        kx.dbg_count_defined = KX_DBG_COUNT_ALL;
    } else {
        kx.dbg_entry = (uint32_t)e->gen << 28;
        kx.dbg_trip  = 0;
        kx.dbg_count = 0;
        kx.dbg_entry_defined = KX_DBG_ENTRY_BARE;
        kx.dbg_trip_defined  = 0;
        kx.dbg_count_defined = 0;
    }
    return kx.dbg_entry;
}

/* --------------------------------------------------------------------------
 * Queries
 * -------------------------------------------------------------------------- */

void kx_model_get_entry(int entry, int *valid, int *thread, int *domain,
                        int *tag, int *trip, int *conf, int *age, int *gen,
                        int *spec, int *commit)
{
    const kx_entry_t *e;

    ensure_ready();
    if (entry < 0 || entry >= kx.sets * KX_WAYS) {
        *valid  = 0;
        *thread = 0;
        *domain = 0;
        *tag    = 0;
        *trip   = 0;
        *conf   = 0;
        *age    = 0;
        *gen    = 0;
        *spec   = 0;
        *commit = 0;
        return;
    }
    e = &kx.entries[entry];
    *valid  = e->valid;
    *thread = e->thread;
    *domain = e->domain;
    *tag    = e->tag;
    *trip   = e->trip;
    *conf   = e->conf;
    *age    = e->age;
    *gen    = e->gen;
    *spec   = e->spec;
    *commit = e->commit;
}

int kx_model_entry_dir(int entry)
{
    ensure_ready();
    if (entry < 0 || entry >= kx.sets * KX_WAYS)
        return 0;
    return kx.entries[entry].dir;
}

int kx_model_log_occupancy(int thread)
{
    ensure_ready();
    return kx.logs[thread & 1].count;
}

int kx_model_useful(int thread)
{
    ensure_ready();
    return kx.useful[thread & 1];
}

int kx_model_tokens(int thread)
{
    ensure_ready();
    return kx.tokens[thread & 1];
}
