/* ==========================================================================
 * test_uc_model.c : hand-worked self-test of the Kalix-UC model
 * ========================================================================== */

#include <stdio.h>
#include <string.h>

#include "kx_uc_model.h"

/* --------------------------------------------------------------------------
 * Checks
 * -------------------------------------------------------------------------- */

static int case_errors;
static int total_errors;

static void expect(const char *what, long long actual, long long expected,
                   int line)
{
    if (actual == expected)
        return;
    if (case_errors < 8)
        fprintf(stderr, "    line %d: %s = %lld, expected %lld\n", line,
                what, actual, expected);
    case_errors++;
}

#define EXPECT(actual, expected) \
    expect(#actual, (long long)(actual), (long long)(expected), __LINE__)

/* The model must have flagged exactly n design errors since the last call. */
static void expect_flags(int n, int line)
{
    int seen = kx_uc_model_errors();

    if (seen != n) {
        if (case_errors < 8)
            fprintf(stderr, "    line %d: %d model flags, expected %d (%s)\n",
                    line, seen, n, kx_uc_model_error_text());
        case_errors++;
    }
    kx_uc_model_clear_errors();
}

#define FLAGS(n) expect_flags(n, __LINE__)

/* --------------------------------------------------------------------------
 * One cycle of stimulus
 * -------------------------------------------------------------------------- */

typedef struct {
    int      flush, flush_all, flush_thread;
    int      inv;
    uint64_t inv_line;
    int      evict, evict_set, evict_ways;
    int      place, place_ways;
    int      end, commit;
    int      req, req_thread, req_ftq, req_entry, req_exit;
    uint64_t req_addr;
    int      pop;
    int      rdr, rdr_thread;
    int      fill, fill_thread, fill_first, fill_last, fill_entry, fill_ticket;
    int      fill_count, fill_end;
    uint64_t fill_addr;
    int      fill_off[6];
    uint64_t fill_pay[6];
    int      apb, apb_write, apb_addr;
    uint32_t apb_wdata;
} cycle_t;

static uint32_t apb_rdata;
static int      apb_slverr;
static int      exp_evict, exp_place, exp_commit;

static void cycle(const cycle_t *c)
{
    uint32_t defined;

    if (c->apb)
        apb_rdata = kx_uc_model_apb(c->apb_write, c->apb_addr, c->apb_wdata,
                                    &apb_slverr, &defined);
    kx_uc_model_kills(c->flush, c->flush_all, c->flush_thread, c->inv,
                      c->inv_line, c->evict, c->evict_set, c->evict_ways,
                      c->place, c->place_ways, c->end, c->commit, &exp_evict,
                      &exp_place, &exp_commit);
    if (c->req)
        kx_uc_model_request(c->req_thread, c->req_ftq, c->req_addr,
                            c->req_entry, c->req_exit);
    if (c->pop)
        kx_uc_model_rsp_pop();
    if (c->rdr)
        kx_uc_model_redirect(c->rdr_thread);
    if (c->fill) {
        for (int i = 0; i < 6; i++)
            kx_uc_model_fill_uop(i, c->fill_pay[i], c->fill_off[i]);
        kx_uc_model_fill(c->fill_thread, c->fill_first, c->fill_last,
                         c->fill_addr, c->fill_entry, c->fill_ticket,
                         c->fill_count, c->fill_end);
    }
    kx_uc_model_end_cycle();
}

static void idle(int n)
{
    cycle_t c;

    memset(&c, 0, sizeof c);
    while (n-- > 0)
        cycle(&c);
}

static uint32_t reg_read(int addr)
{
    cycle_t c;

    memset(&c, 0, sizeof c);
    c.apb      = 1;
    c.apb_addr = addr;
    cycle(&c);
    return apb_rdata;
}

static void reg_write(int addr, uint32_t data)
{
    cycle_t c;

    memset(&c, 0, sizeof c);
    c.apb       = 1;
    c.apb_write = 1;
    c.apb_addr  = addr;
    c.apb_wdata = data;
    cycle(&c);
}

/* Beat with offsets offs[0..count-1]; payloads are 0x100 * line + slot. */
static void set_beat(cycle_t *c, int thread, int first, int last,
                     uint64_t addr, int entry, int ticket, int count,
                     const int *offs, int end)
{
    c->fill        = 1;
    c->fill_thread = thread;
    c->fill_first  = first;
    c->fill_last   = last;
    c->fill_addr   = addr;
    c->fill_entry  = entry;
    c->fill_ticket = ticket;
    c->fill_count  = count;
    c->fill_end    = end;
    for (int i = 0; i < 6 && i < count; i++) {
        c->fill_off[i] = offs[i];
        c->fill_pay[i] = ((uint64_t)offs[i] << 32) | (uint64_t)(0x100 * first + i);
    }
}

static void beat(int thread, int first, int last, uint64_t addr, int entry,
                 int ticket, int count, const int *offs, int end)
{
    cycle_t c;

    memset(&c, 0, sizeof c);
    c.fill        = 1;
    c.fill_thread = thread;
    c.fill_first  = first;
    c.fill_last   = last;
    c.fill_addr   = addr;
    c.fill_entry  = entry;
    c.fill_ticket = ticket;
    c.fill_count  = count;
    c.fill_end    = end;
    for (int i = 0; i < 6 && i < count; i++) {
        c.fill_off[i] = offs[i];
        c.fill_pay[i] = ((uint64_t)offs[i] << 32) | (uint64_t)(0x100 * first + i);
    }
    cycle(&c);
}

static void place(int ways)
{
    cycle_t c;

    memset(&c, 0, sizeof c);
    c.place      = 1;
    c.place_ways = ways;
    cycle(&c);
}

static void evict(int set, int ways)
{
    cycle_t c;

    memset(&c, 0, sizeof c);
    c.evict      = 1;
    c.evict_set  = set;
    c.evict_ways = ways;
    cycle(&c);
}

static void end_install(int commit)
{
    cycle_t c;

    memset(&c, 0, sizeof c);
    c.end    = 1;
    c.commit = commit;
    cycle(&c);
}

/* Place in the cycle in which the run reaches the head, one write per
 * line while the port is free, and the committing end. */
static void install(int ways)
{
    int lines = 0;

    for (int w = 0; w < 8; w++)
        lines += (ways >> w) & 1;
    place(ways);
    idle(lines);
    end_install(1);
}

static void request(int thread, int ftq, uint64_t addr, int entry, int exit_off)
{
    cycle_t c;

    memset(&c, 0, sizeof c);
    c.req        = 1;
    c.req_thread = thread;
    c.req_ftq    = ftq;
    c.req_addr   = addr;
    c.req_entry  = entry;
    c.req_exit   = exit_off;
    cycle(&c);
}

typedef struct {
    int thread, ftq, hit, last, count, end, part;
} rsp_view_t;

/* Head response, popped by a handshake cycle. */
static int response(rsp_view_t *r)
{
    int64_t accepted;
    cycle_t c;

    memset(r, 0, sizeof *r);
    if (!kx_uc_model_rsp_head(&r->thread, &r->ftq, &r->hit, &r->last,
                              &r->count, &r->end, &r->part, &accepted))
        return 0;
    memset(&c, 0, sizeof c);
    c.pop = 1;
    cycle(&c);
    return 1;
}

static int uop_offset(int slot)
{
    uint64_t payload;
    int      offset;

    kx_uc_model_rsp_uop(slot, &payload, &offset);
    return offset;
}

/* --------------------------------------------------------------------------
 * Windows used below
 * -------------------------------------------------------------------------- */

/* Window of set s and tag g at 32 sets */
#define WIN(g, s) ((((uint64_t)(g)) << 5) | (uint64_t)(s))

static const int offs_a[6] = {4, 4, 8, 12, 16, 20};
static const int offs_b[6] = {20, 24};
static const int offs_br[6] = {0, 4, 8, 12, 16, 20};

static void fill_two_line(int thread, uint64_t addr, int ticket)
{
    beat(thread, 1, 0, addr, 4, ticket, 6, offs_a, 0);
    beat(thread, 0, 1, addr, 0, 0, 2, offs_b, 28);
}

/* --------------------------------------------------------------------------
 * Cases
 * -------------------------------------------------------------------------- */

static void case_reset_values(void)
{
    EXPECT(reg_read(KX_UC_REG_ID), 0x4B550100u);
    EXPECT(reg_read(KX_UC_REG_CTRL), 7);
    EXPECT(reg_read(KX_UC_REG_FILL_WAIT), 4);
    EXPECT(reg_read(KX_UC_REG_STATUS), 0);
    EXPECT(reg_read(0x018), 0);
    EXPECT(apb_slverr, 1);
    EXPECT(reg_read(0x06C), 0);
    EXPECT(apb_slverr, 0);
    EXPECT(reg_read(0x0B0), 0);
    EXPECT(apb_slverr, 1);
    reg_write(KX_UC_REG_ID, 0);
    EXPECT(apb_slverr, 0);
    EXPECT(reg_read(KX_UC_REG_ID), 0x4B550100u);
    EXPECT(kx_uc_model_epoch(), 0);
    FLAGS(0);
}

/* Two-line run, hits at three exits, end offsets of section 5.2 */
static void case_two_line_hits(void)
{
    rsp_view_t r;
    uint64_t   w = WIN(5, 3);

    fill_two_line(0, w, 0);
    EXPECT(kx_uc_model_installs_queued(), 1);
    EXPECT(kx_uc_model_reg(KX_UC_REG_STATUS) & 1, 1);
    install(0x03);
    FLAGS(0);
    EXPECT(reg_read(0x040 + KX_UC_REG_INSTALL), 1);

    request(0, 7, w, 4, 31);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 1);
    EXPECT(r.ftq, 7);
    EXPECT(r.count, 6);
    EXPECT(r.last, 0);
    EXPECT(r.end, 0);
    EXPECT(uop_offset(0), 20);
    EXPECT(response(&r), 1);
    EXPECT(r.count, 2);
    EXPECT(r.last, 1);
    EXPECT(r.end, 28);

    request(0, 8, w, 4, 16);
    EXPECT(response(&r), 1);
    EXPECT(r.count, 5);
    EXPECT(r.last, 1);
    EXPECT(r.end, 20);
    EXPECT(kx_uc_model_pending(), 0);

    request(0, 9, w, 4, 20);
    EXPECT(response(&r), 1);
    EXPECT(r.count, 6);
    EXPECT(r.last, 0);
    EXPECT(response(&r), 1);
    EXPECT(r.count, 1);
    EXPECT(r.last, 1);
    EXPECT(r.end, 24);

    /* Other thread, other entry and an exit below the entry miss */
    request(1, 1, w, 4, 31);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 0);
    EXPECT(r.last, 1);
    request(0, 2, w, 8, 31);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 0);
    request(0, 3, w, 4, 3);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 0);

    /* Counters: 6 requests, 3 hits, 6 + 2 + 5 + 6 + 1 micro-ops */
    EXPECT(reg_read(0x040 + KX_UC_REG_REQ), 5);
    EXPECT(reg_read(0x040 + KX_UC_REG_HIT), 3);
    EXPECT(reg_read(0x040 + KX_UC_REG_UOPS), 20);
    EXPECT(reg_read(0x080 + KX_UC_REG_REQ), 1);
    FLAGS(0);
}

/* A branch of 4 bytes at offset 20 ends the run at 24 */
static void case_end_after_branch(void)
{
    rsp_view_t r;
    uint64_t   w = WIN(9, 4);

    beat(0, 1, 1, w, 0, 0, 6, offs_br, 24);
    install(0x01);
    request(0, 0, w, 0, 31);
    EXPECT(response(&r), 1);
    EXPECT(r.count, 6);
    EXPECT(r.last, 1);
    EXPECT(r.end, 24);
    FLAGS(0);
}

/* HIT counts in the cycle after acceptance, CLEAR drops events of its cycle */
static void case_counter_cycles(void)
{
    rsp_view_t r;
    uint64_t   w = WIN(9, 4);
    cycle_t    c;

    reg_write(KX_UC_REG_CTRL, 0x107);
    EXPECT(reg_read(0x040 + KX_UC_REG_REQ), 0);

    request(0, 0, w, 0, 31);
    memset(&c, 0, sizeof c);
    c.apb      = 1;
    c.apb_addr = 0x040 + KX_UC_REG_HIT;
    cycle(&c);
    EXPECT(apb_rdata, 0);
    EXPECT(reg_read(0x040 + KX_UC_REG_HIT), 1);
    EXPECT(reg_read(0x040 + KX_UC_REG_REQ), 1);

    /* A request in the cycle of the clear: REQ lost, HIT counted after it */
    memset(&c, 0, sizeof c);
    c.apb       = 1;
    c.apb_write = 1;
    c.apb_addr  = KX_UC_REG_CTRL;
    c.apb_wdata = 0x107;
    c.req       = 1;
    c.req_addr  = w;
    c.req_exit  = 31;
    cycle(&c);
    EXPECT(reg_read(0x040 + KX_UC_REG_REQ), 0);
    EXPECT(reg_read(0x040 + KX_UC_REG_HIT), 1);
    EXPECT(response(&r), 1);
    EXPECT(response(&r), 1);
    EXPECT(reg_read(0x040 + KX_UC_REG_UOPS), 12);
    FLAGS(0);
}

/* Pseudo-LRU: four one-line runs in ways 0 to 3 touched in order leave
 * tree 0x01, whose way of half 0 is way 0. */
static void case_lru_evict(void)
{
    rsp_view_t r;
    static const int one[6] = {0};

    for (int k = 0; k < 4; k++) {
        beat(0, 1, 1, WIN(k + 1, 1), 0, 0, 1, one, 4);
        install(1 << k);
    }
    FLAGS(0);

    /* Fifth run: no free way in half 0, so the run in way 0 is evicted */
    beat(0, 1, 1, WIN(7, 1), 0, 0, 1, one, 4);
    evict(1, 0x01);
    FLAGS(0);
    install(0x01);
    FLAGS(0);

    /* Ways 1, 2, 3, 0 touched: tree 0x0B points at way 2, where a true
     * LRU would take way 1. A wrong mask is flagged. */
    request(0, 0, WIN(1, 1), 0, 31);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 0);
    beat(0, 1, 1, WIN(8, 1), 0, 0, 1, one, 4);
    evict(1, 0x02);
    FLAGS(1);
    EXPECT(exp_evict, 0x04);
    kx_uc_model_reset();
}

/* Replace frees the old run even while a request holds it */
static void case_replace_held(void)
{
    rsp_view_t r;
    uint64_t   w = WIN(3, 6);
    static const int one[6] = {0};

    beat(0, 1, 1, w, 0, 0, 1, one, 4);
    install(0x01);

    request(0, 1, w, 0, 31);
    beat(0, 1, 1, w, 0, 0, 1, one, 8);
    /* The request is held in way 0 until its handshake */
    evict(6, 0x01);
    EXPECT(kx_uc_model_step_count(KX_UC_STEP_REPLACE_HELD), 1);
    place(0x02);
    FLAGS(0);
    idle(2);
    end_install(1);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 1);
    EXPECT(r.end, 4);
    request(0, 2, w, 0, 31);
    EXPECT(response(&r), 1);
    EXPECT(r.end, 8);

    kx_uc_model_reset();
}

/* Last beat of a one-line run of thread 0 and a request of thread 0 in one
 * cycle, so that the request is accepted in the cycle before the run's
 * first step. */
static void beat_request(uint64_t run, uint64_t hit)
{
    static const int one[6] = {0};
    cycle_t c;

    memset(&c, 0, sizeof c);
    set_beat(&c, 0, 1, 1, run, 0, 0, 1, one, 12);
    c.req        = 1;
    c.req_ftq    = 1;
    c.req_addr   = hit;
    c.req_exit   = 31;
    cycle(&c);
}

/* A step in the cycle after the acceptance of a hit sees neither its touch
 * nor its hold. Runs A to D fill ways 0 to 3 of set 6 (tree 0x01, way 0
 * next). A request hits A in cycle x - 1 and the evict of cycle x frees A.
 * From x + 1 the request holds way 0 and the tree has its touch (0x0B, way
 * 2 next), so the next step evicts C and the place step takes way 2. */
static void case_step_after_hit(void)
{
    rsp_view_t r;
    static const int one[6] = {0};

    for (int k = 0; k < 4; k++) {
        beat(0, 1, 1, WIN(k + 1, 6), 0, 0, 1, one, 4 + k);
        install(1 << k);
    }
    beat_request(WIN(9, 6), WIN(1, 6));
    evict(6, 0x01);
    FLAGS(0);
    /* Way 0 is held and the half full: no place step is possible */
    place(0x01);
    FLAGS(2);
    EXPECT(exp_place, 0);
    kx_uc_model_reset();

    for (int k = 0; k < 4; k++) {
        beat(0, 1, 1, WIN(k + 1, 6), 0, 0, 1, one, 4 + k);
        install(1 << k);
    }
    beat_request(WIN(9, 6), WIN(1, 6));
    evict(6, 0x01);
    evict(6, 0x04);
    place(0x04);
    FLAGS(0);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 1);
    EXPECT(r.end, 4);
    /* The write waited for the held response in its first cycle at most */
    idle(1);
    end_install(1);
    FLAGS(0);
    kx_uc_model_reset();
}

/* Invalidation during a multi-line hit, during an install, at its commit */
static void case_invalidation(void)
{
    rsp_view_t r;
    uint64_t   w = WIN(5, 3);
    cycle_t    c;

    fill_two_line(0, w, 0);
    install(0x03);
    request(0, 1, w, 4, 31);
    memset(&c, 0, sizeof c);
    c.inv      = 1;
    c.inv_line = w >> 1;
    cycle(&c);
    EXPECT(kx_uc_model_epoch(), 0x0101);
    request(0, 2, w, 4, 31);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 1);
    EXPECT(r.count, 6);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 1);
    EXPECT(r.end, 28);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 0);
    EXPECT(reg_read(KX_UC_REG_INV_COUNT), 1);
    EXPECT(reg_read(KX_UC_REG_INV_LINES), 2);

    /* During its writes: the install ends as stale in the cycle after the
     * advance, so a commit there is flagged */
    fill_two_line(0, w, 1);
    place(0x03);
    memset(&c, 0, sizeof c);
    c.inv      = 1;
    c.inv_line = w >> 1;
    cycle(&c);
    end_install(1);
    FLAGS(1);
    EXPECT(exp_commit, 0);

    /* In the commit cycle: the commit sees the advance */
    fill_two_line(0, w, 2);
    place(0x03);
    idle(2);
    memset(&c, 0, sizeof c);
    c.inv      = 1;
    c.inv_line = w >> 1;
    c.end      = 1;
    c.commit   = 0;
    cycle(&c);
    FLAGS(0);
    EXPECT(reg_read(0x040 + KX_UC_REG_DROP + 4 * KX_UC_DROP_STALE), 2);
    request(0, 3, w, 4, 31);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 0);

    /* A ticket that the invalidation made old drops at the last beat */
    fill_two_line(0, w, 2);
    EXPECT(kx_uc_model_installs_queued(), 0);
    EXPECT(reg_read(0x040 + KX_UC_REG_DROP + 4 * KX_UC_DROP_STALE), 3);
    FLAGS(0);
    kx_uc_model_reset();
}

/* Every drop cause at its rule of interface section 7.3 */
static void case_drops(void)
{
    static const int one[6] = {0};
    static const int six[6] = {0, 2, 4, 6, 8, 10};
    static const int bad[6] = {0, 4, 2};
    static const int ten[6] = {10, 10, 10, 10, 10, 10};
    uint64_t lower = WIN(2, 2), upper = WIN(2, 3);
    uint32_t drop1 = 0x080 + KX_UC_REG_DROP;

    /* orphan, restart, malformed kinds, length, cross, off */
    beat(1, 0, 1, lower, 0, 0, 1, one, 4);
    EXPECT(reg_read(drop1 + 4 * KX_UC_DROP_ORPHAN), 1);

    beat(1, 1, 0, lower, 0, 0, 1, one, 0);
    beat(1, 1, 0, lower, 0, 0, 1, one, 0);
    EXPECT(reg_read(drop1 + 4 * KX_UC_DROP_RESTART), 1);
    beat(1, 0, 0, lower, 0, 0, 0, one, 0);
    EXPECT(reg_read(drop1 + 4 * KX_UC_DROP_MALFORM), 1);
    EXPECT(kx_uc_model_open_state(1), 2);
    beat(1, 0, 1, lower, 0, 0, 1, one, 4);
    EXPECT(kx_uc_model_open_state(1), 0);
    EXPECT(reg_read(drop1 + 4 * KX_UC_DROP_ORPHAN), 1);

    beat(1, 1, 1, lower, 0, 0, 3, bad, 8);
    beat(1, 1, 1, lower, 2, 0, 1, one, 4);
    beat(1, 1, 1, lower, 0, 0, 1, one, 0);
    EXPECT(reg_read(drop1 + 4 * KX_UC_DROP_MALFORM), 4);

    beat(1, 1, 0, lower, 0, 0, 6, six, 0);
    beat(1, 0, 0, lower, 0, 0, 6, ten, 0);
    beat(1, 0, 0, lower, 0, 0, 6, ten, 0);
    EXPECT(kx_uc_model_open_state(1), 1);
    beat(1, 0, 1, lower, 0, 0, 1, ten, 12);
    EXPECT(reg_read(drop1 + 4 * KX_UC_DROP_LENGTH), 1);

    beat(1, 1, 1, upper, 0, 0, 6, six, 33);
    EXPECT(reg_read(drop1 + 4 * KX_UC_DROP_CROSS), 1);
    beat(1, 1, 1, lower, 0, 0, 6, six, 63);
    EXPECT(kx_uc_model_installs_queued(), 1);
    install(0x10);
    EXPECT(reg_read(drop1 + 4 * KX_UC_DROP_CROSS), 1);
    beat(1, 1, 1, upper, 0, 0, 6, six, 32);
    EXPECT(kx_uc_model_installs_queued(), 1);
    install(0x10);
    FLAGS(0);

    reg_write(KX_UC_REG_CTRL, 0x3);
    idle(1);
    beat(1, 1, 1, lower, 0, 0, 1, one, 4);
    EXPECT(reg_read(drop1 + 4 * KX_UC_DROP_OFF), 1);
    EXPECT(reg_read(KX_UC_REG_STATUS), 0x00010000);
    reg_write(KX_UC_REG_CTRL, 0x0);
    idle(1);
    beat(0, 1, 1, lower, 0, 1, 1, one, 4);
    EXPECT(reg_read(0x040 + KX_UC_REG_DROP + 4 * KX_UC_DROP_OFF), 1);
    reg_write(KX_UC_REG_CTRL, 0x7);
    idle(1);
    FLAGS(0);
    kx_uc_model_reset();
}

/* Fill buffer shares: two headers per thread while both are active. A
 * release at an install end is seen from the next cycle. */
static void case_space(void)
{
    static const int one[6] = {0};
    uint32_t space0 = 0x040 + KX_UC_REG_DROP + 4 * KX_UC_DROP_SPACE;
    cycle_t  c;

    beat(0, 1, 1, WIN(1, 1), 0, 0, 1, one, 4);

    memset(&c, 0, sizeof c);
    c.place      = 1;
    c.place_ways = 0x01;
    set_beat(&c, 0, 1, 1, WIN(2, 1), 0, 0, 1, one, 4);
    cycle(&c);

    beat(0, 1, 1, WIN(3, 1), 0, 0, 1, one, 4);
    EXPECT(kx_uc_model_reg(space0), 1);

    memset(&c, 0, sizeof c);
    c.end    = 1;
    c.commit = 1;
    set_beat(&c, 0, 1, 1, WIN(4, 1), 0, 0, 1, one, 4);
    cycle(&c);
    FLAGS(0);
    EXPECT(kx_uc_model_reg(space0), 2);
    EXPECT(kx_uc_model_installs_queued(), 1);

    /* Thread 1 takes its own share while thread 0's second run installs */
    memset(&c, 0, sizeof c);
    c.place      = 1;
    c.place_ways = 0x02;
    set_beat(&c, 1, 1, 1, WIN(1, 1), 0, 0, 1, one, 4);
    cycle(&c);
    EXPECT(kx_uc_model_installs_queued(), 2);
    idle(1);
    end_install(1);
    install(0x10);
    EXPECT(kx_uc_model_installs_queued(), 0);
    EXPECT(kx_uc_model_reg(0x080 + KX_UC_REG_INSTALL), 1);
    FLAGS(0);
    kx_uc_model_reset();
}

/* Redirect squashes the rest of a request, the other thread is kept */
static void case_redirect(void)
{
    rsp_view_t r;
    uint64_t   w = WIN(5, 3);
    cycle_t    c;

    fill_two_line(0, w, 0);
    install(0x03);
    request(0, 1, w, 4, 31);
    request(1, 2, w, 4, 31);
    memset(&c, 0, sizeof c);
    c.pop = 1;
    c.rdr = 1;
    c.rdr_thread = 0;
    cycle(&c);
    EXPECT(response(&r), 1);
    EXPECT(r.thread, 1);
    EXPECT(r.ftq, 2);
    EXPECT(kx_uc_model_pending(), 0);
    EXPECT(reg_read(0x040 + KX_UC_REG_UOPS), 6);

    /* A request in the cycle of the redirect is squashed */
    memset(&c, 0, sizeof c);
    c.req = 1;
    c.req_addr = w;
    c.req_entry = 4;
    c.req_exit = 31;
    c.rdr = 1;
    cycle(&c);
    EXPECT(kx_uc_model_pending(), 0);
    FLAGS(0);
    kx_uc_model_reset();
}

/* A change to both threads active kills lines outside their half */
static void case_mode_change(void)
{
    static const int one[6] = {0};
    static const int zero[6] = {0, 0, 0, 0, 0, 0};
    static const int two[6] = {2, 2, 2, 2, 2, 2};
    static const int four[6] = {4, 4, 4, 4, 4, 4};
    int      thread, entry, part;
    uint64_t tag;

    reg_write(KX_UC_REG_CTRL, 0x3);
    idle(1);
    EXPECT(kx_uc_model_epoch(), 0x0100);
    for (int k = 0; k < 4; k++) {
        beat(0, 1, 1, WIN(k + 1, 2), 0, 0, 1, one, 4);
        install(1 << k);
    }
    beat(0, 1, 1, WIN(9, 2), 0, 0, 1, one, 4);
    install(0x10);
    FLAGS(0);
    EXPECT(kx_uc_model_line(2, 4, &thread, &tag, &entry, &part), 1);

    /* A 3-line install in flight over the change ends as stale in the
     * cycle after the change acts */
    beat(0, 1, 0, WIN(10, 2), 0, 0, 6, zero, 0);
    beat(0, 0, 0, WIN(10, 2), 0, 0, 6, two, 0);
    beat(0, 0, 1, WIN(10, 2), 0, 0, 6, four, 8);
    place(0xE0);
    reg_write(KX_UC_REG_CTRL, 0x7);
    idle(1);
    EXPECT(kx_uc_model_epoch(), 0x0201);
    EXPECT(kx_uc_model_line(2, 4, &thread, &tag, &entry, &part), 0);
    EXPECT(kx_uc_model_line(2, 3, &thread, &tag, &entry, &part), 1);
    end_install(0);
    FLAGS(0);
    kx_uc_model_reset();
}

/* Installs back to back: a run acts from the cycle after its last beat or
 * after the end ahead of it, and is visible from its commit cycle. An idle
 * cycle before a step, an end past its writes and a write window stretched
 * by a held hit are worked through. */
static void case_install_timing(void)
{
    static const int one[6] = {0};
    static const int zero[6] = {0, 0, 0, 0, 0, 0};
    static const int two[6] = {2, 2, 2, 2, 2, 2};
    uint64_t a = WIN(1, 5), b = WIN(2, 5);
    rsp_view_t r;
    cycle_t  c;

    beat(0, 1, 1, a, 0, 0, 1, one, 4);
    memset(&c, 0, sizeof c);
    c.place      = 1;
    c.place_ways = 0x01;
    set_beat(&c, 1, 1, 0, b, 0, 0, 6, zero, 0);
    cycle(&c);
    beat(1, 0, 1, b, 0, 0, 6, two, 4);
    end_install(1);
    place(0x30);
    idle(1);
    request(1, 1, b, 0, 31);
    memset(&c, 0, sizeof c);
    c.end        = 1;
    c.commit     = 1;
    c.req        = 1;
    c.req_thread = 1;
    c.req_ftq    = 2;
    c.req_addr   = b;
    c.req_exit   = 31;
    cycle(&c);
    FLAGS(0);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 0);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 1);
    EXPECT(response(&r), 1);
    EXPECT(r.last, 1);
    FLAGS(0);

    /* An idle cycle before the place step, then an end one cycle late */
    beat(0, 1, 1, WIN(3, 5), 0, 0, 1, one, 4);
    idle(1);
    FLAGS(1);
    place(0x02);
    idle(1);
    end_install(1);
    FLAGS(0);
    beat(0, 1, 1, WIN(4, 5), 0, 0, 1, one, 4);
    place(0x04);
    idle(2);
    FLAGS(1);
    end_install(1);
    FLAGS(0);

    /* A hit waiting for its handshake may keep the port busy, so with
     * FILL_WAIT 2 the write takes the port by the third cycle */
    reg_write(KX_UC_REG_FILL_WAIT, 2);
    request(0, 3, a, 0, 31);
    beat(0, 1, 1, WIN(5, 5), 0, 0, 1, one, 4);
    place(0x08);
    idle(3);
    end_install(1);
    FLAGS(0);
    EXPECT(response(&r), 1);
    EXPECT(r.hit, 1);
    /* With the port free again the end after the write is exact. The hit
     * of way 0 and the commit of way 3 leave way 1 as the pseudo-LRU way. */
    beat(0, 1, 1, WIN(6, 5), 0, 0, 1, one, 4);
    evict(5, 0x02);
    place(0x02);
    idle(2);
    FLAGS(1);
    end_install(1);
    FLAGS(0);
    kx_uc_model_reset();
}

/* Stale ends: a run that waits behind another ends in the cycle in which it
 * reaches the head, one at the head ends in the cycle after the advance,
 * and a step of the advance cycle itself still takes place. */
static void case_stale_timing(void)
{
    static const int zero[6] = {0, 0, 0, 0, 0, 0};
    static const int two[6] = {2, 2, 2, 2, 2, 2};
    static const int one[6] = {0};
    uint32_t stale1 = 0x080 + KX_UC_REG_DROP + 4 * KX_UC_DROP_STALE;
    uint32_t stale0 = 0x040 + KX_UC_REG_DROP + 4 * KX_UC_DROP_STALE;
    cycle_t  c;

    beat(0, 1, 0, WIN(1, 7), 0, 0, 6, zero, 0);
    beat(0, 0, 1, WIN(1, 7), 0, 0, 6, two, 4);
    memset(&c, 0, sizeof c);
    c.place      = 1;
    c.place_ways = 0x03;
    set_beat(&c, 1, 1, 1, WIN(2, 7), 0, 0, 1, one, 4);
    cycle(&c);
    memset(&c, 0, sizeof c);
    c.flush        = 1;
    c.flush_thread = 1;
    cycle(&c);
    idle(1);
    end_install(1);
    end_install(0);
    FLAGS(0);
    EXPECT(kx_uc_model_reg(stale1), 1);

    /* Flush of thread 0 in the cycle of its place step */
    beat(0, 1, 1, WIN(3, 7), 0, 0, 1, one, 4);
    memset(&c, 0, sizeof c);
    c.place        = 1;
    c.place_ways   = 0x04;
    c.flush        = 1;
    c.flush_thread = 0;
    cycle(&c);
    end_install(0);
    FLAGS(0);
    EXPECT(kx_uc_model_reg(stale0), 1);

    /* The same flush with the end a cycle late */
    beat(0, 1, 1, WIN(4, 7), 0, 1, 1, one, 4);
    memset(&c, 0, sizeof c);
    c.place        = 1;
    c.place_ways   = 0x01;
    c.flush        = 1;
    c.flush_thread = 0;
    cycle(&c);
    idle(1);
    FLAGS(1);
    end_install(0);
    FLAGS(0);
    kx_uc_model_reset();
}

/* --------------------------------------------------------------------------
 * Runner
 * -------------------------------------------------------------------------- */

typedef struct {
    const char *name;
    void (*run)(void);
} case_t;

static const case_t cases[] = {
    {"reset_values",    case_reset_values},
    {"two_line_hits",   case_two_line_hits},
    {"end_after_branch", case_end_after_branch},
    {"counter_cycles",  case_counter_cycles},
    {"lru_evict",       case_lru_evict},
    {"replace_held",    case_replace_held},
    {"step_after_hit",  case_step_after_hit},
    {"invalidation",    case_invalidation},
    {"drops",           case_drops},
    {"space",           case_space},
    {"redirect",        case_redirect},
    {"mode_change",     case_mode_change},
    {"install_timing",  case_install_timing},
    {"stale_timing",    case_stale_timing},
};

int main(void)
{
    int n = (int)(sizeof cases / sizeof cases[0]);

    kx_uc_model_init(32, 8, 4);
    for (int i = 0; i < n; i++) {
        case_errors = 0;
        if (i == 0 || i == 4)
            kx_uc_model_reset();
        cases[i].run();
        printf("%s %s\n", case_errors ? "FAIL" : "PASS", cases[i].name);
        total_errors += case_errors;
    }
    return total_errors ? 1 : 0;
}
