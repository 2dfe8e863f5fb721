/* ==========================================================================
 * kx_tg_model.c : Kalix-TG transaction-level reference model
 * ========================================================================== */

#include <string.h>

#include "kx_tg_model.h"

/* --------------------------------------------------------------------------
 * Sizes and codes
 * -------------------------------------------------------------------------- */

#define THREADS          2
#define SLOTS            2
#define TABLES           4
#define PROVIDERS        5
#define TAG_W            12
#define FU_W             11
#define CTR_MAX          7
#define BASE_MAX         3
#define USE_ALT_MAX      15
#define USE_ALT_MIN      8
#define USE_ALT_RESET    8
#define BASE_RESET       1
#define BLOCK_W          34
#define OFF_W            4
#define FTQ_W            7
#define FTQ_INDICES      64
#define COMMIT_DELAY     3
#define BLOCKS_PER_INDEX 4

#define MAX_BASE_W       16
#define MAX_IDX_W        12
#define MAX_HIST_W       12

#define ID_VALUE         0x4B540100u

/* Per-thread counters, in register order */
#define CNT_PRED         0
#define CNT_ALT          1
#define CNT_TRAIN        2
#define CNT_MISP         3
#define CNT_ALLOC        4
#define CNT_FAIL         5
#define CNT_RDR          6
#define THREAD_CNTS      7

/* Protocol error bits */
#define ERR_HIST_COUNT   0
#define ERR_REQ_INDEX    1
#define ERR_REQ_LIVE     2
#define ERR_RDR_POINT    3
#define ERR_CMT_RECORD   4
#define ERR_CMT_FIELDS   5
#define ERR_SLOT_OFF     6

/* --------------------------------------------------------------------------
 * State
 * -------------------------------------------------------------------------- */

typedef struct {
    uint16_t tag;
    uint8_t  valid;
    uint8_t  ctr;
    uint8_t  useful;
    uint8_t  gen;
} entry_t;

typedef struct {
    int provider;
    int gen;
    int new_entry;
    int alt;
    int pdir;
    int adir;
} slot_meta_t;

typedef struct {
    int         valid;
    slot_meta_t slot[SLOTS];
    uint32_t    fold_index[TABLES];
    uint32_t    fold_tag[TABLES];
} record_t;

typedef struct {
    uint32_t fi[TABLES];
    uint32_t ft[TABLES];
    uint32_t fu[TABLES];
} folds_t;

typedef struct {
    uint8_t bit[1 << MAX_HIST_W];
    int     head;
    folds_t folds;
    int     checkpoint[FTQ_INDICES];
} history_t;

typedef struct {
    int      valid;
    int      thread;
    int      ftq;
    int      slot_valid;
    uint64_t seq;
    record_t look;
    int      dir[SLOTS];
    int      conf[SLOTS];
} lookup_t;

typedef struct {
    int      valid;
    int      thread;
    int64_t  pc;
    int      slot_off;
    int      taken;
    int      train;
    record_t record;
} commit_t;

/* Blocks are tracked only to flag protocol errors. Every outcome follows
 * from the state above, whatever this bookkeeping concludes. */
typedef struct {
    uint64_t seq;
    int64_t  pc;
    int      slot_valid;
    int      slot_off;
    int64_t  rsp_cycle;
    int      squashed;
    int      dead;
    int      committed;
} block_t;

typedef struct {
    block_t  block[BLOCKS_PER_INDEX];
    int      count;
    int      has_owner;
    uint64_t record_owner;
} index_track_t;

static struct {
    int           ftq_depth;
    int           base_w;
    int           idx_w;
    int           hist_w;
    int           len[TABLES];

    /* Tables */
    entry_t       entry[TABLES][SLOTS][1 << MAX_IDX_W];
    uint8_t       base[1 << MAX_BASE_W];
    int           use_alt[THREADS];

    /* Histories and records */
    history_t     hist[THREADS];
    folds_t       last_folds[THREADS];
    record_t      record[THREADS][FTQ_INDICES];

    /* Lookups by age (0 accepted one cycle ago) and commits by age */
    lookup_t      stage[2];
    commit_t      commit[COMMIT_DELAY];

    /* Stall and repair cycles, bit k for cycle now + k */
    unsigned      stall_bits;
    unsigned      repair_bits[THREADS];

    /* Registers */
    int           en;
    uint32_t      prov_count[PROVIDERS];
    uint32_t      count[THREADS][THREAD_CNTS];

    /* Control */
    int           in_reset;
    int64_t       now;
    uint64_t      seq;
    int           protocol;
    index_track_t track[THREADS][FTQ_INDICES];
    history_t     scratch;
} m;

/* --------------------------------------------------------------------------
 * Helpers
 * -------------------------------------------------------------------------- */

static uint32_t mask_of(int width)
{
    return width >= 32 ? 0xFFFFFFFFu : (1u << width) - 1u;
}

static uint32_t bits_of(uint64_t value, int lsb, int width)
{
    if (lsb >= 64)
        return 0;
    return (uint32_t)(value >> lsb) & mask_of(width);
}

static uint64_t branch_address(int64_t pc, int slot_off, int s)
{
    uint64_t block = (uint64_t)pc & ((1ull << BLOCK_W) - 1);

    return (block << OFF_W) | (uint64_t)((slot_off >> (OFF_W * s)) & 0xF);
}

static int counter_step(int value, int taken, int max)
{
    if (taken)
        return value < max ? value + 1 : value;
    return value > 0 ? value - 1 : value;
}

static int tagged_conf(int ctr)
{
    if (ctr == 0 || ctr == CTR_MAX)
        return 3;
    if (ctr == 1 || ctr == CTR_MAX - 1)
        return 2;
    return 1;
}

static int base_conf(int ctr)
{
    return (ctr == 0 || ctr == BASE_MAX) ? 1 : 0;
}

/* --------------------------------------------------------------------------
 * Hash functions
 * -------------------------------------------------------------------------- */

/* Second term at bit BASE_W, which is 11 at the default size */
static int base_index(int thread, uint64_t p)
{
    int w = m.base_w;

    return (int)((bits_of(p, 0, w) ^ bits_of(p, w, w) ^
                  ((uint32_t)thread << (w - 1))) & mask_of(w));
}

/* Second term at bit IDX_W + i, which is 8 + i at the default size */
static int tagged_index(int thread, uint64_t p, int table, uint32_t fold)
{
    int w = m.idx_w;

    return (int)((bits_of(p, 0, w) ^ bits_of(p, w + table + 1, w) ^ fold ^
                  ((uint32_t)thread << (w - 1))) & mask_of(w));
}

static int tagged_tag(int thread, uint64_t p, int table, uint32_t fold)
{
    return (int)((bits_of(p, 0, TAG_W) ^ bits_of(p, 12 + 2 * (table + 1), TAG_W) ^
                  fold ^ ((uint32_t)thread << (TAG_W - 1))) & mask_of(TAG_W));
}

static uint32_t combined_fold(const folds_t *f, int table)
{
    return (f->ft[table] ^ (f->fu[table] << 1)) & mask_of(TAG_W);
}

/* --------------------------------------------------------------------------
 * Global history
 * -------------------------------------------------------------------------- */

static int hist_size(void)
{
    return 1 << m.hist_w;
}

static int hist_bit(const history_t *h, int j)
{
    return h->bit[(h->head - 1 - j) & (hist_size() - 1)];
}

static uint32_t fold_direct(const history_t *h, int len, int width)
{
    uint32_t fold = 0;

    for (int j = 0; j < len; j++)
        if (hist_bit(h, j))
            fold ^= 1u << (j % width);
    return fold;
}

static void folds_direct(const history_t *h, folds_t *f)
{
    for (int i = 0; i < TABLES; i++) {
        f->fi[i] = fold_direct(h, m.len[i], m.idx_w);
        f->ft[i] = fold_direct(h, m.len[i], TAG_W);
        f->fu[i] = fold_direct(h, m.len[i], FU_W);
    }
}

/* The bit leaving the window is history bit len - 1 before the insertion.
 * After the rotation it sits at bit len mod width, where it is removed. */
static uint32_t fold_shift(uint32_t fold, int width, int len, int in, int out)
{
    fold = ((fold << 1) | (fold >> (width - 1))) & mask_of(width);
    fold ^= (uint32_t)in;
    fold ^= (uint32_t)out << (len % width);
    return fold;
}

static void hist_insert(history_t *h, int in)
{
    int size = hist_size();

    for (int i = 0; i < TABLES; i++) {
        int len = m.len[i];
        int out = h->bit[(h->head - len) & (size - 1)];

        h->folds.fi[i] = fold_shift(h->folds.fi[i], m.idx_w, len, in, out);
        h->folds.ft[i] = fold_shift(h->folds.ft[i], TAG_W, len, in, out);
        h->folds.fu[i] = fold_shift(h->folds.fu[i], FU_W, len, in, out);
    }
    h->bit[h->head] = (uint8_t)in;
    h->head = (h->head + 1) & (size - 1);
}

static void hist_insert_block(history_t *h, int count, int dir)
{
    if (count >= 2)
        hist_insert(h, 0);
    if (count >= 1)
        hist_insert(h, dir & 1);
}

/* --------------------------------------------------------------------------
 * Reset
 * -------------------------------------------------------------------------- */

static void reset_state(void)
{
    memset(m.entry, 0, sizeof m.entry);
    memset(m.base, BASE_RESET, sizeof m.base);
    for (int t = 0; t < THREADS; t++)
        m.use_alt[t] = USE_ALT_RESET;

    memset(m.hist, 0, sizeof m.hist);
    memset(m.last_folds, 0, sizeof m.last_folds);
    for (int t = 0; t < THREADS; t++)
        for (int i = 0; i < FTQ_INDICES; i++)
            m.record[t][i].valid = 0;

    memset(m.stage, 0, sizeof m.stage);
    memset(m.commit, 0, sizeof m.commit);
    m.stall_bits = 0;
    for (int t = 0; t < THREADS; t++)
        m.repair_bits[t] = 0;

    m.en = 1;
    memset(m.prov_count, 0, sizeof m.prov_count);
    memset(m.count, 0, sizeof m.count);

    m.in_reset = 1;
    memset(m.track, 0, sizeof m.track);
}

void kx_tg_model_config(int ftq_depth, int base_w, int idx_w, int hist_w,
                        int len1, int len2, int len3, int len4)
{
    int lens[TABLES] = {len1, len2, len3, len4};

    memset(&m, 0, sizeof m);

    /* Sizes past the model's arrays are clamped to them */
    m.ftq_depth = ftq_depth < 1 ? 1 : ftq_depth > FTQ_INDICES ? FTQ_INDICES : ftq_depth;
    m.base_w = base_w < 1 ? 1 : base_w > MAX_BASE_W ? MAX_BASE_W : base_w;
    m.idx_w = idx_w < 1 ? 1 : idx_w > MAX_IDX_W ? MAX_IDX_W : idx_w;
    m.hist_w = hist_w < 1 ? 1 : hist_w > MAX_HIST_W ? MAX_HIST_W : hist_w;
    for (int i = 0; i < TABLES; i++) {
        int len = lens[i] < 1 ? 1 : lens[i];

        m.len[i] = len < hist_size() ? len : hist_size() - 1;
    }
    reset_state();
}

/* --------------------------------------------------------------------------
 * Registers
 * -------------------------------------------------------------------------- */

static int reg_read(int addr, int status, uint32_t *data)
{
    addr &= 0xFFC;
    *data = 0;

    if (addr == 0x000) {
        *data = ID_VALUE;
    } else if (addr == 0x004) {
        *data = (uint32_t)m.en;
    } else if (addr == 0x008) {
        *data = (uint32_t)status;
    } else if (addr == 0x00C) {
        *data = (uint32_t)(m.use_alt[0] | (m.use_alt[1] << 4));
    } else if (addr >= 0x010 && addr < 0x010 + 4 * PROVIDERS) {
        *data = m.prov_count[(addr - 0x010) >> 2];
    } else if (addr >= 0x040 && addr < 0x040 + 0x040 * THREADS &&
               (addr & 0x03F) < 4 * THREAD_CNTS) {
        *data = m.count[(addr - 0x040) >> 6][(addr & 0x03F) >> 2];
    } else {
        return 0;
    }
    return 1;
}

/* --------------------------------------------------------------------------
 * Block tracking for protocol errors
 * -------------------------------------------------------------------------- */

static block_t *track_latest(int t, int index)
{
    index_track_t *track = &m.track[t][index];

    return track->count ? &track->block[track->count - 1] : NULL;
}

static block_t *track_find(int t, int index, uint64_t seq)
{
    index_track_t *track = &m.track[t][index];

    for (int k = 0; k < track->count; k++)
        if (track->block[k].seq == seq)
            return &track->block[k];
    return NULL;
}

static block_t *track_oldest_open(int t, int index)
{
    index_track_t *track = &m.track[t][index];

    for (int k = 0; k < track->count; k++)
        if (!track->block[k].committed)
            return &track->block[k];
    return NULL;
}

/* A new request replaces the dead and committed blocks of its index. Any
 * block left is in flight and live. Past four blocks at one index the
 * oldest is forgotten. */
static int track_request(int t, int index, uint64_t seq, int64_t pc,
                         int slot_valid, int slot_off)
{
    index_track_t *track = &m.track[t][index];
    int            kept = 0;
    block_t       *block;

    for (int k = 0; k < track->count; k++)
        if (!track->block[k].dead && !track->block[k].committed)
            track->block[kept++] = track->block[k];
    track->count = kept;

    if (track->count == BLOCKS_PER_INDEX) {
        memmove(&track->block[0], &track->block[1],
                sizeof(block_t) * (BLOCKS_PER_INDEX - 1));
        track->count--;
    }

    block = &track->block[track->count++];
    block->seq = seq;
    block->pc = pc;
    block->slot_valid = slot_valid;
    block->slot_off = slot_off;
    block->rsp_cycle = -1;
    block->squashed = 0;
    block->dead = 0;
    block->committed = 0;
    return kept > 0;
}

/* Younger means accepted later by the same thread, whatever the FTQ
 * pointers say, so a point that is itself in error still has an order. */
static void track_kill_younger(int t, uint64_t point_seq)
{
    for (int index = 0; index < FTQ_INDICES; index++) {
        index_track_t *track = &m.track[t][index];

        for (int k = 0; k < track->count; k++)
            if (!track->block[k].committed && track->block[k].seq > point_seq)
                track->block[k].dead = 1;
    }
}

/* A commit may clear a slot that its request held, because a redirect at
 * slot 0 ends the block there. Offsets are compared only for valid slots. */
static int commit_fields_differ(const block_t *block, int64_t pc,
                                int slot_valid, int slot_off)
{
    uint64_t block_mask = (1ull << BLOCK_W) - 1;

    if (((uint64_t)block->pc & block_mask) != ((uint64_t)pc & block_mask))
        return 1;
    if (slot_valid & ~block->slot_valid)
        return 1;
    for (int s = 0; s < SLOTS; s++)
        if ((slot_valid >> s & 1) &&
            ((block->slot_off >> (OFF_W * s)) & 0xF) != ((slot_off >> (OFF_W * s)) & 0xF))
            return 1;
    return 0;
}

/* --------------------------------------------------------------------------
 * Lookup
 * -------------------------------------------------------------------------- */

static void lookup(lookup_t *l, int64_t pc, int slot_off, const folds_t *f)
{
    int thread = l->thread;

    for (int i = 0; i < TABLES; i++) {
        l->look.fold_index[i] = f->fi[i];
        l->look.fold_tag[i] = combined_fold(f, i);
    }

    for (int s = 0; s < SLOTS; s++) {
        uint64_t       p = branch_address(pc, slot_off, s);
        int            base_ctr = m.base[base_index(thread, p)];
        const entry_t *hit[TABLES + 1] = {NULL};
        slot_meta_t   *meta = &l->look.slot[s];
        int            provider = 0;
        int            alt = 0;

        /* Provider and alternate */
        if (m.en) {
            for (int i = TABLES - 1; i >= 0; i--) {
                const entry_t *e = &m.entry[i][s][tagged_index(thread, p, i,
                                                               l->look.fold_index[i])];

                if (!e->valid || e->tag != tagged_tag(thread, p, i, l->look.fold_tag[i]))
                    continue;
                hit[i + 1] = e;
                if (!provider)
                    provider = i + 1;
                else if (!alt)
                    alt = i + 1;
            }
        }

        /* Directions */
        meta->provider = provider;
        meta->pdir = provider ? hit[provider]->ctr >= 4 : base_ctr >= 2;
        meta->adir = alt ? hit[alt]->ctr >= 4 : base_ctr >= 2;
        meta->gen = provider ? hit[provider]->gen : 0;
        meta->new_entry = provider && (hit[provider]->ctr == 3 || hit[provider]->ctr == 4) &&
                      !hit[provider]->useful;
        meta->alt = meta->new_entry && m.use_alt[thread] >= USE_ALT_MIN;

        /* Slot result */
        if (meta->alt) {
            l->dir[s] = meta->adir;
            l->conf[s] = alt ? tagged_conf(hit[alt]->ctr) : base_conf(base_ctr);
        } else {
            l->dir[s] = meta->pdir;
            l->conf[s] = provider ? tagged_conf(hit[provider]->ctr) : base_conf(base_ctr);
        }
    }
}

/* --------------------------------------------------------------------------
 * Training
 * -------------------------------------------------------------------------- */

static void apply_commit(const commit_t *c)
{
    int      t = c->thread;
    int      base_at[SLOTS];
    int      base_before[SLOTS];
    uint64_t p[SLOTS];

    /* Slot 1's base step starts from the value before the commit, so a
     * counter that both slots train takes slot 1's result */
    for (int s = 0; s < SLOTS; s++) {
        p[s] = branch_address(c->pc, c->slot_off, s);
        base_at[s] = base_index(t, p[s]);
        base_before[s] = m.base[base_at[s]];
    }

    for (int s = 0; s < SLOTS; s++) {
        const slot_meta_t *meta = &c->record.slot[s];
        int                taken = c->taken >> s & 1;
        int                predicted = meta->alt ? meta->adir : meta->pdir;
        int                provider = meta->provider;
        int                index[TABLES];
        int                tag[TABLES];
        int                gen_match = 0;

        if (!(c->train >> s & 1))
            continue;

        for (int i = 0; i < TABLES; i++) {
            index[i] = tagged_index(t, p[s], i, c->record.fold_index[i]);
            tag[i] = tagged_tag(t, p[s], i, c->record.fold_tag[i]);
        }

        m.count[t][CNT_TRAIN]++;
        if (predicted != taken)
            m.count[t][CNT_MISP]++;

        /* Rule 1 */
        if (provider) {
            entry_t *e = &m.entry[provider - 1][s][index[provider - 1]];

            gen_match = e->gen == meta->gen;
            if (gen_match)
                e->ctr = (uint8_t)counter_step(e->ctr, taken, CTR_MAX);
        } else {
            m.base[base_at[s]] = (uint8_t)counter_step(base_before[s], taken, BASE_MAX);
        }

        /* Rule 2 */
        if (provider && gen_match && meta->pdir != meta->adir)
            m.entry[provider - 1][s][index[provider - 1]].useful =
                (uint8_t)(meta->pdir == taken);
        if (provider && meta->new_entry && meta->pdir != meta->adir)
            m.use_alt[t] = counter_step(m.use_alt[t], meta->adir == taken, USE_ALT_MAX);

        /* Rule 3 */
        if (predicted != taken && provider != TABLES) {
            int chosen = -1;

            for (int i = provider; i < TABLES && chosen < 0; i++) {
                const entry_t *e = &m.entry[i][s][index[i]];

                if (!e->valid || !e->useful)
                    chosen = i;
            }

            if (chosen >= 0) {
                entry_t *e = &m.entry[chosen][s][index[chosen]];

                e->tag = (uint16_t)tag[chosen];
                e->valid = 1;
                e->gen = (uint8_t)((e->gen + 1) & 3);
                e->ctr = (uint8_t)(taken ? 4 : 3);
                e->useful = 0;
                m.count[t][CNT_ALLOC]++;
            } else {
                for (int i = provider; i < TABLES; i++)
                    m.entry[i][s][index[i]].useful = 0;
                m.count[t][CNT_FAIL]++;
            }
        }
    }
}

/* --------------------------------------------------------------------------
 * Cycle steps
 * -------------------------------------------------------------------------- */

typedef struct {
    int      ready;
    int      status;
    lookup_t rsp;
    lookup_t accepted;
    int      en_next;
    int      write_ctrl;
    int      write_clear;
    int      rdr_index[THREADS];
    int      rdr_checkpoint[THREADS];
    int      rdr_has_point[THREADS];
    uint64_t rdr_point_seq[THREADS];
    commit_t commit;
} step_t;

static void mark_squashed(const lookup_t *l)
{
    block_t *block = track_find(l->thread, l->ftq & 0x3F, l->seq);

    if (block)
        block->squashed = block->dead = 1;
}

/* STATUS shows the repair and stall state of the cycle being read, which is
 * the state that drives the ready bits of that same cycle. */
static void ready_of_cycle(step_t *st, int live)
{
    if (!live)
        return;
    for (int t = 0; t < THREADS; t++) {
        int repair = m.repair_bits[t] & 1;

        if (!repair && !(m.stall_bits & 1))
            st->ready |= 1 << t;
        st->status |= repair << t;
    }
    st->status |= (int)(m.stall_bits & 1) << 2;
}

/* Reads return 0 outside a read access phase, and pslverr is raised only in
 * an access phase. A write of CTRL lands at the end of the cycle. */
static void apb_access(step_t *st, int write, int addr, int wdata,
                       int *prdata, int *pslverr)
{
    uint32_t data;
    int      mapped = reg_read(addr, st->status, &data);

    *pslverr = !mapped;
    *prdata = write ? 0 : (int)data;
    if (write && mapped && (addr & 0xFFC) == 0x004) {
        st->write_ctrl = 1;
        st->en_next = wdata & 1;
        st->write_clear = (wdata >> 1) & 1;
    }
}

/* CLR zeroes the event counters only; the use-alternate counters are
 * training state and keep their values. */
static void register_write(const step_t *st)
{
    if (st->write_ctrl)
        m.en = st->en_next;
    if (st->write_clear) {
        memset(m.prov_count, 0, sizeof m.prov_count);
        memset(m.count, 0, sizeof m.count);
    }
}

static void redirect_read(step_t *st, int rdr_valid, int rdr_ftq)
{
    for (int t = 0; t < THREADS; t++) {
        block_t *point;

        if (!(rdr_valid >> t & 1))
            continue;
        st->rdr_index[t] = (rdr_ftq >> (FTQ_W * t)) & 0x3F;
        point = track_latest(t, st->rdr_index[t]);
        if (st->rdr_index[t] < m.ftq_depth)
            st->rdr_checkpoint[t] = m.hist[t].checkpoint[st->rdr_index[t]];
        if (point) {
            st->rdr_has_point[t] = 1;
            st->rdr_point_seq[t] = point->seq;
        }
        if (st->rdr_index[t] >= m.ftq_depth || !point || point->rsp_cycle < 0 ||
            point->committed || point->dead)
            m.protocol |= 1 << ERR_RDR_POINT;
    }
}

static void request_insert(step_t *st, int req_thread, int req_ftq, int64_t req_pc,
                           int req_slot_valid, int req_slot_off, int req_hist_count,
                           int req_hist_dir)
{
    int        t = req_thread & 1;
    int        index = req_ftq & 0x3F;
    history_t *h = &m.hist[t];

    if ((req_hist_count & 3) == 3)
        m.protocol |= 1 << ERR_HIST_COUNT;
    if (index >= m.ftq_depth)
        m.protocol |= 1 << ERR_REQ_INDEX;
    if ((req_slot_valid & 3) == 3 && (req_slot_off & 0xF) == ((req_slot_off >> 4) & 0xF))
        m.protocol |= 1 << ERR_SLOT_OFF;

    hist_insert_block(h, req_hist_count & 3, req_hist_dir);
    if (index < m.ftq_depth)
        h->checkpoint[index] = h->head;

    st->accepted.valid = 1;
    st->accepted.thread = t;
    st->accepted.ftq = req_ftq & 0x7F;
    st->accepted.slot_valid = req_slot_valid & 3;
    st->accepted.seq = ++m.seq;
    m.last_folds[t] = h->folds;

    /* Past the FTQ only req_index is flagged, because no record or
     * checkpoint is shared there. */
    if (track_request(t, index, st->accepted.seq, req_pc, st->accepted.slot_valid,
                      req_slot_off & 0xFF) && index < m.ftq_depth)
        m.protocol |= 1 << ERR_REQ_LIVE;
}

/* An index past the FTQ keeps the head as the request of the cycle left
 * it. */
static void redirect_apply(step_t *st, int rdr_valid)
{
    for (int t = 0; t < THREADS; t++) {
        if (!(rdr_valid >> t & 1))
            continue;

        if (st->rdr_index[t] < m.ftq_depth) {
            m.hist[t].head = st->rdr_checkpoint[t];
            folds_direct(&m.hist[t], &m.hist[t].folds);
        }

        if (m.stage[1].valid && m.stage[1].thread == t) {
            mark_squashed(&m.stage[1]);
            m.stage[1].valid = 0;
        }
        if (st->accepted.valid && st->accepted.thread == t) {
            mark_squashed(&st->accepted);
            st->accepted.valid = 0;
        }
        if (st->rdr_has_point[t])
            track_kill_younger(t, st->rdr_point_seq[t]);

        m.repair_bits[t] |= 0x6;
        m.count[t][CNT_RDR]++;
    }
}

/* A commit with no block in flight at its index (never requested, or
 * committed already) and a commit that meets a response of any block at its
 * index both count as cmt_record. The block is retired before the request
 * of the cycle is tracked, because a request may reuse the index that the
 * commit of its own cycle frees. A block younger than a redirect point of
 * the same cycle is dead, since the redirect squashes before the commit. */
static void commit_track(step_t *st, int cmt_thread, int cmt_ftq, int64_t cmt_pc,
                         int cmt_slot_valid, int cmt_slot_off)
{
    int         t = cmt_thread & 1;
    int         index = cmt_ftq & 0x3F;
    const lookup_t *rsp = &st->rsp;
    int         same_rsp = rsp->valid && rsp->thread == t && (rsp->ftq & 0x3F) == index;
    block_t    *block = track_oldest_open(t, index);
    int         bad = index >= m.ftq_depth || same_rsp || !block;

    if (block) {
        index_track_t *track = &m.track[t][index];

        if (block->rsp_cycle < 0 || block->rsp_cycle >= m.now || block->squashed ||
            block->dead || !track->has_owner || track->record_owner != block->seq ||
            (st->rdr_has_point[t] && block->seq > st->rdr_point_seq[t]))
            bad = 1;
        if (commit_fields_differ(block, cmt_pc, cmt_slot_valid & 3, cmt_slot_off & 0xFF))
            m.protocol |= 1 << ERR_CMT_FIELDS;
        block->committed = 1;
    }
    if (bad)
        m.protocol |= 1 << ERR_CMT_RECORD;
    if ((cmt_slot_valid & 3) == 3 && (cmt_slot_off & 0xF) == ((cmt_slot_off >> 4) & 0xF))
        m.protocol |= 1 << ERR_SLOT_OFF;
}

static void commit_read(step_t *st, int cmt_thread, int cmt_ftq, int64_t cmt_pc,
                        int cmt_slot_valid, int cmt_slot_off, int cmt_taken)
{
    int         t = cmt_thread & 1;
    int         index = cmt_ftq & 0x3F;
    const lookup_t *rsp = &st->rsp;
    int         same_rsp = rsp->valid && rsp->thread == t && (rsp->ftq & 0x3F) == index;
    commit_t   *c = &st->commit;

    /* Record as it stands at the start of the cycle */
    c->valid = 1;
    c->thread = t;
    c->pc = cmt_pc;
    c->slot_off = cmt_slot_off & 0xFF;
    c->taken = cmt_taken & 3;
    if (index < m.ftq_depth)
        c->record = m.record[t][index];

    /* Training slots. EN includes a write in this cycle, so a commit sees
     * exactly the writes of its own cycle and earlier. */
    if (index < m.ftq_depth && c->record.valid && !same_rsp && st->en_next) {
        if (cmt_slot_valid & 1)
            c->train |= 1;
        if ((cmt_slot_valid & 2) && !((cmt_slot_valid & 1) && (cmt_taken & 1)))
            c->train |= 2;
    }

    /* Allocation stall in c+2 */
    for (int s = 0; s < SLOTS; s++) {
        const slot_meta_t *meta = &c->record.slot[s];
        int                predicted = meta->alt ? meta->adir : meta->pdir;

        if ((c->train >> s & 1) && predicted != (c->taken >> s & 1) &&
            meta->provider != TABLES)
            m.stall_bits |= 1u << 2;
    }
}

static void response_write(const lookup_t *rsp)
{
    int index = rsp->ftq & 0x3F;

    if (index < m.ftq_depth) {
        index_track_t *track = &m.track[rsp->thread][index];

        m.record[rsp->thread][index] = rsp->look;
        m.record[rsp->thread][index].valid = 1;
        track->has_owner = 1;
        track->record_owner = rsp->seq;
    }

    for (int s = 0; s < SLOTS; s++) {
        if (!(rsp->slot_valid >> s & 1))
            continue;
        m.count[rsp->thread][CNT_PRED]++;
        if (rsp->look.slot[s].alt)
            m.count[rsp->thread][CNT_ALT]++;
        m.prov_count[rsp->look.slot[s].provider]++;
    }
}

/* --------------------------------------------------------------------------
 * Cycle
 * -------------------------------------------------------------------------- */

void kx_tg_model_cycle(
    int rst_n,
    int req_valid, int req_thread, int req_ftq, int64_t req_pc,
    int req_slot_valid, int req_slot_off, int req_hist_count, int req_hist_dir,
    int cmt_valid, int cmt_thread, int cmt_ftq, int64_t cmt_pc,
    int cmt_slot_valid, int cmt_slot_off, int cmt_taken,
    int rdr_valid, int rdr_ftq,
    int apb_psel, int apb_penable, int apb_pwrite, int apb_paddr, int apb_pwdata,
    int *req_ready,
    int *rsp_valid, int *rsp_thread, int *rsp_ftq, int *rsp_dir,
    int *rsp_conf, int *rsp_provider, int *rsp_alt,
    int *apb_prdata, int *apb_pslverr)
{
    int    live = rst_n && !m.in_reset;
    step_t st;

    memset(&st, 0, sizeof st);
    st.rsp = m.stage[1];
    st.en_next = m.en;
    m.protocol = 0;

    /* Outputs from the state before the cycle */
    ready_of_cycle(&st, !m.in_reset);
    *req_ready = st.ready;
    *rsp_valid = st.rsp.valid;
    *rsp_thread = st.rsp.valid ? st.rsp.thread : 0;
    *rsp_ftq = st.rsp.valid ? st.rsp.ftq : 0;
    *rsp_dir = 0;
    *rsp_conf = 0;
    *rsp_provider = 0;
    *rsp_alt = 0;
    for (int s = 0; s < SLOTS && st.rsp.valid; s++) {
        if (!(st.rsp.slot_valid >> s & 1))
            continue;
        *rsp_dir |= st.rsp.dir[s] << s;
        *rsp_conf |= st.rsp.conf[s] << (2 * s);
        *rsp_provider |= st.rsp.look.slot[s].provider << (3 * s);
        *rsp_alt |= st.rsp.look.slot[s].alt << s;
    }
    *apb_prdata = 0;
    *apb_pslverr = 0;

    /* The response of the first reset cycle is still shown, because the
     * response stage is only cleared by the clock edge that samples reset. */
    if (!rst_n) {
        reset_state();
        return;
    }

    /* Registers, read as they stand at the start of the cycle */
    if (apb_psel && apb_penable)
        apb_access(&st, apb_pwrite, apb_paddr, apb_pwdata, apb_prdata, apb_pslverr);

    /* Cycle 0 takes only register accesses */
    if (!live) {
        register_write(&st);
        m.in_reset = 0;
        m.now++;
        return;
    }

    if (st.rsp.valid) {
        block_t *block = track_find(st.rsp.thread, st.rsp.ftq & 0x3F, st.rsp.seq);

        if (block)
            block->rsp_cycle = m.now;
    }

    /* Order within the cycle */
    redirect_read(&st, rdr_valid & 3, rdr_ftq);
    if (cmt_valid)
        commit_track(&st, cmt_thread, cmt_ftq, cmt_pc, cmt_slot_valid, cmt_slot_off);
    if (req_valid && (st.ready >> (req_thread & 1) & 1))
        request_insert(&st, req_thread, req_ftq, req_pc, req_slot_valid, req_slot_off,
                       req_hist_count, req_hist_dir);
    m.stage[1] = m.stage[0];
    memset(&m.stage[0], 0, sizeof m.stage[0]);
    redirect_apply(&st, rdr_valid & 3);
    if (cmt_valid)
        commit_read(&st, cmt_thread, cmt_ftq, cmt_pc, cmt_slot_valid, cmt_slot_off,
                    cmt_taken);

    /* End of cycle: response record and counts, then the commit of c-3 */
    if (st.rsp.valid)
        response_write(&st.rsp);
    if (m.commit[COMMIT_DELAY - 1].valid)
        apply_commit(&m.commit[COMMIT_DELAY - 1]);
    for (int k = COMMIT_DELAY - 1; k > 0; k--)
        m.commit[k] = m.commit[k - 1];
    m.commit[0] = st.commit;

    /* End of cycle: register write, a clear after the counts that land */
    register_write(&st);

    /* The lookup of a request accepted in a sees every update that lands at
     * the end of a, and none later. This puts a commit of c at requests of
     * c+3 on and a CTRL write of w at requests of w on. */
    if (st.accepted.valid) {
        lookup(&st.accepted, req_pc, req_slot_off & 0xFF, &m.last_folds[st.accepted.thread]);
        m.stage[0] = st.accepted;
    }

    m.stall_bits >>= 1;
    for (int t = 0; t < THREADS; t++)
        m.repair_bits[t] >>= 1;
    m.now++;
}

/* --------------------------------------------------------------------------
 * Observation
 * -------------------------------------------------------------------------- */

int kx_tg_model_protocol(void)
{
    return m.protocol;
}

int kx_tg_model_history(int thread, int j)
{
    return hist_bit(&m.hist[thread & 1], j & (hist_size() - 1));
}

int kx_tg_model_fold(int thread, int kind, int table)
{
    const folds_t *f = &m.last_folds[thread & 1];
    int            i = (table - 1) & 3;

    if (kind == 0)
        return (int)f->fi[i];
    if (kind == 1)
        return (int)f->ft[i];
    return (int)f->fu[i];
}

int kx_tg_model_entry(int table, int slot, int index, int field)
{
    const entry_t *e = &m.entry[(table - 1) & 3][slot & 1][index & (int)mask_of(m.idx_w)];

    switch (field) {
    case 0:  return e->valid;
    case 1:  return e->tag;
    case 2:  return e->ctr;
    case 3:  return e->useful;
    default: return e->gen;
    }
}

int kx_tg_model_base(int index)
{
    return m.base[index & (int)mask_of(m.base_w)];
}

int kx_tg_model_use_alt(int thread)
{
    return m.use_alt[thread & 1];
}

int kx_tg_model_hash(int thread, int64_t pc, int off, int table, int kind,
                     int count, int dir)
{
    uint64_t p = branch_address(pc, off & 0xF, 0);
    int      i = (table - 1) & 3;

    thread &= 1;
    if (table == 0)
        return base_index(thread, p);

    m.scratch = m.hist[thread];
    hist_insert_block(&m.scratch, count & 3, dir);
    if (kind == 0)
        return tagged_index(thread, p, i, m.scratch.folds.fi[i]);
    return tagged_tag(thread, p, i, combined_fold(&m.scratch.folds, i));
}
