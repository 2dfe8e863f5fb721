/* ==========================================================================
 * test_kx_tg_model.c : hand-worked self-test of the Kalix-TG model
 * ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kx_tg_model.h"

/* --------------------------------------------------------------------------
 * Bench
 * -------------------------------------------------------------------------- */

#define ERR_HIST_COUNT 0x01
#define ERR_REQ_INDEX  0x02
#define ERR_REQ_LIVE   0x04
#define ERR_RDR_POINT  0x08
#define ERR_CMT_RECORD 0x10
#define ERR_CMT_FIELDS 0x20
#define ERR_SLOT_OFF   0x40

#define REG_ID         0x000
#define REG_CTRL       0x004
#define REG_STATUS     0x008
#define REG_USE_ALT    0x00C
#define REG_PROV       0x010
#define REG_PRED       0x040
#define REG_ALT        0x044
#define REG_TRAIN      0x048
#define REG_MISP       0x04C
#define REG_ALLOC      0x050
#define REG_FAIL       0x054
#define REG_RDR        0x058
#define THREAD_SPAN    0x040

typedef struct {
    int     rst_n;
    int     req_valid, req_thread, req_ftq;
    int64_t req_pc;
    int     req_slot_valid, req_slot_off, req_hist_count, req_hist_dir;
    int     cmt_valid, cmt_thread, cmt_ftq;
    int64_t cmt_pc;
    int     cmt_slot_valid, cmt_slot_off, cmt_taken;
    int     rdr_valid, rdr_ftq;
    int     apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata;
} stim_t;

typedef struct {
    int ready;
    int rsp_valid, rsp_thread, rsp_ftq, rsp_dir, rsp_conf, rsp_provider, rsp_alt;
    int prdata, pslverr;
    int protocol;
} seen_t;

typedef struct {
    int     thread;
    int     ftq;
    int64_t pc;
    int     slot_valid;
    int     off0;
    int     off1;
} blk_t;

typedef struct {
    int ftq_depth, base_w, idx_w, hist_w, len[4];
} sizes_t;

static const sizes_t size_default = {48, 11, 8, 8, {8, 20, 48, 120}};
static const sizes_t size_small   = {4, 4, 3, 5, {2, 3, 5, 8}};

static struct {
    stim_t  in;
    seen_t  out;
    sizes_t size;
    long    now;
    int     flags;
    int     flags_line;
    int     check_flags;
    int     errors;
    char    reason[200];
} bench;

/* --------------------------------------------------------------------------
 * Checks
 * -------------------------------------------------------------------------- */

static void note(const char *text, int line)
{
    if (!bench.errors)
        snprintf(bench.reason, sizeof bench.reason, "line %d cycle %ld: %s", line,
                 bench.now, text);
    bench.errors++;
}

static void expect(const char *what, long long actual, long long expected, int line)
{
    char text[160];

    if (actual == expected)
        return;
    snprintf(text, sizeof text, "%s = %lld, expected %lld", what, actual, expected);
    note(text, line);
}

#define EXPECT(actual, expected) \
    expect(#actual, (long long)(actual), (long long)(expected), __LINE__)

/* Protocol bits that the next cycle must flag; every other cycle flags none */
#define FLAGS(bits) (bench.flags = (bits), bench.flags_line = __LINE__)

/* --------------------------------------------------------------------------
 * Cycles
 * -------------------------------------------------------------------------- */

static void clear_inputs(void)
{
    memset(&bench.in, 0, sizeof bench.in);
    bench.in.rst_n = 1;
}

static seen_t tick(void)
{
    stim_t *i = &bench.in;
    seen_t  o;

    kx_tg_model_cycle(i->rst_n,
                      i->req_valid, i->req_thread, i->req_ftq, i->req_pc,
                      i->req_slot_valid, i->req_slot_off, i->req_hist_count,
                      i->req_hist_dir,
                      i->cmt_valid, i->cmt_thread, i->cmt_ftq, i->cmt_pc,
                      i->cmt_slot_valid, i->cmt_slot_off, i->cmt_taken,
                      i->rdr_valid, i->rdr_ftq,
                      i->apb_psel, i->apb_penable, i->apb_pwrite, i->apb_paddr,
                      i->apb_pwdata,
                      &o.ready, &o.rsp_valid, &o.rsp_thread, &o.rsp_ftq, &o.rsp_dir,
                      &o.rsp_conf, &o.rsp_provider, &o.rsp_alt, &o.prdata, &o.pslverr);
    o.protocol = kx_tg_model_protocol();
    if (bench.check_flags && o.protocol != bench.flags) {
        char text[80];

        snprintf(text, sizeof text, "protocol flags 0x%02x, expected 0x%02x", o.protocol,
                 bench.flags);
        note(text, bench.flags ? bench.flags_line : 0);
    }
    bench.flags = 0;
    bench.out = o;
    bench.now++;
    clear_inputs();
    return o;
}

static void idle(int n)
{
    while (n-- > 0)
        tick();
}

/* Two reset cycles and cycle 0, so the next tick is cycle 1 */
static void boot(const sizes_t *size)
{
    bench.size = *size;
    kx_tg_model_config(size->ftq_depth, size->base_w, size->idx_w, size->hist_w,
                       size->len[0], size->len[1], size->len[2], size->len[3]);
    clear_inputs();
    bench.in.rst_n = 0;
    tick();
    bench.in.rst_n = 0;
    tick();
    tick();
    bench.now = 1;
    bench.check_flags = 1;
}

/* --------------------------------------------------------------------------
 * Stimulus
 * -------------------------------------------------------------------------- */

static blk_t blk(int thread, int ftq, int64_t pc, int slot_valid, int off0, int off1)
{
    blk_t b = {thread, ftq, pc, slot_valid, off0, off1};

    return b;
}

static void put_req(const blk_t *b, int count, int dir)
{
    bench.in.req_valid = 1;
    bench.in.req_thread = b->thread;
    bench.in.req_ftq = b->ftq;
    bench.in.req_pc = b->pc;
    bench.in.req_slot_valid = b->slot_valid;
    bench.in.req_slot_off = b->off0 | (b->off1 << 4);
    bench.in.req_hist_count = count;
    bench.in.req_hist_dir = dir;
}

static void put_cmt(const blk_t *b, int taken)
{
    bench.in.cmt_valid = 1;
    bench.in.cmt_thread = b->thread;
    bench.in.cmt_ftq = b->ftq;
    bench.in.cmt_pc = b->pc;
    bench.in.cmt_slot_valid = b->slot_valid;
    bench.in.cmt_slot_off = b->off0 | (b->off1 << 4);
    bench.in.cmt_taken = taken;
}

static void put_rdr(int thread, int ftq)
{
    bench.in.rdr_valid |= 1 << thread;
    bench.in.rdr_ftq |= ftq << (7 * thread);
}

static void put_read(int addr)
{
    bench.in.apb_psel = 1;
    bench.in.apb_penable = 1;
    bench.in.apb_pwrite = 0;
    bench.in.apb_paddr = addr;
}

static void put_write(int addr, unsigned data)
{
    bench.in.apb_psel = 1;
    bench.in.apb_penable = 1;
    bench.in.apb_pwrite = 1;
    bench.in.apb_paddr = addr;
    bench.in.apb_pwdata = (int)data;
}

static unsigned read_reg(int addr)
{
    put_read(addr);
    return (unsigned)tick().prdata;
}

static void write_reg(int addr, unsigned data)
{
    put_write(addr, data);
    tick();
}

/* Holds the request until its thread is ready */
static void request(const blk_t *b, int count, int dir, int line)
{
    for (int wait = 0; wait < 8; wait++) {
        put_req(b, count, dir);
        if (tick().ready >> b->thread & 1)
            return;
    }
    note("request never accepted", line);
}

static seen_t predict_at(const blk_t *b, int count, int dir, int line)
{
    seen_t o;

    request(b, count, dir, line);
    tick();
    o = tick();
    if (!o.rsp_valid || o.rsp_thread != b->thread || o.rsp_ftq != b->ftq)
        note("response missing", line);
    return o;
}

#define PREDICT(b) predict_at(&(b), 0, 0, __LINE__)

/* Commit in c, then up to c+3, when the update lands. The ready bits of
 * c+2 are returned. */
static int commit(const blk_t *b, int taken)
{
    int ready;

    put_cmt(b, taken);
    tick();
    tick();
    ready = tick().ready;
    tick();
    return ready;
}

/* --------------------------------------------------------------------------
 * Reference hashes, written as bit loops
 * -------------------------------------------------------------------------- */

static uint64_t paddr(int64_t pc, int off)
{
    return ((uint64_t)pc << 4) | (uint64_t)(off & 15);
}

static int ref_bit(uint64_t p, int b)
{
    return b < 38 ? (int)(p >> b & 1) : 0;
}

static int ref_field(uint64_t p, int lsb, int width)
{
    int value = 0;

    for (int k = 0; k < width; k++)
        value |= ref_bit(p, lsb + k) << k;
    return value;
}

/* h[0] is the most recent outcome */
static int ref_fold(const int *h, int len, int width)
{
    int value = 0;

    for (int j = 0; j < len; j++)
        if (h[j])
            value ^= 1 << (j % width);
    return value;
}

static int ref_base(int t, uint64_t p)
{
    int w = bench.size.base_w;

    return ref_field(p, 0, w) ^ ref_field(p, w, w) ^ (t << (w - 1));
}

static int ref_index(int t, uint64_t p, int table, const int *h)
{
    int w = bench.size.idx_w;

    return ref_field(p, 0, w) ^ ref_field(p, w + table, w) ^
           ref_fold(h, bench.size.len[table - 1], w) ^ (t << (w - 1));
}

static int ref_tag(int t, uint64_t p, int table, const int *h)
{
    int len = bench.size.len[table - 1];
    int fc = ref_fold(h, len, 12) ^ (ref_fold(h, len, 11) << 1);

    return (ref_field(p, 0, 12) ^ ref_field(p, 12 + 2 * table, 12) ^ fc ^ (t << 11)) & 0xFFF;
}

static const int no_history[256] = {0};

/* Entry of a block's slot with an empty history */
static int entry_of(const blk_t *b, int s, int table, int field)
{
    uint64_t p = paddr(b->pc, s ? b->off1 : b->off0);

    return kx_tg_model_entry(table, s, ref_index(b->thread, p, table, no_history), field);
}

static int base_of(const blk_t *b, int s)
{
    return kx_tg_model_base(ref_base(b->thread, paddr(b->pc, s ? b->off1 : b->off0)));
}

static unsigned thread_reg(int t, int reg)
{
    return read_reg(reg + THREAD_SPAN * t);
}

/* --------------------------------------------------------------------------
 * Response fields
 * -------------------------------------------------------------------------- */

static void expect_slot(const seen_t *o, int s, int dir, int conf, int provider, int alt,
                        int line)
{
    expect("rsp_dir", o->rsp_dir >> s & 1, dir, line);
    expect("rsp_conf", o->rsp_conf >> (2 * s) & 3, conf, line);
    expect("rsp_provider", o->rsp_provider >> (3 * s) & 7, provider, line);
    expect("rsp_alt", o->rsp_alt >> s & 1, alt, line);
}

#define SLOT(o, s, dir, conf, provider, alt) \
    expect_slot(&(o), s, dir, conf, provider, alt, __LINE__)

/* One round of a block with an empty history: the response, then the commit
 * of outcome taken. The ready bits of the commit's c+2 are kept. */
static seen_t round_at(const blk_t *b, int taken, int *ready, int line)
{
    seen_t o = predict_at(b, 0, 0, line);
    int    r = commit(b, taken);

    if (ready)
        *ready = r;
    return o;
}

#define ROUND(b, taken, ready) round_at(&(b), taken, ready, __LINE__)

/* Two blocks of pc looked up before either commits: the first commit
 * allocates T1 taken and moves the base counter to 2, the second moves it
 * back to 1. The T1 entry is then new and weakly taken, and its alternate
 * (the base counter) predicts not taken. */
static void make_fresh(int thread, int ftq, int64_t pc, int off)
{
    blk_t first = blk(thread, ftq, pc, 1, off, 0);
    blk_t second = blk(thread, ftq + 1, pc, 1, off, 0);

    request(&first, 0, 0, __LINE__);
    request(&second, 0, 0, __LINE__);
    idle(2);
    put_cmt(&first, 1);
    tick();
    put_cmt(&second, 0);
    tick();
    idle(3);
    EXPECT(entry_of(&first, 0, 1, 0), 1);
    EXPECT(entry_of(&first, 0, 1, 2), 4);
    EXPECT(base_of(&first, 0), 1);
}

/* ==========================================================================
 * Hash functions
 * ========================================================================== */

/* Inserts bits, oldest first, one per request of count 1. Each block is
 * committed without a valid slot three cycles later, so nothing trains. */
static void insert_bits(int t, const int *bits, int n, int *next_ftq)
{
    blk_t pending[3];
    int   pending_n = 0;

    for (int k = 0; k < n + 3; k++) {
        if (pending_n == 3 || (k >= n && pending_n)) {
            put_cmt(&pending[0], 0);
            memmove(&pending[0], &pending[1], sizeof pending[0] * 2);
            pending_n--;
        }
        if (k < n) {
            blk_t b = blk(t, *next_ftq, 0x100, 0, 0, 0);

            *next_ftq = (*next_ftq + 1) % bench.size.ftq_depth;
            put_req(&b, 1, bits[k]);
            pending[pending_n++] = b;
        }
        tick();
    }
    idle(1);
}

static void case_hash_values(void)
{
    int bits[121];
    int h[256];
    int ftq = 0;

    boot(&size_default);

    /* Empty history */
    EXPECT(kx_tg_model_hash(0, 1, 0, 0, 0, 0, 0), 16);
    for (int i = 1; i <= 4; i++) {
        EXPECT(kx_tg_model_hash(0, 1, 0, i, 0, 0, 0), 0x10);
        EXPECT(kx_tg_model_hash(0, 1, 0, i, 1, 0, 0), 0x10);
    }
    EXPECT(kx_tg_model_hash(0, 1 << 7, 0, 0, 0, 0, 0), 1);
    EXPECT(kx_tg_model_hash(0, 1 << 7, 0, 1, 0, 0, 0), 4);
    EXPECT(kx_tg_model_hash(0, 1 << 7, 0, 2, 0, 0, 0), 2);
    EXPECT(kx_tg_model_hash(0, 1 << 7, 0, 3, 0, 0, 0), 1);
    EXPECT(kx_tg_model_hash(0, 1 << 7, 0, 4, 0, 0, 0), 0);
    EXPECT(kx_tg_model_hash(0, 1 << 7, 0, 1, 1, 0, 0), 0x800);
    EXPECT(kx_tg_model_hash(1, 0, 0, 0, 0, 0, 0), 1024);
    EXPECT(kx_tg_model_hash(1, 0, 0, 2, 0, 0, 0), 0x80);
    EXPECT(kx_tg_model_hash(1, 0, 0, 3, 1, 0, 0), 0x800);
    EXPECT(kx_tg_model_hash(0, 0, 15, 0, 0, 0, 0), 15);
    EXPECT(kx_tg_model_hash(0, 0, 15, 4, 0, 0, 0), 15);
    EXPECT(kx_tg_model_hash(0, 0, 15, 4, 1, 0, 0), 15);

    /* One taken bit: every fold is 1, the combined tag fold 3 */
    for (int i = 1; i <= 4; i++) {
        EXPECT(kx_tg_model_hash(0, 0, 0, i, 0, 1, 1), 1);
        EXPECT(kx_tg_model_hash(0, 0, 0, i, 1, 1, 1), 3);
        EXPECT(kx_tg_model_hash(0, 0, 0, i, 1, 2, 1), 3);
        EXPECT(kx_tg_model_hash(0, 0, 0, i, 1, 1, 0), 0);
    }

    /* h[9] set: outside T1, bit 1 of FI and bit 9 of FT and FU elsewhere */
    memset(bits, 0, sizeof bits);
    bits[0] = 1;
    insert_bits(0, bits, 10, &ftq);
    EXPECT(kx_tg_model_history(0, 9), 1);
    EXPECT(kx_tg_model_hash(0, 0, 0, 1, 0, 0, 0), 0);
    EXPECT(kx_tg_model_hash(0, 0, 0, 1, 1, 0, 0), 0);
    for (int i = 2; i <= 4; i++) {
        EXPECT(kx_tg_model_hash(0, 0, 0, i, 0, 0, 0), 2);
        EXPECT(kx_tg_model_hash(0, 0, 0, i, 1, 0, 0), 0x600);
    }
    EXPECT(kx_tg_model_fold(0, 1, 2), 0x200);
    EXPECT(kx_tg_model_fold(0, 2, 2), 0x200);
    EXPECT(kx_tg_model_hash(1, 0, 0, 2, 0, 0, 0), 0x80);

    /* h[119] set: T4 only, FI bit 7, FT bit 11, FU bit 9 */
    insert_bits(0, bits + 10, 109, &ftq);
    EXPECT(kx_tg_model_history(0, 118), 1);
    EXPECT(kx_tg_model_hash(0, 0, 0, 4, 0, 1, 0), 0x80);
    EXPECT(kx_tg_model_hash(0, 0, 0, 4, 1, 1, 0), 0xC00);
    EXPECT(kx_tg_model_hash(0, 0, 0, 3, 0, 1, 0), 0);
    EXPECT(kx_tg_model_hash(0, 0, 0, 4, 0, 2, 0), 0);
    EXPECT(kx_tg_model_hash(0, 0, 0, 4, 1, 2, 0), 0);

    /* Random addresses against the bit loops */
    srand(7);
    for (int k = 0; k < 60; k++)
        bits[k] = rand() & 1;
    insert_bits(1, bits, 60, &ftq);
    memset(h, 0, sizeof h);
    for (int k = 0; k < 60; k++)
        h[k] = bits[59 - k];
    for (int k = 0; k < 100; k++) {
        int64_t  pc = ((int64_t)rand() << 20 ^ rand()) & 0x3FFFFFFFFll;
        int      off = rand() & 15;
        uint64_t p = paddr(pc, off);

        EXPECT(kx_tg_model_hash(1, pc, off, 0, 0, 0, 0), ref_base(1, p));
        for (int i = 1; i <= 4; i++) {
            EXPECT(kx_tg_model_hash(1, pc, off, i, 0, 0, 0), ref_index(1, p, i, h));
            EXPECT(kx_tg_model_hash(1, pc, off, i, 1, 0, 0), ref_tag(1, p, i, h));
        }
    }
}

/* ==========================================================================
 * Folds, direct against incremental
 * ========================================================================== */

typedef struct {
    int buf[2][4096];
    int head[2];
    int checkpoint[2][64];
    int look[2][256];
} ref_hist_t;

static void ref_history(const ref_hist_t *r, int t, int *h, int size)
{
    for (int j = 0; j < size; j++)
        h[j] = r->buf[t][(r->head[t] - 1 - j + size) % size];
}

static void fold_run(const sizes_t *size, unsigned seed, int cycles)
{
    static ref_hist_t r;
    int               n = 1 << size->hist_w;
    int               h[4096];

    boot(size);
    bench.check_flags = 0;
    memset(&r, 0, sizeof r);
    srand(seed);

    for (int k = 0; k < cycles; k++) {
        int    t = rand() & 1;
        int    ftq = rand() % 64;
        int    index;
        int    count = rand() % 4;
        int    dir = rand() & 1;
        int    rdr = (rand() % 13 == 0) ? 1 + (rand() % 3) : 0;
        int    rdr_index[2];
        int    rdr_cp[2] = {0, 0};
        seen_t o;
        blk_t  b;

        if (rand() % 4 == 0)
            ftq %= size->ftq_depth;
        index = ftq & 63;
        b = blk(t, ftq, rand(), rand() & 3, rand() & 15, rand() & 15);
        put_req(&b, count, dir);
        for (int u = 0; u < 2; u++) {
            rdr_index[u] = rand() % (size->ftq_depth + 2);
            if (rdr >> u & 1)
                put_rdr(u, rdr_index[u]);
        }
        o = tick();

        /* Same cycle order, written out */
        for (int u = 0; u < 2; u++)
            if ((rdr >> u & 1) && rdr_index[u] < size->ftq_depth)
                rdr_cp[u] = r.checkpoint[u][rdr_index[u]];
        if (o.ready >> t & 1) {
            if (count >= 2) {
                r.buf[t][r.head[t]] = 0;
                r.head[t] = (r.head[t] + 1) % n;
            }
            if (count >= 1) {
                r.buf[t][r.head[t]] = dir;
                r.head[t] = (r.head[t] + 1) % n;
            }
            if (index < size->ftq_depth)
                r.checkpoint[t][index] = r.head[t];
            ref_history(&r, t, r.look[t], n < 256 ? n : 256);
        }
        for (int u = 0; u < 2; u++)
            if ((rdr >> u & 1) && rdr_index[u] < size->ftq_depth)
                r.head[u] = rdr_cp[u];

        /* History bits and the folds of the last lookup */
        for (int u = 0; u < 2; u++) {
            ref_history(&r, u, h, n);
            for (int j = 0; j < n; j += 1 + (j >> 4))
                EXPECT(kx_tg_model_history(u, j), h[j]);
            for (int i = 1; i <= 4; i++) {
                EXPECT(kx_tg_model_fold(u, 0, i), ref_fold(r.look[u], size->len[i - 1],
                                                           size->idx_w));
                EXPECT(kx_tg_model_fold(u, 1, i), ref_fold(r.look[u], size->len[i - 1], 12));
                EXPECT(kx_tg_model_fold(u, 2, i), ref_fold(r.look[u], size->len[i - 1], 11));
            }
        }

        /* The next lookup's index and tag */
        if (k % 5 == 0) {
            int64_t  pc = rand();
            int      off = rand() & 15;
            uint64_t p = paddr(pc, off);
            int      cnt = 1 + rand() % 2;
            int      d = rand() & 1;
            int      next[4096];

            ref_history(&r, t, h, n);
            next[0] = d;
            if (cnt == 2) {
                next[1] = 0;
                memcpy(next + 2, h, sizeof(int) * (n - 2));
            } else {
                memcpy(next + 1, h, sizeof(int) * (n - 1));
            }
            for (int i = 1; i <= 4; i++) {
                EXPECT(kx_tg_model_hash(t, pc, off, i, 0, cnt, d), ref_index(t, p, i, next));
                EXPECT(kx_tg_model_hash(t, pc, off, i, 1, cnt, d), ref_tag(t, p, i, next));
            }
            EXPECT(kx_tg_model_hash(t, pc, off, 0, 0, cnt, d), ref_base(t, p));
        }
        if (bench.errors)
            return;
    }
}

static void case_folds(void)
{
    fold_run(&size_default, 11, 4000);
    fold_run(&size_small, 12, 4000);
}

/* ==========================================================================
 * History insertion
 * ========================================================================== */

static void case_history_insert(void)
{
    blk_t b = blk(0, 0, 0x40, 1, 0, 0);

    boot(&size_default);

    /* Count 1, 2, 0 and 3 */
    b.ftq = 0;
    request(&b, 1, 1, __LINE__);
    EXPECT(kx_tg_model_history(0, 0), 1);
    EXPECT(kx_tg_model_history(0, 1), 0);
    b.ftq = 1;
    request(&b, 2, 1, __LINE__);
    EXPECT(kx_tg_model_history(0, 0), 1);
    EXPECT(kx_tg_model_history(0, 1), 0);
    EXPECT(kx_tg_model_history(0, 2), 1);
    b.ftq = 2;
    request(&b, 0, 1, __LINE__);
    EXPECT(kx_tg_model_history(0, 0), 1);
    EXPECT(kx_tg_model_history(0, 2), 1);
    EXPECT(kx_tg_model_history(0, 3), 0);
    b.ftq = 3;
    FLAGS(ERR_HIST_COUNT);
    request(&b, 3, 0, __LINE__);
    EXPECT(kx_tg_model_history(0, 0), 0);
    EXPECT(kx_tg_model_history(0, 1), 0);
    EXPECT(kx_tg_model_history(0, 2), 1);
    EXPECT(kx_tg_model_history(0, 4), 1);
    EXPECT(kx_tg_model_history(1, 0), 0);

    /* The lookup folds include the request's own bits */
    EXPECT(kx_tg_model_fold(0, 0, 1), 0x14);
    EXPECT(kx_tg_model_fold(0, 1, 4), 0x14);
    idle(3);
}

/* ==========================================================================
 * Reset and cycle 0
 * ========================================================================== */

static void case_reset(void)
{
    blk_t  a = blk(0, 0, 0x1234, 1, 2, 0);
    blk_t  b = blk(1, 5, 0x777, 3, 1, 9);
    seen_t o;

    kx_tg_model_config(48, 11, 8, 8, 8, 20, 48, 120);
    bench.size = size_default;
    bench.check_flags = 1;

    /* Inputs ignored in reset */
    clear_inputs();
    bench.in.rst_n = 0;
    put_req(&a, 1, 1);
    put_cmt(&a, 1);
    put_rdr(0, 0);
    put_read(REG_ID);
    o = tick();
    EXPECT(o.ready, 0);
    EXPECT(o.rsp_valid, 0);
    EXPECT(o.prdata, 0);
    EXPECT(o.pslverr, 0);

    /* Cycle 0: ready low, requests, commits and redirects ignored, APB live */
    put_req(&a, 1, 1);
    put_cmt(&b, 1);
    put_rdr(1, 5);
    put_write(REG_CTRL, 0);
    o = tick();
    EXPECT(o.ready, 0);
    EXPECT(o.pslverr, 0);
    EXPECT(kx_tg_model_history(0, 0), 0);
    put_read(REG_CTRL);
    o = tick();
    EXPECT(o.ready, 3);
    EXPECT(o.rsp_valid, 0);
    EXPECT(o.prdata, 0);
    write_reg(REG_CTRL, 1);
    o = tick();
    EXPECT(o.rsp_valid, 0);
    EXPECT(read_reg(REG_RDR + THREAD_SPAN), 0);
    EXPECT(read_reg(REG_STATUS), 0);

    /* Reset values */
    EXPECT(read_reg(REG_CTRL), 1);
    EXPECT(read_reg(REG_USE_ALT), 0x88);
    EXPECT(kx_tg_model_base(0), 1);
    EXPECT(kx_tg_model_base(2047), 1);
    EXPECT(kx_tg_model_entry(4, 1, 255, 0), 0);

    /* Base prediction after reset */
    o = PREDICT(b);
    SLOT(o, 0, 0, 0, 0, 0);
    SLOT(o, 1, 0, 0, 0, 0);

    /* A commit in flight is lost with the rest of the state. The response
     * due in the first reset cycle and the ready bits of that cycle are
     * still shown, because reset acts at the clock edge. */
    put_cmt(&b, 3);
    tick();
    request(&a, 1, 1, __LINE__);
    put_write(REG_CTRL, 0);
    tick();
    bench.in.rst_n = 0;
    o = tick();
    EXPECT(o.rsp_valid, 1);
    EXPECT(o.rsp_ftq, 0);
    EXPECT(o.ready, 3);
    bench.in.rst_n = 0;
    put_read(REG_CTRL);
    o = tick();
    EXPECT(o.rsp_valid, 0);
    EXPECT(o.prdata, 0);
    put_read(REG_CTRL);
    o = tick();
    EXPECT(o.ready, 0);
    EXPECT(o.prdata, 1);
    EXPECT(tick().ready, 3);
    idle(3);
    EXPECT(read_reg(REG_CTRL), 1);
    EXPECT(read_reg(REG_PRED), 0);
    EXPECT(read_reg(REG_PRED + THREAD_SPAN), 0);
    EXPECT(read_reg(REG_TRAIN + THREAD_SPAN), 0);
    EXPECT(base_of(&b, 0), 1);
    EXPECT(base_of(&b, 1), 1);
    EXPECT(entry_of(&b, 0, 1, 0), 0);
    EXPECT(kx_tg_model_history(0, 0), 0);
}

/* ==========================================================================
 * Tagged hits in every table
 * ========================================================================== */

/* Six rounds of one block with an empty history, outcomes 1 0 1 0 1 1. Each
 * of the first four mispredicts and allocates the next table; the fifth
 * mispredicts at T4, so it neither allocates nor stalls. */
static void chain_to_t4(const blk_t *z)
{
    seen_t o;
    int    ready;

    /* Base provider; T1 allocated taken, base 1 to 2 */
    o = ROUND(*z, 1, &ready);
    SLOT(o, 0, 0, 0, 0, 0);
    EXPECT(ready, 0);
    EXPECT(base_of(z, 0), 2);
    EXPECT(entry_of(z, 0, 1, 0), 1);
    EXPECT(entry_of(z, 0, 1, 1), ref_tag(0, paddr(z->pc, z->off0), 1, no_history));
    EXPECT(entry_of(z, 0, 1, 2), 4);
    EXPECT(entry_of(z, 0, 1, 3), 0);
    EXPECT(entry_of(z, 0, 1, 4), 1);

    /* T1 new, the base alternate decides at use-alternate 8 */
    o = ROUND(*z, 0, &ready);
    SLOT(o, 0, 1, 0, 1, 1);
    EXPECT(ready, 0);
    EXPECT(entry_of(z, 0, 1, 2), 3);
    EXPECT(entry_of(z, 0, 2, 0), 1);
    EXPECT(entry_of(z, 0, 2, 2), 3);

    /* T2 provider, T1 alternate */
    o = ROUND(*z, 1, &ready);
    SLOT(o, 0, 0, 1, 2, 1);
    EXPECT(ready, 0);
    EXPECT(entry_of(z, 0, 2, 2), 4);
    EXPECT(entry_of(z, 0, 3, 2), 4);

    /* T3 provider, T2 alternate */
    o = ROUND(*z, 0, &ready);
    SLOT(o, 0, 1, 1, 3, 1);
    EXPECT(ready, 0);
    EXPECT(entry_of(z, 0, 3, 2), 3);
    EXPECT(entry_of(z, 0, 4, 0), 1);
    EXPECT(entry_of(z, 0, 4, 2), 3);

    /* T4 provider, T3 alternate; no allocation above T4 and no stall */
    o = ROUND(*z, 1, &ready);
    SLOT(o, 0, 0, 1, 4, 1);
    EXPECT(ready, 3);
    EXPECT(entry_of(z, 0, 4, 2), 4);

    /* Alternate wrong on a new provider: useful set, use-alternate to 7 */
    o = ROUND(*z, 1, &ready);
    SLOT(o, 0, 0, 1, 4, 1);
    EXPECT(ready, 3);
    EXPECT(entry_of(z, 0, 4, 2), 5);
    EXPECT(entry_of(z, 0, 4, 3), 1);
    EXPECT(kx_tg_model_use_alt(0), 7);
    EXPECT(entry_of(z, 0, 1, 2), 3);
    EXPECT(entry_of(z, 0, 2, 2), 4);
    EXPECT(entry_of(z, 0, 3, 2), 3);
}

static const int64_t pc_a = 0x0123400;

static void case_tagged_hits(void)
{
    blk_t  z = blk(0, 0, pc_a ^ 0x100, 1, 3, 0);
    seen_t o;

    boot(&size_default);
    chain_to_t4(&z);

    /* Useful T4 provider decides */
    o = PREDICT(z);
    SLOT(o, 0, 1, 1, 4, 0);

    /* Counters */
    EXPECT(thread_reg(0, REG_PRED), 7);
    EXPECT(thread_reg(0, REG_ALT), 5);
    EXPECT(thread_reg(0, REG_TRAIN), 6);
    EXPECT(thread_reg(0, REG_MISP), 6);
    EXPECT(thread_reg(0, REG_ALLOC), 4);
    EXPECT(thread_reg(0, REG_FAIL), 0);
    EXPECT(read_reg(REG_PROV + 0), 1);
    EXPECT(read_reg(REG_PROV + 4), 1);
    EXPECT(read_reg(REG_PROV + 8), 1);
    EXPECT(read_reg(REG_PROV + 12), 1);
    EXPECT(read_reg(REG_PROV + 16), 3);
    EXPECT(read_reg(REG_USE_ALT), 0x87);
    EXPECT(thread_reg(1, REG_PRED), 0);
}

/* ==========================================================================
 * Training rules and allocation failure
 * ========================================================================== */

static void case_training(void)
{
    blk_t  z = blk(0, 0, pc_a ^ 0x100, 1, 3, 0);
    blk_t  a = blk(0, 0, pc_a, 1, 2, 0);
    seen_t o;
    int    ready;

    /* Z's T4 entry lies at A's T4 index, and nowhere else do they meet */
    EXPECT(ref_index(0, paddr(z.pc, 3), 4, no_history),
           ref_index(0, paddr(a.pc, 2), 4, no_history));
    for (int i = 1; i <= 3; i++)
        EXPECT(ref_index(0, paddr(z.pc, 3), i, no_history) ==
               ref_index(0, paddr(a.pc, 2), i, no_history), 0);

    boot(&size_default);
    chain_to_t4(&z);

    /* At use-alternate 7 every provider decides */
    o = ROUND(a, 1, &ready);
    SLOT(o, 0, 0, 0, 0, 0);
    o = ROUND(a, 0, &ready);
    SLOT(o, 0, 1, 1, 1, 0);
    o = ROUND(a, 1, &ready);
    SLOT(o, 0, 0, 1, 2, 0);
    EXPECT(entry_of(&a, 0, 3, 0), 1);

    /* T3 mispredicts and the only longer entry (Z's T4) is useful: nothing
     * is allocated, its useful bit is cleared, and the stall still comes */
    o = ROUND(a, 0, &ready);
    SLOT(o, 0, 1, 1, 3, 0);
    EXPECT(ready, 0);
    EXPECT(entry_of(&a, 0, 4, 0), 1);
    EXPECT(entry_of(&a, 0, 4, 1), ref_tag(0, paddr(z.pc, 3), 4, no_history));
    EXPECT(entry_of(&a, 0, 4, 2), 5);
    EXPECT(entry_of(&a, 0, 4, 3), 0);
    EXPECT(entry_of(&a, 0, 4, 4), 1);
    EXPECT(thread_reg(0, REG_FAIL), 1);
    EXPECT(thread_reg(0, REG_ALLOC), 7);

    /* Right provider over a differing alternate: useful set, new provider
     * with the alternate wrong, so use-alternate 7 to 6 */
    o = ROUND(a, 0, &ready);
    SLOT(o, 0, 0, 1, 3, 0);
    EXPECT(ready, 3);
    EXPECT(entry_of(&a, 0, 3, 2), 2);
    EXPECT(entry_of(&a, 0, 3, 3), 1);
    EXPECT(kx_tg_model_use_alt(0), 6);

    /* Wrong provider over a differing alternate: useful cleared; the
     * provider was not new, so use-alternate holds; T4 now qualifies */
    o = ROUND(a, 1, &ready);
    SLOT(o, 0, 0, 1, 3, 0);
    EXPECT(ready, 0);
    EXPECT(entry_of(&a, 0, 3, 2), 3);
    EXPECT(entry_of(&a, 0, 3, 3), 0);
    EXPECT(kx_tg_model_use_alt(0), 6);
    EXPECT(entry_of(&a, 0, 4, 1), ref_tag(0, paddr(a.pc, 2), 4, no_history));
    EXPECT(entry_of(&a, 0, 4, 2), 4);
    EXPECT(entry_of(&a, 0, 4, 4), 2);
    EXPECT(thread_reg(0, REG_ALLOC), 8);

    o = PREDICT(a);
    SLOT(o, 0, 1, 1, 4, 0);
    idle(2);
    EXPECT(thread_reg(0, REG_TRAIN), 12);
    EXPECT(thread_reg(0, REG_MISP), 11);
}

/* ==========================================================================
 * Live slots, slot 1 and the base counters of both slots
 * ========================================================================== */

static void case_slots(void)
{
    blk_t  q = blk(0, 0, 0x5550, 1, 2, 6);
    blk_t  q2 = blk(0, 1, 0x5550, 3, 2, 6);
    blk_t  q3 = blk(0, 2, 0x5550, 2, 2, 6);
    blk_t  q4 = blk(0, 3, 0x5550, 1, 2, 6);
    seen_t o;
    int    ready;

    boot(&size_default);

    /* Slot 0 alone; slot 1 fields stay 0 */
    o = ROUND(q, 1, &ready);
    SLOT(o, 0, 0, 0, 0, 0);
    SLOT(o, 1, 0, 0, 0, 0);
    EXPECT(entry_of(&q, 0, 1, 0), 1);
    EXPECT(entry_of(&q, 1, 1, 0), 0);

    /* Slot 0 right and taken, so slot 1 is not live and does not train */
    o = ROUND(q2, 3, &ready);
    SLOT(o, 0, 1, 0, 1, 1);
    SLOT(o, 1, 0, 0, 0, 0);
    EXPECT(ready, 3);
    EXPECT(entry_of(&q, 0, 1, 2), 5);
    EXPECT(base_of(&q, 1), 1);
    EXPECT(thread_reg(0, REG_TRAIN), 2);
    EXPECT(thread_reg(0, REG_PRED), 3);

    /* Slot 0 invalid, so slot 1 trains in bank 1 */
    o = ROUND(q3, 2, &ready);
    EXPECT(o.rsp_dir, 0);
    EXPECT(o.rsp_conf, 0);
    EXPECT(ready, 0);
    EXPECT(base_of(&q, 1), 2);
    EXPECT(entry_of(&q, 1, 1, 0), 1);
    EXPECT(entry_of(&q, 1, 1, 2), 4);
    EXPECT(thread_reg(0, REG_TRAIN), 3);

    /* An invalid slot 1 does not train even when its outcome is set */
    ROUND(q4, 3, &ready);
    EXPECT(ready, 3);
    EXPECT(base_of(&q, 1), 2);
    EXPECT(thread_reg(0, REG_TRAIN), 4);
}

/* ==========================================================================
 * Use-alternate counter at 7 and 8, and its limits
 * ========================================================================== */

static void case_use_alt(void)
{
    seen_t o;
    blk_t  b;
    int    ftq = 0;

    boot(&size_default);

    /* At 8 the base alternate decides; it is wrong, so 8 to 7 */
    make_fresh(0, ftq, 0x0A000, 5);
    ftq += 2;
    b = blk(0, ftq++, 0x0A000, 1, 5, 0);
    o = ROUND(b, 1, NULL);
    SLOT(o, 0, 0, 0, 1, 1);
    EXPECT(kx_tg_model_use_alt(0), 7);
    EXPECT(read_reg(REG_USE_ALT), 0x87);

    /* At 7 the new provider decides; the alternate is right, so 7 to 8 */
    make_fresh(0, ftq, 0x0A001, 5);
    ftq += 2;
    b = blk(0, ftq++, 0x0A001, 1, 5, 0);
    o = ROUND(b, 0, NULL);
    SLOT(o, 0, 1, 1, 1, 0);
    EXPECT(kx_tg_model_use_alt(0), 8);

    /* Up to 15 and held there */
    for (int k = 2; k < 10; k++) {
        int64_t pc = 0x0A000 + k;

        make_fresh(0, ftq, pc, 5);
        ftq += 2;
        b = blk(0, ftq++, pc, 1, 5, 0);
        o = ROUND(b, 0, NULL);
        SLOT(o, 0, 0, 0, 1, 1);
        EXPECT(kx_tg_model_use_alt(0), k < 9 ? 7 + k : 15);
        if (bench.errors)
            return;
    }
    EXPECT(read_reg(REG_USE_ALT), 0x8F);

    /* Down to 0 and held there; thread 1 keeps its own counter */
    boot(&size_default);
    ftq = 0;
    for (int k = 0; k < 10; k++) {
        int64_t pc = 0x0B000 + k;

        make_fresh(0, ftq, pc, 5);
        ftq += 2;
        b = blk(0, ftq++, pc, 1, 5, 0);
        o = ROUND(b, 1, NULL);
        if (k == 0)
            SLOT(o, 0, 0, 0, 1, 1);
        else
            SLOT(o, 0, 1, 1, 1, 0);
        EXPECT(kx_tg_model_use_alt(0), k < 8 ? 7 - k : 0);
        if (bench.errors)
            return;
    }
    EXPECT(read_reg(REG_USE_ALT), 0x80);
}


/* ==========================================================================
 * Confidence
 * ========================================================================== */

static void case_confidence(void)
{
    blk_t z = blk(0, 0, pc_a ^ 0x100, 1, 3, 0);
    blk_t v = blk(1, 0, 0x9990, 1, 7, 0);

    /* Z's T4 counter from 5 up to 7 and held, then down to 0 and held, with
     * T3 (counter 3) as the alternate. At counter 4 the provider is new and
     * wrong, the alternate right, so use-alternate goes 7 to 8 and the
     * alternate decides at counter 3. */
    static const int outcome[] = {1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0};
    static const int ctr[]     = {5, 6, 7, 7, 6, 5, 4, 3, 2, 1, 0};
    static const int conf[]    = {1, 2, 3, 3, 2, 1, 1, 1, 1, 2, 3};
    static const int alt[]     = {0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0};

    /* Base counter 1 0 1 2 3 3, looked up with tagged prediction off */
    static const int base_out[]  = {0, 1, 1, 1, 1};
    static const int base_dir[]  = {0, 0, 0, 1, 1, 1};
    static const int base_conf[] = {0, 1, 0, 0, 1, 1};

    boot(&size_default);
    chain_to_t4(&z);

    for (int k = 0; k < 11; k++) {
        seen_t o = ROUND(z, outcome[k], NULL);

        SLOT(o, 0, ctr[k] >= 4, conf[k], 4, alt[k]);
        if (bench.errors)
            return;
    }
    EXPECT(entry_of(&z, 0, 4, 2), 0);
    EXPECT(kx_tg_model_use_alt(0), 8);

    for (int k = 0; k < 6; k++) {
        seen_t o;

        v.ftq = k;
        write_reg(REG_CTRL, 0);
        o = PREDICT(v);
        SLOT(o, 0, base_dir[k], base_conf[k], 0, 0);
        write_reg(REG_CTRL, 1);
        if (k < 5)
            commit(&v, base_out[k]);
    }
    EXPECT(base_of(&v, 0), 3);
}

/* ==========================================================================
 * Generation alias
 * ========================================================================== */

/* G allocates T1 entry E, new and taken over a not-taken base. X (G again)
 * hits E at generation 1, then thread 1 blocks that miss E reallocate it.
 * X's rules 1 and 2 train the new owner only after four reallocations, but
 * its use-alternate step and rule 3 apply whatever the generation. */
static void alias_run(int reallocations)
{
    blk_t    x = blk(0, 2, 0x0456700, 1, 0, 0);
    blk_t    h[4];
    uint64_t pg = paddr(x.pc, 0);
    uint64_t ph = paddr(x.pc ^ 0x8, 0);
    int      e_index = ref_index(0, pg, 1, no_history);
    seen_t   o;

    EXPECT(ref_index(1, ph, 1, no_history), e_index);
    EXPECT(ref_tag(1, ph, 1, no_history) == ref_tag(0, pg, 1, no_history), 0);

    boot(&size_default);
    make_fresh(0, 0, x.pc, 0);
    EXPECT(kx_tg_model_entry(1, 0, e_index, 4), 1);

    o = PREDICT(x);
    SLOT(o, 0, 0, 0, 1, 1);
    for (int k = 0; k < reallocations; k++) {
        h[k] = blk(1, k, x.pc ^ 0x8, 1, 0, 0);
        request(&h[k], 0, 0, __LINE__);
    }
    idle(3);
    for (int k = 0; k < reallocations; k++) {
        put_cmt(&h[k], 1);
        tick();
    }
    idle(3);
    EXPECT(kx_tg_model_entry(1, 0, e_index, 4), (1 + reallocations) & 3);
    EXPECT(kx_tg_model_entry(1, 0, e_index, 1), ref_tag(1, ph, 1, no_history));
    EXPECT(kx_tg_model_entry(1, 0, e_index, 2), 4);
    EXPECT(read_reg(REG_ALLOC + THREAD_SPAN), reallocations);

    commit(&x, 1);
    EXPECT(kx_tg_model_entry(1, 0, e_index, 2), reallocations == 4 ? 5 : 4);
    EXPECT(kx_tg_model_entry(1, 0, e_index, 3), reallocations == 4 ? 1 : 0);
    EXPECT(kx_tg_model_entry(1, 0, e_index, 1), ref_tag(1, ph, 1, no_history));
    EXPECT(kx_tg_model_use_alt(0), 7);
    EXPECT(kx_tg_model_use_alt(1), 8);
    EXPECT(entry_of(&x, 0, 2, 0), 1);
    EXPECT(thread_reg(0, REG_ALLOC), 2);
}

static void case_gen_alias(void)
{
    alias_run(4);
    alias_run(3);
    alias_run(1);
}

/* ==========================================================================
 * Visibility of commits
 * ========================================================================== */

static void case_visibility(void)
{
    blk_t  v[6];
    seen_t seen[7];

    for (int k = 0; k < 6; k++)
        v[k] = blk(0, k, 0x3C3C, 1, 4, 0);

    boot(&size_default);
    PREDICT(v[0]);

    /* A right commit in c moves the base counter 1 to 0; requests from c
     * to c+4 */
    put_cmt(&v[0], 0);
    for (int j = 0; j < 7; j++) {
        if (j < 5)
            put_req(&v[j + 1], 0, 0);
        seen[j] = tick();
        if (j < 5)
            EXPECT(seen[j].ready, 3);
    }
    for (int k = 1; k <= 5; k++) {
        EXPECT(seen[k + 1].rsp_valid, 1);
        EXPECT(seen[k + 1].rsp_ftq, k);
        SLOT(seen[k + 1], 0, 0, k <= 3 ? 0 : 1, 0, 0);
    }

    /* Back-to-back commits of one counter and one entry: the second starts
     * from the first's result */
    put_cmt(&v[1], 1);
    tick();
    put_cmt(&v[2], 1);
    tick();
    idle(3);
    EXPECT(base_of(&v[0], 0), 2);
    EXPECT(entry_of(&v[0], 0, 1, 0), 1);
    EXPECT(entry_of(&v[0], 0, 1, 4), 2);
    EXPECT(thread_reg(0, REG_ALLOC), 2);
    EXPECT(thread_reg(0, REG_TRAIN), 3);
}

/* ==========================================================================
 * Allocation stall
 * ========================================================================== */

static void case_stall(void)
{
    blk_t  s = blk(0, 0, 0x6060, 1, 1, 0);
    blk_t  s1 = blk(0, 1, 0x6060, 1, 1, 0);
    blk_t  u = blk(1, 0, 0x7070, 1, 1, 0);
    seen_t o;

    boot(&size_default);
    PREDICT(s);

    /* A misprediction at base holds both bits low in c+2 only */
    put_cmt(&s, 1);
    put_read(REG_STATUS);
    o = tick();
    EXPECT(o.ready, 3);
    EXPECT(o.prdata, 0);
    put_read(REG_STATUS);
    o = tick();
    EXPECT(o.ready, 3);
    EXPECT(o.prdata, 0);
    put_read(REG_STATUS);
    put_req(&u, 0, 0);
    o = tick();
    EXPECT(o.ready, 0);
    EXPECT(o.prdata, 4);
    put_read(REG_STATUS);
    put_req(&u, 0, 0);
    o = tick();
    EXPECT(o.ready, 3);
    EXPECT(o.prdata, 0);
    o = tick();
    EXPECT(o.rsp_valid, 0);
    o = tick();
    EXPECT(o.rsp_valid, 1);
    EXPECT(o.rsp_thread, 1);
    EXPECT(thread_reg(1, REG_PRED), 1);

    /* A right prediction gives none. The commit meets a response of the
     * other thread at the same index (with the wrap bit set) and still
     * trains. */
    {
        blk_t u1 = blk(1, 64 + 1, 0x7070, 1, 1, 0);

        PREDICT(s1);
        put_req(&u1, 0, 0);
        tick();
        tick();
        put_cmt(&s1, 1);
        o = tick();
        EXPECT(o.rsp_valid, 1);
        EXPECT(o.rsp_thread, 1);
        EXPECT(o.rsp_ftq, 65);
        EXPECT(tick().ready, 3);
        EXPECT(tick().ready, 3);
        idle(2);
        EXPECT(thread_reg(0, REG_TRAIN), 2);
    }
}

/* ==========================================================================
 * Tagged prediction enable
 * ========================================================================== */

static void case_enable(void)
{
    blk_t  k0 = blk(0, 0, 0x2A2A, 1, 9, 0);
    blk_t  k1 = blk(0, 1, 0x2A2A, 1, 9, 0);
    blk_t  k2 = blk(0, 2, 0x2A2A, 1, 9, 0);
    blk_t  m0 = blk(1, 0, 0x3B3B, 1, 9, 0);
    blk_t  m1 = blk(1, 1, 0x3B3B, 1, 9, 0);
    seen_t o;

    boot(&size_default);
    ROUND(k0, 1, NULL);
    request(&m0, 0, 0, __LINE__);
    request(&m1, 0, 0, __LINE__);
    idle(2);

    /* CTRL.EN cleared in w: the request and commit of w-1 see 1, those of
     * w see 0 */
    put_req(&k1, 0, 0);
    put_cmt(&m0, 0);
    tick();
    put_req(&k2, 0, 0);
    put_cmt(&m1, 1);
    put_write(REG_CTRL, 0);
    tick();
    o = tick();
    EXPECT(o.rsp_ftq, 1);
    SLOT(o, 0, 1, 0, 1, 1);
    o = tick();
    EXPECT(o.rsp_ftq, 2);
    SLOT(o, 0, 1, 0, 0, 0);
    EXPECT(o.ready, 3);
    idle(2);
    EXPECT(thread_reg(1, REG_TRAIN), 1);
    EXPECT(thread_reg(1, REG_ALLOC), 0);
    EXPECT(base_of(&m0, 0), 0);
    EXPECT(read_reg(REG_CTRL), 0);
    write_reg(REG_CTRL, 1);
    EXPECT(read_reg(REG_CTRL), 1);
}

/* ==========================================================================
 * Redirect and repair
 * ========================================================================== */

static void case_redirect(void)
{
    blk_t  b0 = blk(0, 0, 0x1010, 1, 0, 0);
    blk_t  b1 = blk(0, 1, 0x1010, 1, 0, 0);
    blk_t  b2 = blk(0, 2, 0x1010, 1, 0, 0);
    blk_t  u0 = blk(1, 0, 0x2020, 1, 0, 0);
    seen_t o;

    boot(&size_default);

    /* b0 in r-2, b1 in r-1 and b2 in r, which redirects to b0 */
    put_req(&b0, 1, 1);
    tick();
    put_req(&b1, 2, 1);
    tick();
    put_req(&b2, 1, 1);
    put_rdr(0, 0);
    put_read(REG_STATUS);
    o = tick();
    EXPECT(o.ready, 3);
    EXPECT(o.rsp_valid, 1);
    EXPECT(o.rsp_ftq, 0);
    EXPECT(o.prdata, 0);
    EXPECT(kx_tg_model_history(0, 0), 1);
    EXPECT(kx_tg_model_history(0, 1), 0);
    EXPECT(kx_tg_model_hash(0, 0, 0, 1, 0, 0, 0), 1);
    EXPECT(kx_tg_model_hash(0, 0, 0, 4, 1, 0, 0), 3);

    /* r+1 and r+2: thread 0 held, squashed responses missing, thread 1 on */
    put_req(&u0, 0, 0);
    put_read(REG_STATUS);
    o = tick();
    EXPECT(o.ready, 2);
    EXPECT(o.rsp_valid, 0);
    EXPECT(o.prdata, 1);
    put_req(&b1, 1, 0);
    put_read(REG_STATUS);
    o = tick();
    EXPECT(o.ready, 2);
    EXPECT(o.rsp_valid, 0);
    EXPECT(o.prdata, 1);

    /* r+3: thread 0 accepted again, with the point's resolved bit */
    put_req(&b1, 1, 0);
    put_read(REG_STATUS);
    o = tick();
    EXPECT(o.ready, 3);
    EXPECT(o.rsp_valid, 1);
    EXPECT(o.rsp_thread, 1);
    EXPECT(o.prdata, 0);
    EXPECT(kx_tg_model_history(0, 0), 0);
    EXPECT(kx_tg_model_history(0, 1), 1);
    EXPECT(kx_tg_model_fold(0, 0, 1), 2);
    tick();
    o = tick();
    EXPECT(o.rsp_valid, 1);
    EXPECT(o.rsp_ftq, 1);
    EXPECT(thread_reg(0, REG_PRED), 2);
    EXPECT(thread_reg(0, REG_RDR), 1);
    EXPECT(thread_reg(1, REG_PRED), 1);

    /* Both threads in one cycle */
    put_rdr(0, 1);
    put_rdr(1, 0);
    tick();
    put_read(REG_STATUS);
    o = tick();
    EXPECT(o.ready, 0);
    EXPECT(o.prdata, 3);
    o = tick();
    EXPECT(o.ready, 0);
    o = tick();
    EXPECT(o.ready, 3);
    EXPECT(kx_tg_model_history(0, 0), 0);
    EXPECT(kx_tg_model_history(0, 1), 1);
    EXPECT(thread_reg(1, REG_RDR), 1);

    /* A second redirect in r+1 restarts the repair */
    put_rdr(0, 1);
    EXPECT(tick().ready, 3);
    put_rdr(0, 1);
    EXPECT(tick().ready, 2);
    EXPECT(tick().ready, 2);
    put_read(REG_STATUS);
    o = tick();
    EXPECT(o.ready, 2);
    EXPECT(o.prdata, 1);
    EXPECT(tick().ready, 3);
    EXPECT(thread_reg(0, REG_RDR), 4);

    /* The redirect reads the checkpoint before the request of its cycle
     * writes it */
    FLAGS(ERR_REQ_LIVE);
    put_req(&b1, 1, 1);
    put_rdr(0, 1);
    EXPECT(tick().ready, 3);
    EXPECT(kx_tg_model_history(0, 0), 0);
    EXPECT(kx_tg_model_history(0, 1), 1);
    idle(2);
    EXPECT(tick().rsp_valid, 0);

    /* The squashed b2 wrote its bit and its checkpoint. Every block
     * accepted after b2 is now dead. */
    FLAGS(ERR_RDR_POINT);
    put_rdr(0, 2);
    tick();
    EXPECT(kx_tg_model_history(0, 0), 1);
    EXPECT(kx_tg_model_history(0, 1), 1);
    EXPECT(kx_tg_model_history(0, 2), 0);
    EXPECT(kx_tg_model_history(0, 3), 1);
    idle(2);
}

/* ==========================================================================
 * Registers
 * ========================================================================== */

static void case_registers(void)
{
    static const int unmapped[] = {0x024, 0x03C, 0x05C, 0x07C, 0x09C, 0x0C0, 0x100, 0xFFC};
    static const int mapped[]   = {0x000, 0x004, 0x008, 0x00C, 0x020, 0x058, 0x080, 0x098};
    blk_t  b = blk(0, 0, 0x4242, 3, 1, 5);
    blk_t  u = blk(1, 0, 0x4343, 1, 1, 0);
    seen_t o;

    boot(&size_default);

    /* Map */
    EXPECT(read_reg(REG_ID), 0x4B540100);
    EXPECT(read_reg(REG_ID + 3), 0x4B540100);
    EXPECT(read_reg(REG_CTRL + 2), 1);
    for (int k = 0; k < 8; k++) {
        put_read(unmapped[k]);
        o = tick();
        EXPECT(o.pslverr, 1);
        EXPECT(o.prdata, 0);
        put_read(mapped[k]);
        EXPECT(tick().pslverr, 0);
    }

    /* Writes: read-only ignored, unmapped flagged, setup phase inert */
    put_write(REG_ID, 0);
    EXPECT(tick().pslverr, 0);
    EXPECT(read_reg(REG_ID), 0x4B540100);
    put_write(0x100, 0);
    EXPECT(tick().pslverr, 1);
    write_reg(REG_PRED, 5);
    EXPECT(read_reg(REG_PRED), 0);
    bench.in.apb_psel = 1;
    bench.in.apb_pwrite = 1;
    bench.in.apb_paddr = REG_CTRL;
    tick();
    EXPECT(read_reg(REG_CTRL), 1);
    write_reg(REG_CTRL, 0);
    EXPECT(read_reg(REG_CTRL), 0);
    write_reg(REG_CTRL, 0xFFFFFFFD);
    EXPECT(read_reg(REG_CTRL), 1);
    EXPECT(read_reg(REG_STATUS), 0);
    EXPECT(read_reg(REG_USE_ALT), 0x88);

    /* Response counts land in a+2 */
    put_req(&b, 0, 0);
    tick();
    EXPECT(read_reg(REG_PRED), 0);
    EXPECT(read_reg(REG_PRED), 0);
    EXPECT(read_reg(REG_PRED), 2);
    EXPECT(read_reg(REG_PROV), 2);
    EXPECT(read_reg(REG_ALT), 0);

    /* Commit counts land in c+3: slot 0 right, slot 1 mispredicted */
    put_cmt(&b, 2);
    tick();
    EXPECT(read_reg(REG_TRAIN), 0);
    EXPECT(read_reg(REG_TRAIN), 0);
    EXPECT(read_reg(REG_TRAIN), 0);
    EXPECT(read_reg(REG_TRAIN), 2);
    EXPECT(read_reg(REG_MISP), 1);
    EXPECT(read_reg(REG_ALLOC), 1);
    EXPECT(read_reg(REG_FAIL), 0);

    /* Redirect counts land in r */
    PREDICT(u);
    put_rdr(1, 0);
    put_read(REG_RDR + THREAD_SPAN);
    EXPECT(tick().prdata, 0);
    EXPECT(read_reg(REG_RDR + THREAD_SPAN), 1);
    EXPECT(read_reg(REG_RDR), 0);
    idle(2);

    /* CTRL.CLR in w: counts landing in w are lost, those of w+1 kept */
    for (int k = 1; k <= 3; k++) {
        blk_t c = blk(0, k, 0x4444, 1, 1, 0);

        put_req(&c, 0, 0);
        if (k == 3)
            EXPECT(read_reg(REG_PRED), 2);
        else
            tick();
    }
    put_write(REG_CTRL, 3);
    tick();
    EXPECT(read_reg(REG_PRED), 0);
    EXPECT(read_reg(REG_PRED), 1);
    EXPECT(read_reg(REG_PROV), 1);
    EXPECT(read_reg(REG_TRAIN), 0);
    EXPECT(read_reg(REG_RDR + THREAD_SPAN), 0);
    EXPECT(read_reg(REG_CTRL), 1);
    EXPECT(read_reg(REG_USE_ALT), 0x88);
}

/* ==========================================================================
 * Protocol errors
 * ========================================================================== */

static void case_protocol(void)
{
    blk_t    big = blk(0, 50, 0x1111, 1, 0, 0);
    blk_t    r0 = blk(1, 3, 0x2220, 1, 4, 0);
    blk_t    r1 = blk(1, 3, 0x3330, 1, 4, 0);
    blk_t    r4 = blk(1, 4, 0x3330, 1, 4, 0);
    blk_t    never = blk(0, 30, 0x5150, 1, 2, 0);
    blk_t    again = blk(0, 5, 0x4440, 1, 2, 0);
    blk_t    old6 = blk(0, 6, 0x4640, 1, 2, 0);
    blk_t    p7 = blk(0, 7, 0x4740, 1, 2, 0);
    blk_t    f8 = blk(0, 8, 0x5550, 1, 2, 0);
    blk_t    f8_other = blk(0, 8, 0x6660, 1, 2, 0);
    blk_t    d9 = blk(0, 9, 0x7770, 3, 5, 5);
    blk_t    n10 = blk(0, 10, 0x7780, 1, 0, 0);
    int      h1[256] = {1};
    uint64_t p_r0 = paddr(r0.pc, 4);
    seen_t   o;

    boot(&size_default);

    /* req_index: responds, no record, no checkpoint */
    FLAGS(ERR_REQ_INDEX);
    o = predict_at(&big, 1, 1, __LINE__);
    EXPECT(o.rsp_ftq, 50);
    SLOT(o, 0, 0, 0, 0, 0);
    FLAGS(ERR_CMT_RECORD);
    EXPECT(commit(&big, 1), 3);
    tick();
    EXPECT(thread_reg(0, REG_TRAIN), 0);
    EXPECT(thread_reg(0, REG_PRED), 1);

    /* rdr_point at index 50: head kept, repair as usual */
    FLAGS(ERR_RDR_POINT);
    put_rdr(0, 50);
    tick();
    EXPECT(kx_tg_model_history(0, 0), 1);
    EXPECT(tick().ready, 2);
    EXPECT(tick().ready, 2);
    EXPECT(tick().ready, 3);

    /* rdr_point never requested: head from the reset checkpoint */
    FLAGS(ERR_RDR_POINT);
    put_rdr(0, 20);
    tick();
    EXPECT(kx_tg_model_history(0, 0), 0);
    idle(2);

    /* req_live: the second request takes the checkpoint and the record */
    PREDICT(r0);
    FLAGS(ERR_REQ_LIVE);
    predict_at(&r1, 1, 1, __LINE__);
    predict_at(&r4, 1, 0, __LINE__);
    put_rdr(1, 3);
    tick();
    EXPECT(kx_tg_model_history(1, 0), 1);
    idle(2);

    /* cmt_record for r0, whose record r1 overwrote: the commit's own fields
     * with r1's folds */
    FLAGS(ERR_CMT_RECORD);
    commit(&r0, 1);
    tick();
    EXPECT(kx_tg_model_base(ref_base(1, p_r0)), 2);
    EXPECT(kx_tg_model_entry(1, 0, ref_index(1, p_r0, 1, h1), 0), 1);
    EXPECT(kx_tg_model_entry(1, 0, ref_index(1, p_r0, 1, h1), 1), ref_tag(1, p_r0, 1, h1));
    EXPECT(kx_tg_model_entry(1, 0, ref_index(1, p_r0, 1, no_history), 0), 0);
    commit(&r1, 0);
    tick();
    EXPECT(base_of(&r1, 0), 0);

    /* The dead r4 still trains from its record */
    FLAGS(ERR_CMT_RECORD);
    commit(&r4, 0);
    tick();
    EXPECT(thread_reg(1, REG_TRAIN), 3);

    /* rdr_point to a committed block */
    FLAGS(ERR_RDR_POINT);
    put_rdr(1, 3);
    tick();
    idle(2);

    /* cmt_record never requested: nothing trains and nothing stalls */
    FLAGS(ERR_CMT_RECORD);
    EXPECT(commit(&never, 1), 3);
    tick();
    EXPECT(thread_reg(0, REG_TRAIN), 0);

    /* cmt_record in the block's own response cycle: the record written
     * before is valid, but nothing trains */
    ROUND(again, 0, NULL);
    EXPECT(thread_reg(0, REG_TRAIN), 1);
    request(&again, 0, 0, __LINE__);
    tick();
    FLAGS(ERR_CMT_RECORD);
    put_cmt(&again, 1);
    EXPECT(tick().rsp_valid, 1);
    EXPECT(tick().ready, 3);
    EXPECT(tick().ready, 3);
    tick();
    EXPECT(thread_reg(0, REG_TRAIN), 1);
    EXPECT(base_of(&again, 0), 0);

    /* cmt_record of a squashed block trains from the stale record */
    ROUND(old6, 0, NULL);
    put_req(&p7, 0, 0);
    tick();
    put_req(&old6, 0, 0);
    tick();
    put_rdr(0, 7);
    o = tick();
    EXPECT(o.rsp_ftq, 7);
    idle(3);
    FLAGS(ERR_CMT_RECORD);
    commit(&old6, 0);
    tick();
    EXPECT(thread_reg(0, REG_TRAIN), 3);
    EXPECT(base_of(&old6, 0), 0);

    /* rdr_point to a block without a response yet */
    put_req(&n10, 0, 0);
    tick();
    FLAGS(ERR_RDR_POINT);
    put_rdr(0, 10);
    tick();
    idle(3);

    /* cmt_fields: trains at the committed address */
    PREDICT(f8);
    FLAGS(ERR_CMT_FIELDS);
    commit(&f8_other, 0);
    tick();
    EXPECT(base_of(&f8_other, 0), 0);
    EXPECT(base_of(&f8, 0), 1);

    /* slot_off: the shared base counter takes slot 1's step from 1 */
    FLAGS(ERR_SLOT_OFF);
    o = predict_at(&d9, 0, 0, __LINE__);
    SLOT(o, 0, 0, 0, 0, 0);
    SLOT(o, 1, 0, 0, 0, 0);
    FLAGS(ERR_SLOT_OFF);
    EXPECT(commit(&d9, 2), 0);
    tick();
    EXPECT(base_of(&d9, 0), 2);
    EXPECT(entry_of(&d9, 1, 1, 0), 1);
    EXPECT(entry_of(&d9, 0, 1, 0), 0);
    EXPECT(thread_reg(0, REG_TRAIN), 6);
}

/* ==========================================================================
 * Small build
 * ========================================================================== */

static void case_small_build(void)
{
    blk_t  a = blk(0, 0, 0x1B5, 1, 6, 0);
    blk_t  a1 = blk(0, 1, 0x1B5, 1, 6, 0);
    blk_t  high = blk(1, 4, 0x1B5, 1, 6, 0);
    seen_t o;

    boot(&size_small);

    /* Widths: base index 4 bits, thread at bit 3; bank index 3 bits */
    EXPECT(kx_tg_model_hash(1, 0, 0, 0, 0, 0, 0), 8);
    EXPECT(kx_tg_model_hash(1, 0, 0, 1, 0, 0, 0), 4);
    EXPECT(kx_tg_model_hash(0, 0, 0xF, 0, 0, 0, 0), 0xF);
    EXPECT(kx_tg_model_hash(0, 1, 0, 0, 0, 0, 0), 1);
    EXPECT(kx_tg_model_hash(0, 0, 0, 1, 0, 1, 1), 1);
    EXPECT(kx_tg_model_hash(0, 0, 0, 1, 1, 1, 1), 3);
    for (int k = 0; k < 100; k++) {
        int64_t  pc = ((int64_t)rand() << 16 ^ rand()) & 0x3FFFFFFFFll;
        int      off = rand() & 15;
        uint64_t p = paddr(pc, off);

        EXPECT(kx_tg_model_hash(k & 1, pc, off, 0, 0, 0, 0), ref_base(k & 1, p));
        for (int i = 1; i <= 4; i++) {
            EXPECT(kx_tg_model_hash(k & 1, pc, off, i, 0, 0, 0),
                   ref_index(k & 1, p, i, no_history));
            EXPECT(kx_tg_model_hash(k & 1, pc, off, i, 1, 0, 0),
                   ref_tag(k & 1, p, i, no_history));
        }
    }

    /* Allocation and a hit */
    o = ROUND(a, 1, NULL);
    SLOT(o, 0, 0, 0, 0, 0);
    EXPECT(entry_of(&a, 0, 1, 0), 1);
    o = PREDICT(a1);
    SLOT(o, 0, 1, 0, 1, 1);

    /* Index 4 is past the FTQ */
    FLAGS(ERR_REQ_INDEX);
    o = PREDICT(high);
    EXPECT(o.rsp_ftq, 4);
    FLAGS(ERR_RDR_POINT);
    put_rdr(1, 4);
    tick();
    idle(2);
}

/* ==========================================================================
 * Main
 * ========================================================================== */

typedef struct {
    const char *name;
    void (*run)(void);
} case_t;

static const case_t cases[] = {
    {"hash_values",    case_hash_values},
    {"folds",          case_folds},
    {"history_insert", case_history_insert},
    {"reset",          case_reset},
    {"tagged_hits",    case_tagged_hits},
    {"training",       case_training},
    {"slots",          case_slots},
    {"use_alt",        case_use_alt},
    {"confidence",     case_confidence},
    {"gen_alias",      case_gen_alias},
    {"visibility",     case_visibility},
    {"stall",          case_stall},
    {"enable",         case_enable},
    {"redirect",       case_redirect},
    {"registers",      case_registers},
    {"protocol",       case_protocol},
    {"small_build",    case_small_build},
};

int main(void)
{
    int n = (int)(sizeof cases / sizeof cases[0]);
    int failed = 0;

    for (int i = 0; i < n; i++) {
        bench.errors = 0;
        bench.check_flags = 0;
        cases[i].run();
        if (bench.errors) {
            printf("FAIL %s %s\n", cases[i].name, bench.reason);
            failed++;
        } else {
            printf("PASS %s\n", cases[i].name);
        }
    }
    return failed ? 1 : 0;
}
