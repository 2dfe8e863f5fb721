/* ==========================================================================
 * kx_uc_model.c : Kalix-UC transaction-level reference model
 * ========================================================================== */

#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "kx_uc_model.h"

/* --------------------------------------------------------------------------
 * State
 * -------------------------------------------------------------------------- */

#define MAX_SETS    32
#define RSP_MAX     512
#define IQ_MAX      16
#define ERR_LEN     512

#define ASM_IDLE     0
#define ASM_OPEN     1
#define ASM_DROPPING 2

typedef struct {
    uint64_t payload;
    int      offset;
} uop_t;

typedef struct {
    int      valid;
    int      thread;
    uint64_t tag;
    int      entry;
    int      part;
    int      last;
    int      first;
    int      final;
    int      end;
    int      count;
    uop_t    uop[KX_UC_UOPS];
} line_t;

typedef struct {
    int      thread;
    int      set;
    uint64_t tag;
    int      entry;
    int      ticket;
    int      lines;
    int      end;
    int      prev_offset;
    int      count[KX_UC_PARTS];
    uop_t    uop[KX_UC_PARTS][KX_UC_UOPS];
    int      placed;
    int      target[KX_UC_PARTS];
    int64_t  place_cycle;
    int      max_wait;
    int      advanced;
    int64_t  head_cycle;
    int64_t  advance_cycle;
    int      slow_lines;
    int      slow_wait;
    int64_t  slow_last;
    int      late;
} run_t;

typedef struct {
    int      thread;
    int      ftq;
    int      hit;
    int      last;
    int      count;
    int      end;
    int      part;
    int      set;
    int      way;
    uop_t    uop[KX_UC_UOPS];
    int64_t  accepted;
} rsp_t;

static struct {
    int      sets;
    int      set_w;
    int      fill_lines;
    int      fill_runs;

    line_t   line[MAX_SETS][KX_UC_WAYS];
    int      lru[MAX_SETS];

    /* registers and the mode in use by beats and steps */
    int      en;
    int      active;
    int      fill_wait;
    int      mode_active;
    int      mode_change;
    int      mode_old;
    int      mode_apply;
    int      wr_ctrl_valid;
    uint32_t wr_ctrl;
    int      wr_wait_valid;
    uint32_t wr_wait;
    int      clear_now;

    int      epoch[2];
    int      epoch_next[2];

    uint32_t req[2];
    uint32_t hit[2];
    uint32_t uops[2];
    uint32_t install[2];
    uint32_t drop[2][KX_UC_CAUSES];
    uint32_t inv_count;
    uint32_t inv_lines;
    int      hit_due[2];
    int      hit_new[2];

    /* assembly and fill buffer */
    int      asm_state[2];
    run_t    open[2];
    int      used_lines[2];
    int      used_headers[2];
    int      rel_lines[2];
    int      rel_headers[2];
    int      last_drops;
    uop_t    beat_uop[KX_UC_UOPS];

    run_t    iq[IQ_MAX];
    int      iq_n;

    rsp_t    rq[RSP_MAX];
    int      rq_n;

    int      touch_set;
    int      touch_mask;
    int      next_touch_set;
    int      next_touch_mask;

    int      steps[KX_UC_STEP_KINDS];
    int64_t  now;

    int      errors;
    char     error_text[ERR_LEN];
} m;

/* --------------------------------------------------------------------------
 * Helpers
 * -------------------------------------------------------------------------- */

static void fail(const char *fmt, ...)
{
    va_list ap;
    char    text[ERR_LEN - 32];

    va_start(ap, fmt);
    vsnprintf(text, sizeof text, fmt, ap);
    va_end(ap);
    m.errors++;
    snprintf(m.error_text, ERR_LEN, "cycle %lld: %s", (long long)m.now, text);
}

static int both_active(int active)
{
    return active == 0 || active == 3;
}

static int set_of(uint64_t window)
{
    return (int)(window & (uint64_t)(m.sets - 1));
}

static uint64_t tag_of(uint64_t window)
{
    return window >> m.set_w;
}

static int same_key(const line_t *l, int thread, uint64_t tag, int entry)
{
    return l->valid && l->thread == thread && l->tag == tag &&
           l->entry == entry;
}

static int key_mask(int set, int thread, uint64_t tag, int entry)
{
    int mask = 0;

    for (int w = 0; w < KX_UC_WAYS; w++)
        if (same_key(&m.line[set][w], thread, tag, entry))
            mask |= 1 << w;
    return mask;
}

/* Ways of a set held at the start of the current cycle by responses still
 * to be delivered. A request holds from the second cycle after its
 * acceptance. */
static int held_mask(int set)
{
    int mask = 0;

    for (int i = 0; i < m.rq_n; i++)
        if (m.rq[i].hit && m.rq[i].set == set && m.rq[i].accepted <= m.now - 2)
            mask |= 1 << m.rq[i].way;
    return mask;
}

static int valid_mask(int set)
{
    int mask = 0;

    for (int w = 0; w < KX_UC_WAYS; w++)
        if (m.line[set][w].valid)
            mask |= 1 << w;
    return mask;
}

static int popcount8(int v)
{
    int n = 0;

    for (int i = 0; i < 8; i++)
        n += (v >> i) & 1;
    return n;
}

/* --------------------------------------------------------------------------
 * Pseudo-LRU
 * -------------------------------------------------------------------------- */

/* A run's lines touch together: each node with a line below it points to
 * its side with fewer of them, the lower side on a tie. */
static int side_fewer(int lower, int upper)
{
    return upper < lower;
}

static void lru_touch_run(int set, int mask)
{
    int tree = m.lru[set];
    int half_n[2], pair_n[4], way_n[8];

    if (!mask)
        return;
    for (int w = 0; w < 8; w++)
        way_n[w] = (mask >> w) & 1;
    for (int q = 0; q < 4; q++)
        pair_n[q] = way_n[2 * q] + way_n[2 * q + 1];
    for (int h = 0; h < 2; h++)
        half_n[h] = pair_n[2 * h] + pair_n[2 * h + 1];

    tree = (tree & ~1) | side_fewer(half_n[0], half_n[1]);
    for (int h = 0; h < 2; h++)
        if (half_n[h])
            tree = (tree & ~(1 << (1 + h))) |
                   side_fewer(pair_n[2 * h], pair_n[2 * h + 1]) << (1 + h);
    for (int q = 0; q < 4; q++)
        if (pair_n[q])
            tree = (tree & ~(1 << (3 + q))) |
                   side_fewer(way_n[2 * q], way_n[2 * q + 1]) << (3 + q);
    m.lru[set] = tree;
}

static int lru_way(int set, int half)
{
    int tree = m.lru[set];
    int node = (tree >> (1 + half)) & 1;
    int leaf = (tree >> (3 + 2 * half + node)) & 1;

    return 4 * half + 2 * node + leaf;
}

/* --------------------------------------------------------------------------
 * Life cycle
 * -------------------------------------------------------------------------- */

void kx_uc_model_init(int sets, int fill_lines, int fill_runs)
{
    memset(&m, 0, sizeof m);
    m.sets       = sets;
    m.fill_lines = fill_lines;
    m.fill_runs  = fill_runs;
    m.set_w      = 0;
    while ((1 << m.set_w) < sets)
        m.set_w++;
    kx_uc_model_reset();
}

void kx_uc_model_reset(void)
{
    int sets = m.sets, set_w = m.set_w;
    int lines = m.fill_lines, runs = m.fill_runs;
    int errors = m.errors;
    int64_t now = m.now;
    char text[ERR_LEN];

    memcpy(text, m.error_text, ERR_LEN);
    memset(&m, 0, sizeof m);
    m.sets        = sets;
    m.set_w       = set_w;
    m.fill_lines  = lines;
    m.fill_runs   = runs;
    m.errors      = errors;
    m.now         = now;
    memcpy(m.error_text, text, ERR_LEN);

    m.en          = 1;
    m.active      = 3;
    m.mode_active = 3;
    m.fill_wait   = 4;
}

/* --------------------------------------------------------------------------
 * Registers
 * -------------------------------------------------------------------------- */

static int reg_mapped(int addr)
{
    int a = addr & 0xFFC;

    if (a <= KX_UC_REG_INV_LINES)
        return 1;
    if (a >= 0x040 && a <= 0x06C)
        return 1;
    if (a >= 0x080 && a <= 0x0AC)
        return 1;
    return 0;
}

uint32_t kx_uc_model_reg(int addr)
{
    int a = addr & 0xFFC;

    if (!reg_mapped(addr))
        return 0;
    switch (a) {
    case KX_UC_REG_ID:
        return 0x4B550100u;
    case KX_UC_REG_CTRL:
        return (uint32_t)(m.en | (m.active << 1));
    case KX_UC_REG_FILL_WAIT:
        return (uint32_t)m.fill_wait;
    case KX_UC_REG_STATUS:
        return (uint32_t)((m.iq_n > 0) | ((m.asm_state[0] != ASM_IDLE) << 1) |
                          ((m.asm_state[1] != ASM_IDLE) << 2) |
                          (m.epoch[0] << 8) | (m.epoch[1] << 16));
    case KX_UC_REG_INV_COUNT:
        return m.inv_count;
    case KX_UC_REG_INV_LINES:
        return m.inv_lines;
    default:
        break;
    }

    {
        int t   = (a >> 6) - 1;
        int off = a & 0x3F;

        switch (off) {
        case KX_UC_REG_REQ:
            return m.req[t];
        case KX_UC_REG_HIT:
            return m.hit[t];
        case KX_UC_REG_UOPS:
            return m.uops[t];
        case KX_UC_REG_INSTALL:
            return m.install[t];
        default:
            return m.drop[t][(off - KX_UC_REG_DROP) >> 2];
        }
    }
}

uint32_t kx_uc_model_apb(int write, int addr, uint32_t wdata, int *slverr,
                         uint32_t *defined)
{
    int      a     = addr & 0xFFC;
    uint32_t value = kx_uc_model_reg(addr);

    *slverr  = !reg_mapped(addr);
    *defined = 0xFFFFFFFFu;
    if (a == KX_UC_REG_STATUS && !kx_uc_model_quiet())
        *defined = 0x00FFFF00u;
    if (*slverr)
        return 0;

    if (write) {
        if (a == KX_UC_REG_CTRL) {
            m.wr_ctrl_valid = 1;
            m.wr_ctrl       = wdata;
            if (wdata & 0x100)
                m.clear_now = 1;
        } else if (a == KX_UC_REG_FILL_WAIT) {
            m.wr_wait_valid = 1;
            m.wr_wait       = wdata & 0xF;
        }
    }
    return write ? 0 : value;
}

/* --------------------------------------------------------------------------
 * Install steps
 * -------------------------------------------------------------------------- */

/* Targets of a place step on the current state, or 0 when no half has room. */
static int place_targets(const run_t *r, int mode, int targets[KX_UC_PARTS])
{
    int held = held_mask(r->set);
    int free_ways = ~(valid_mask(r->set) | held) & 0xFF;
    int lo, hi;

    if (both_active(mode)) {
        lo = r->thread;
        hi = r->thread;
    } else {
        lo = 0;
        hi = 1;
    }
    for (int half = lo; half <= hi; half++) {
        int ways = (free_ways >> (4 * half)) & 0xF;
        if (popcount8(ways) >= r->lines) {
            int mask = 0, k = 0;
            for (int w = 0; w < 4 && k < r->lines; w++)
                if ((ways >> w) & 1) {
                    targets[k++] = 4 * half + w;
                    mask |= 1 << (4 * half + w);
                }
            return mask;
        }
    }
    return 0;
}

/* Lines of the eviction candidate, 0 when there is none; *held is set when
 * one of its lines is held, so the install must wait. */
static int evict_candidate(const run_t *r, int mode, int *held)
{
    int set = r->set;
    int half, way, mask;

    *held = 0;
    half = both_active(mode) ? r->thread : (m.lru[set] & 1);
    way  = lru_way(set, half);
    mask = 0;
    if (m.line[set][way].valid)
        mask = key_mask(set, m.line[set][way].thread, m.line[set][way].tag,
                        m.line[set][way].entry);
    if (mask && !(mask & held_mask(set)))
        return mask;

    /* Lowest-numbered valid way whose run holds no held line */
    for (int w = 4 * half; w < 4 * half + 4; w++) {
        if (!m.line[set][w].valid)
            continue;
        mask = key_mask(set, m.line[set][w].thread, m.line[set][w].tag,
                        m.line[set][w].entry);
        if (!(mask & held_mask(set)))
            return mask;
    }
    for (int w = 4 * half; w < 4 * half + 4; w++)
        if (m.line[set][w].valid)
            *held = 1;
    return 0;
}

/* --------------------------------------------------------------------------
 * Install timing
 * -------------------------------------------------------------------------- */

#define DUE_NONE    0
#define DUE_REPLACE 1
#define DUE_PLACE   2
#define DUE_EVICT   3
#define DUE_WAIT    4

static const char *due_name[] = {"no", "replace", "place", "evict", "wait"};

/* Step that the head must take in the current cycle, on the state at its
 * start. It acts in every cycle from the one in which it reaches the head,
 * up to its place step, and waits only for an evict candidate. */
static int step_due(const run_t *r, int mode)
{
    int targets[KX_UC_PARTS];
    int held;

    if (r->placed || r->head_cycle < 0 || m.now < r->head_cycle)
        return DUE_NONE;
    if (r->advance_cycle >= 0 && r->advance_cycle < m.now)
        return DUE_NONE;
    if (key_mask(r->set, r->thread, r->tag, r->entry))
        return DUE_REPLACE;
    if (place_targets(r, mode, targets))
        return DUE_PLACE;
    if (evict_candidate(r, mode, &held))
        return DUE_EVICT;
    return DUE_WAIT;
}

/* A lookup read may use the RAM port in the current cycle while a hit
 * accepted in an earlier cycle has a part not yet handed over. Misses read
 * nothing, and a squashed request reads in its redirect cycle at the
 * latest, before the model drops its responses. */
static int port_may_read(void)
{
    for (int i = 0; i < m.rq_n; i++)
        if (m.rq[i].hit && m.rq[i].accepted <= m.now - 1)
            return 1;
    return 0;
}

/* Writes of a placed run in the slowest order that the port rule allows:
 * a line waits in every cycle in which a read may use the port, up to the
 * largest FILL_WAIT in effect, and then takes it. The fastest order writes
 * in the cycles after the place step, so the end lies from place + n + 1 to
 * the cycle after the slowest last write. */
static void slow_write(run_t *r)
{
    if (!r->placed || r->place_cycle >= m.now || r->slow_lines >= r->lines)
        return;
    if (!port_may_read() || r->slow_wait >= r->max_wait) {
        r->slow_lines++;
        r->slow_wait = 0;
        if (r->slow_lines == r->lines)
            r->slow_last = m.now;
    } else {
        r->slow_wait++;
    }
}

/* Whether the head may end, and must end, in the current cycle */
static void end_window(const run_t *r, int *may, int *must)
{
    int64_t a = r->advance_cycle;
    int     done_fast = r->placed && r->place_cycle + r->lines <= m.now - 1;
    int     done_slow = r->placed && r->slow_last >= 0 && r->slow_last <= m.now - 1;

    *may  = 0;
    *must = 0;
    if (a < 0) {
        *may  = done_fast;
        *must = done_slow;
        return;
    }

    /* Stale: in the cycle of the advance when it follows the last write,
     * else in the cycle after it or when the run reaches the head */
    {
        int64_t later = a + 1 > r->head_cycle ? a + 1 : r->head_cycle;

        if (m.now == a && done_fast)
            *may = 1;
        if (m.now == a && done_slow)
            *must = 1;
        if (r->head_cycle >= 0 && m.now == later) {
            *may  = 1;
            *must = 1;
        }
    }
}

/* --------------------------------------------------------------------------
 * Kill phase
 * -------------------------------------------------------------------------- */

void kx_uc_model_kills(int flush_valid, int flush_all, int flush_thread,
                       int inv_valid, uint64_t inv_line,
                       int evict_valid, int evict_set, int evict_ways,
                       int place_valid, int place_ways,
                       int end_valid, int end_commit,
                       int *exp_evict_ways, int *exp_place_ways,
                       int *exp_end_commit)
{
    int    kill[MAX_SETS];
    int    advance[2] = {0, 0};
    run_t *head = m.iq_n > 0 ? &m.iq[0] : 0;

    *exp_evict_ways = -1;
    *exp_place_ways = -1;
    *exp_end_commit = -1;
    memset(kill, 0, sizeof kill);

    /* Mode change of a CTRL write of the cycle before */
    if (m.mode_change) {
        int old_both = both_active(m.mode_old);
        int new_both = both_active(m.active);

        if (!old_both && new_both) {
            for (int s = 0; s < m.sets; s++)
                for (int w = 0; w < KX_UC_WAYS; w++)
                    if (m.line[s][w].valid && m.line[s][w].thread != (w >> 2))
                        kill[s] |= 1 << w;
            advance[0] = advance[1] = 1;
        } else if (!new_both && (old_both || m.mode_old != m.active)) {
            /* The thread that loses its ways: the one not named by the new
             * single owner */
            advance[m.active == 1 ? 1 : 0] = 1;
        }
        m.mode_apply  = 1;
        m.mode_change = 0;
    }

    /* Install steps on the state left by earlier cycles, the step due
     * taken first */
    if (head) {
        int due = step_due(head, m.mode_active);

        if (due != DUE_NONE && due != DUE_WAIT && !evict_valid && !place_valid)
            fail("install of thread %d set %d takes no step, where a %s step is due %lld cycles after it reached the head",
                 head->thread, head->set, due_name[due], (long long)(m.now - head->head_cycle));
        if ((evict_valid || place_valid) && !head->placed && due == DUE_NONE)
            fail("install step of thread %d set %d in cycle %lld, %s",
                 head->thread, head->set, (long long)m.now,
                 (head->head_cycle < 0 || m.now < head->head_cycle) ? "before the run reaches the head"
                                                                     : "after the cycle in which its stale end is due");
    }
    if ((evict_valid || place_valid) && !head) {
        fail("install step (evict %d place %d) with no completed run queued",
             evict_valid, place_valid);
    } else if (evict_valid && place_valid) {
        fail("evict and place steps in one cycle");
    } else if ((evict_valid || place_valid) && head) {
        if (head->placed)
            fail("install step after the place step of the run (thread %d set %d)",
                 head->thread, head->set);
    }

    if (evict_valid && head) {
        int present = key_mask(head->set, head->thread, head->tag, head->entry);
        int expect;

        if (evict_set != head->set)
            fail("evict step on set %d, the installing run is in set %d", evict_set,
                 head->set);
        if (present) {
            expect = present;
            m.steps[KX_UC_STEP_REPLACE]++;
            if (present & held_mask(head->set))
                m.steps[KX_UC_STEP_REPLACE_HELD]++;
        } else {
            int targets[KX_UC_PARTS];
            int held;
            if (place_targets(head, m.mode_active, targets))
                fail("evict step on set %d where %d free ways allow the place step",
                     head->set, head->lines);
            expect = evict_candidate(head, m.mode_active, &held);
            if (!expect)
                fail("evict step on set %d with no candidate run", head->set);
            else if (held)
                fail("evict step frees ways 0x%02x of set %d, which a request holds",
                     expect, head->set);
            m.steps[KX_UC_STEP_EVICT]++;
        }
        *exp_evict_ways = expect;
        for (int i = 0; i < m.rq_n; i++)
            if (m.rq[i].hit && m.rq[i].set == head->set && m.rq[i].accepted == m.now - 1 &&
                ((expect >> m.rq[i].way) & 1)) {
                m.steps[KX_UC_STEP_FREE_NEW_HIT]++;
                break;
            }
        if (evict_ways != expect)
            fail("%s step on set %d: expected ways 0x%02x, seen 0x%02x",
                 present ? "replace" : "evict", head->set, expect, evict_ways);
        kill[head->set] |= expect;
    }

    if (place_valid && head && !head->placed) {
        int targets[KX_UC_PARTS] = {0, 0, 0};
        int expect;

        if (key_mask(head->set, head->thread, head->tag, head->entry))
            fail("place step on set %d while a run of the same key is valid", head->set);
        expect = place_targets(head, m.mode_active, targets);
        if (!expect)
            fail("place step on set %d without %d free ways in a half of thread %d",
                 head->set, head->lines, head->thread);
        *exp_place_ways = expect;
        if (place_ways != expect)
            fail("place step of a %d-line run on set %d: expected ways 0x%02x, seen 0x%02x",
                 head->lines, head->set, expect, place_ways);
        head->placed      = 1;
        head->place_cycle = m.now;
        head->max_wait    = m.fill_wait;
        for (int p = 0; p < KX_UC_PARTS; p++)
            head->target[p] = targets[p];
        m.steps[KX_UC_STEP_PLACE]++;
    }

    /* Flush */
    if (flush_valid) {
        for (int s = 0; s < m.sets; s++)
            for (int w = 0; w < KX_UC_WAYS; w++)
                if (m.line[s][w].valid && (flush_all || m.line[s][w].thread == flush_thread))
                    kill[s] |= 1 << w;
        if (flush_all)
            advance[0] = advance[1] = 1;
        else
            advance[flush_thread & 1] = 1;
    }

    /* Invalidation of both windows of the line */
    if (inv_valid) {
        uint64_t tag = inv_line >> (m.set_w - 1);
        int      low = (int)((inv_line << 1) & (uint64_t)(m.sets - 1));
        int      matched = 0;

        for (int s = low; s <= low + 1; s++)
            for (int w = 0; w < KX_UC_WAYS; w++)
                if (m.line[s][w].valid && m.line[s][w].tag == tag) {
                    kill[s] |= 1 << w;
                    matched++;
                }
        m.inv_count++;
        m.inv_lines += (uint32_t)matched;
        advance[0] = advance[1] = 1;
    }

    for (int s = 0; s < m.sets; s++)
        for (int w = 0; w < KX_UC_WAYS; w++)
            if ((kill[s] >> w) & 1)
                m.line[s][w].valid = 0;
    for (int t = 0; t < 2; t++)
        m.epoch_next[t] = (m.epoch[t] + advance[t]) & 0xFF;

    /* Touch of the hit accepted in the cycle before */
    lru_touch_run(m.touch_set, m.touch_mask);
    m.touch_mask = 0;

    /* Queued runs whose thread's epoch advances after their last beat */
    for (int i = 0; i < m.iq_n; i++)
        if (advance[m.iq[i].thread & 1] && !m.iq[i].advanced) {
            m.iq[i].advanced      = 1;
            m.iq[i].advance_cycle = m.now;
        }

    /* Install end, in its window, with no step of its own cycle */
    if (head) {
        int may, must;

        end_window(head, &may, &must);
        if (end_valid && !may && !head->late)
            fail("install of thread %d set %d (%d lines, %s) ends %lld cycles after it reached the head%s",
                 head->thread, head->set, head->lines, head->advanced ? "stale" : "current",
                 (long long)(m.now - head->head_cycle),
                 head->placed ? ", outside the cycles that its writes allow" : " without a place step");
        if (!end_valid && must && !head->late) {
            fail("install of thread %d set %d (%d lines, %s, placed %lld cycles ago) does not end in cycle %lld",
                 head->thread, head->set, head->lines, head->advanced ? "stale" : "current",
                 head->placed ? (long long)(m.now - head->place_cycle) : -1LL, (long long)m.now);
            head->late = 1;
        }
        if (end_valid && (evict_valid || place_valid))
            fail("install of thread %d set %d takes a step in the cycle of its end", head->thread, head->set);
    }
    if (end_valid && !head) {
        fail("install end with no completed run queued");
    } else if (end_valid) {
        int t       = head->thread;
        int current = !head->advanced;
        int expect  = head->placed && current;

        *exp_end_commit = expect;
        if (end_commit && !head->placed)
            fail("install of thread %d set %d commits without a place step", t, head->set);
        else if (end_commit && !current)
            fail("install of thread %d set %d commits after an epoch advance (ticket %d, epoch %d after this cycle)",
                 t, head->set, head->ticket, m.epoch_next[t]);
        else if (!end_commit && current)
            fail("install of thread %d set %d ends as stale with no epoch advance since its last beat",
                 t, head->set);

        if (end_commit && head->placed && current) {
            for (int p = 0; p < head->lines; p++) {
                line_t *l = &m.line[head->set][head->target[p]];
                l->valid  = 1;
                l->thread = t;
                l->tag    = head->tag;
                l->entry  = head->entry;
                l->part   = p;
                l->last   = p == head->lines - 1;
                l->count  = head->count[p];
                l->first  = head->uop[p][0].offset;
                l->final  = head->uop[p][head->count[p] - 1].offset;
                l->end    = head->end;
                memcpy(l->uop, head->uop[p], sizeof l->uop);
            }
            {
                int run_mask = 0;
                for (int p = 0; p < head->lines; p++)
                    run_mask |= 1 << head->target[p];
                lru_touch_run(head->set, run_mask);
            }
            m.install[t]++;
            m.steps[KX_UC_STEP_COMMIT]++;
        } else {
            m.drop[t][KX_UC_DROP_STALE]++;
            m.steps[KX_UC_STEP_STALE]++;
        }
        m.rel_headers[t] += 1;
        m.rel_lines[t]   += head->lines;
        for (int i = 1; i < m.iq_n; i++)
            m.iq[i - 1] = m.iq[i];
        m.iq_n--;
        if (m.iq_n > 0)
            m.iq[0].head_cycle = m.now + 1;
    } else if (head) {
        slow_write(head);
    }
}

/* --------------------------------------------------------------------------
 * Lookup
 * -------------------------------------------------------------------------- */

static rsp_t *rsp_push(void)
{
    rsp_t *r;

    if (m.rq_n >= RSP_MAX) {
        fail("more than %d responses outstanding", RSP_MAX);
        m.rq_n--;
    }
    r = &m.rq[m.rq_n++];
    memset(r, 0, sizeof *r);
    r->accepted = m.now;
    return r;
}

void kx_uc_model_request(int thread, int ftq, uint64_t addr, int entry,
                         int exit_off)
{
    int      set = set_of(addr);
    uint64_t tag = tag_of(addr);
    int      way[KX_UC_PARTS] = {-1, -1, -1};
    int      needed = 0;

    thread &= 1;
    m.req[thread]++;

    if (m.en && exit_off >= entry)
        for (int w = 0; w < KX_UC_WAYS; w++)
            if (same_key(&m.line[set][w], thread, tag, entry))
                way[m.line[set][w].part] = w;

    if (way[0] < 0) {
        rsp_t *r = rsp_push();
        r->thread = thread;
        r->ftq    = ftq;
        r->last   = 1;
        r->way    = -1;
        return;
    }

    /* Needed parts */
    needed = 1;
    while (needed < KX_UC_PARTS) {
        const line_t *prev = &m.line[set][way[needed - 1]];
        if (prev->last)
            break;
        if (way[needed] < 0) {
            fail("run of thread %d set %d entry %d lacks part %d", thread, set, entry, needed);
            break;
        }
        if (m.line[set][way[needed]].first > exit_off)
            break;
        needed++;
    }

    for (int p = 0; p < needed; p++) {
        const line_t *l = &m.line[set][way[p]];
        rsp_t        *r = rsp_push();
        int           n = 0;

        while (n < l->count && l->uop[n].offset <= exit_off)
            n++;
        r->thread = thread;
        r->ftq    = ftq;
        r->hit    = 1;
        r->last   = p == needed - 1;
        r->count  = n;
        r->part   = p;
        r->set    = set;
        r->way    = way[p];
        memcpy(r->uop, l->uop, (size_t)n * sizeof(uop_t));
        if (r->last) {
            if (n < l->count)
                r->end = l->uop[n].offset;
            else if (!l->last)
                r->end = m.line[set][way[p + 1]].first;
            else
                r->end = l->end;
        }
    }
    /* The compare of the next cycle touches the tree with the whole run */
    m.next_touch_set  = set;
    m.next_touch_mask = key_mask(set, thread, tag, entry);
    m.hit_new[thread]++;
}

int kx_uc_model_rsp_head(int *thread, int *ftq, int *hit, int *last,
                         int *count, int *end, int *part, int64_t *accepted)
{
    const rsp_t *r = &m.rq[0];

    if (m.rq_n == 0)
        return 0;
    *thread   = r->thread;
    *ftq      = r->ftq;
    *hit      = r->hit;
    *last     = r->last;
    *count    = r->count;
    *end      = r->end;
    *part     = r->part;
    *accepted = r->accepted;
    return 1;
}

void kx_uc_model_rsp_uop(int slot, uint64_t *payload, int *offset)
{
    if (m.rq_n == 0 || slot < 0 || slot >= KX_UC_UOPS || slot >= m.rq[0].count) {
        *payload = 0;
        *offset  = 0;
        return;
    }
    *payload = m.rq[0].uop[slot].payload;
    *offset  = m.rq[0].uop[slot].offset;
}

void kx_uc_model_rsp_pop(void)
{
    if (m.rq_n == 0) {
        fail("response handshake with no response expected");
        return;
    }
    m.uops[m.rq[0].thread] += (uint32_t)m.rq[0].count;
    memmove(&m.rq[0], &m.rq[1], (size_t)(m.rq_n - 1) * sizeof(rsp_t));
    m.rq_n--;
}

void kx_uc_model_redirect(int thread)
{
    int k = 0;

    for (int i = 0; i < m.rq_n; i++)
        if (m.rq[i].thread != (thread & 1))
            m.rq[k++] = m.rq[i];
    m.rq_n = k;
}

/* --------------------------------------------------------------------------
 * Fill
 * -------------------------------------------------------------------------- */

void kx_uc_model_fill_uop(int slot, uint64_t payload, int offset)
{
    if (slot >= 0 && slot < KX_UC_UOPS) {
        m.beat_uop[slot].payload = payload;
        m.beat_uop[slot].offset  = offset & 0x1F;
    }
}

static void drop_run(int t, int cause, int last)
{
    m.drop[t][cause]++;
    m.last_drops |= 1 << (8 * t + cause);
    if (m.asm_state[t] == ASM_OPEN) {
        m.rel_headers[t] += 1;
        m.rel_lines[t]   += m.open[t].lines;
    }
    m.asm_state[t] = last ? ASM_IDLE : ASM_DROPPING;
}

static int share_room(int t, int headers, int lines)
{
    int both = both_active(m.mode_active);
    int total_headers = m.used_headers[0] + m.used_headers[1];
    int total_lines   = m.used_lines[0] + m.used_lines[1];

    if (total_headers + headers > m.fill_runs || total_lines + lines > m.fill_lines)
        return 0;
    if (both && (m.used_headers[t] + headers > m.fill_runs / 2 ||
                 m.used_lines[t] + lines > m.fill_lines / 2))
        return 0;
    return 1;
}

void kx_uc_model_fill(int thread, int first, int last, uint64_t addr,
                      int entry, int ticket, int count, int end)
{
    int    t = thread & 1;
    run_t *r = &m.open[t];
    int    prev;
    int    malformed = 0;

    /* 1 restart, 2 orphan or dropping */
    if (first) {
        if (m.asm_state[t] == ASM_OPEN)
            drop_run(t, KX_UC_DROP_RESTART, 1);
        m.asm_state[t] = ASM_IDLE;
    } else if (m.asm_state[t] == ASM_IDLE) {
        m.drop[t][KX_UC_DROP_ORPHAN]++;
        m.last_drops |= 1 << (8 * t + KX_UC_DROP_ORPHAN);
        return;
    } else if (m.asm_state[t] == ASM_DROPPING) {
        if (last)
            m.asm_state[t] = ASM_IDLE;
        return;
    }

    if (first) {
        memset(r, 0, sizeof *r);
        r->thread      = t;
        r->set         = set_of(addr);
        r->tag         = tag_of(addr);
        r->entry       = entry;
        r->ticket      = ticket;
        r->prev_offset = entry;
    }

    /* 3 off */
    {
        int other  = 1 - t;
        int t_on   = both_active(m.mode_active) || ((m.mode_active >> t) & 1);
        int oth_on = both_active(m.mode_active) || ((m.mode_active >> other) & 1);
        if (!m.en || (!t_on && oth_on)) {
            drop_run(t, KX_UC_DROP_OFF, last);
            return;
        }
    }

    /* 4 malformed */
    if (count == 0 || count > KX_UC_UOPS) {
        malformed = 1;
    } else {
        prev = r->prev_offset;
        if (first && m.beat_uop[0].offset != entry)
            malformed = 1;
        for (int i = 0; i < count; i++) {
            if (m.beat_uop[i].offset < prev)
                malformed = 1;
            prev = m.beat_uop[i].offset;
        }
        if (last && end <= m.beat_uop[count - 1].offset)
            malformed = 1;
    }
    if (malformed) {
        drop_run(t, KX_UC_DROP_MALFORM, last);
        return;
    }

    /* 5 length */
    if (!first && r->lines >= KX_UC_PARTS) {
        drop_run(t, KX_UC_DROP_LENGTH, last);
        return;
    }

    /* 6 space, seen at the start of the cycle */
    if (!share_room(t, first ? 1 : 0, 1)) {
        drop_run(t, KX_UC_DROP_SPACE, last);
        return;
    }

    /* The beat takes its line */
    if (first) {
        m.used_headers[t]++;
        m.asm_state[t] = ASM_OPEN;
    }
    m.used_lines[t]++;
    r->count[r->lines] = count;
    for (int i = 0; i < count; i++)
        r->uop[r->lines][i] = m.beat_uop[i];
    r->lines++;
    r->prev_offset = m.beat_uop[count - 1].offset;

    if (!last)
        return;

    /* 7 cross, 8 stale, 9 complete */
    if ((r->set & 1) && end > 32) {
        drop_run(t, KX_UC_DROP_CROSS, 1);
        return;
    }
    if (r->ticket != m.epoch_next[t]) {
        drop_run(t, KX_UC_DROP_STALE, 1);
        return;
    }
    r->end = end;
    if (m.iq_n >= IQ_MAX)
        fail("install queue of the model overflows");
    else {
        run_t *q = &m.iq[m.iq_n];

        *q               = *r;
        q->advanced      = 0;
        q->advance_cycle = -1;
        q->head_cycle    = m.iq_n == 0 ? m.now + 1 : -1;
        q->slow_last     = -1;
        m.iq_n++;
    }
    m.asm_state[t] = ASM_IDLE;
}

/* --------------------------------------------------------------------------
 * End of cycle
 * -------------------------------------------------------------------------- */

void kx_uc_model_end_cycle(void)
{
    for (int t = 0; t < 2; t++) {
        m.used_headers[t] -= m.rel_headers[t];
        m.used_lines[t]   -= m.rel_lines[t];
        m.rel_headers[t]   = 0;
        m.rel_lines[t]     = 0;
        m.epoch[t]         = m.epoch_next[t];
        m.epoch_next[t]    = m.epoch[t];
        m.hit[t]          += (uint32_t)m.hit_due[t];
        m.hit_due[t]       = 0;
    }

    if (m.clear_now) {
        memset(m.req, 0, sizeof m.req);
        memset(m.hit, 0, sizeof m.hit);
        memset(m.uops, 0, sizeof m.uops);
        memset(m.install, 0, sizeof m.install);
        memset(m.drop, 0, sizeof m.drop);
        m.inv_count = 0;
        m.inv_lines = 0;
        m.clear_now = 0;
    }
    for (int t = 0; t < 2; t++) {
        m.hit_due[t] = m.hit_new[t];
        m.hit_new[t] = 0;
    }

    /* The partitions of a change apply from the cycle after it acts */
    if (m.mode_apply) {
        m.mode_active = m.active;
        m.mode_apply  = 0;
    }

    /* A register write acts from the next cycle */
    if (m.wr_ctrl_valid) {
        int new_active = (int)((m.wr_ctrl >> 1) & 3);
        m.mode_old      = m.active;
        m.mode_change   = 1;
        m.en            = (int)(m.wr_ctrl & 1);
        m.active        = new_active;
        m.wr_ctrl_valid = 0;
    }
    /* The write bound of an install uses the largest wait since its place
     * step, because a write of FILL_WAIT may fall inside the install. */
    if (m.wr_wait_valid) {
        m.fill_wait     = (int)m.wr_wait;
        m.wr_wait_valid = 0;
        if (m.iq_n > 0 && m.iq[0].placed && m.fill_wait > m.iq[0].max_wait)
            m.iq[0].max_wait = m.fill_wait;
    }

    m.touch_set = m.next_touch_set;
    m.touch_mask      = m.next_touch_mask;
    m.next_touch_mask = 0;
    m.last_drops     = 0;
    m.now++;
}

/* --------------------------------------------------------------------------
 * Queries
 * -------------------------------------------------------------------------- */

int kx_uc_model_epoch(void)
{
    return m.epoch[0] | (m.epoch[1] << 8);
}

int kx_uc_model_quiet(void)
{
    return m.rq_n == 0 && m.iq_n == 0 && m.asm_state[0] == ASM_IDLE &&
           m.asm_state[1] == ASM_IDLE;
}

int kx_uc_model_pending(void)
{
    return m.rq_n;
}

int kx_uc_model_installs_queued(void)
{
    return m.iq_n;
}

int kx_uc_model_open_state(int thread)
{
    return m.asm_state[thread & 1];
}

int64_t kx_uc_model_cycle(void)
{
    return m.now;
}

int kx_uc_model_line(int set, int way, int *thread, uint64_t *tag,
                     int *entry, int *part)
{
    const line_t *l = &m.line[set & (MAX_SETS - 1)][way & 7];

    *thread = l->thread;
    *tag    = l->tag;
    *entry  = l->entry;
    *part   = l->part;
    return l->valid;
}

int kx_uc_model_last_drops(void)
{
    return m.last_drops;
}

int kx_uc_model_step_count(int kind)
{
    return (kind >= 0 && kind < KX_UC_STEP_KINDS) ? m.steps[kind] : 0;
}

int kx_uc_model_errors(void)
{
    return m.errors;
}

const char *kx_uc_model_error_text(void)
{
    return m.error_text;
}

void kx_uc_model_clear_errors(void)
{
    m.errors        = 0;
    m.error_text[0] = 0;
}
