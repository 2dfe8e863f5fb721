/* ==========================================================================
 * test_model.c : hand-worked self-test of the reference model
 * ========================================================================== */

#include <stdio.h>
#include <stdint.h>

#include "kx_model.h"
#include "kx_gshare.h"

/* --------------------------------------------------------------------------
 * Checks
 * -------------------------------------------------------------------------- */

static int case_errors;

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

/* --------------------------------------------------------------------------
 * Stimulus helpers
 * -------------------------------------------------------------------------- */

#define REG_CTRL       0x004
#define REG_QUOTA      0x008
#define REG_TOKEN      0x00C
#define REG_DOMAIN     0x010
#define REG_STATUS     0x014
#define REG_USEFUL     0x018
#define REG_OCCUPANCY  0x01C
#define REG_OVR_CNT0   0x020
#define REG_OVR_CNT1   0x024
#define REG_OVR_OK0    0x028
#define REG_OVR_OK1    0x02C
#define REG_DBG_INDEX  0x030
#define REG_DBG_ENTRY  0x034
#define REG_DBG_TRIP   0x038
#define REG_DBG_COUNT  0x03C

typedef struct {
    int hit;
    int override_;
    int loop_dir;
} prediction_t;

typedef struct {
    int retire;
    int orphan;
    int live;
    int entry;
    int count;
    int inval;
    int invert;
    int attempt;
    int alloc;
    int alloc_entry;
} commit_t;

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
} entry_t;

static int ftq_depth = 48;
static int ftq_next[2];

static void start(int sets, int depth)
{
    ftq_depth   = depth;
    ftq_next[0] = 0;
    ftq_next[1] = 0;
    kx_model_init(sets, depth, 2 * depth);
    case_errors = 0;
}

static int index_width(void)
{
    int width = 1;

    while ((1 << width) < ftq_depth)
        width++;
    return width;
}

/* Hands out the next FTQ pointer of a thread, wrap bit above the index. */
static int new_block(int thread)
{
    int pointer = ftq_next[thread];
    int width   = index_width();
    int index   = pointer & ((1 << width) - 1);
    int wrap    = (pointer >> width) & 1;

    index++;
    if (index == ftq_depth) {
        index = 0;
        wrap ^= 1;
    }
    ftq_next[thread] = (wrap << width) | index;
    return pointer;
}

/* Single branch in slot 0; pc holds PC bits 38:0. */
static prediction_t predict_one(int thread, int ftq, uint64_t pc,
                                int main_dir, int main_conf)
{
    prediction_t p;

    kx_model_predict(thread, ftq, pc >> 5, 1, (int)((pc >> 1) & 0xF),
                     main_dir, main_conf, &p.hit, &p.override_, &p.loop_dir);
    kx_model_deliver(thread, ftq);
    return p;
}

static prediction_t predict_two(int thread, int ftq, uint64_t block_pc,
                                int slot_valid, int off0, int off1,
                                int main_dir, int main_conf)
{
    prediction_t p;

    kx_model_predict(thread, ftq, block_pc >> 5, slot_valid,
                     off0 | (off1 << 4), main_dir, main_conf, &p.hit,
                     &p.override_, &p.loop_dir);
    kx_model_deliver(thread, ftq);
    return p;
}

static commit_t commit_one(int thread, int ftq, int slot, uint64_t pc,
                           int taken, int main_dir)
{
    commit_t c;

    kx_model_commit(thread, ftq, slot, pc >> 1, taken, 1, main_dir,
                    &c.retire, &c.orphan, &c.live, &c.entry, &c.count,
                    &c.inval, &c.invert, &c.attempt, &c.alloc,
                    &c.alloc_entry);
    return c;
}

static entry_t get_entry(int number)
{
    entry_t e;

    kx_model_get_entry(number, &e.valid, &e.thread, &e.domain, &e.tag,
                       &e.trip, &e.conf, &e.age, &e.gen, &e.spec, &e.commit);
    e.dir = kx_model_entry_dir(number);
    return e;
}

/* One backward branch through the front end: predict, redirect when the
 * final direction was wrong, commit. */
typedef struct {
    prediction_t predicted;
    commit_t     committed;
} branch_t;

static branch_t run_branch(int thread, uint64_t pc, int taken, int main_dir,
                           int main_conf)
{
    branch_t b;
    int      ftq = new_block(thread);
    int      final_dir;

    b.predicted = predict_one(thread, ftq, pc, main_dir, main_conf);
    final_dir   = b.predicted.override_ ? b.predicted.loop_dir : main_dir;
    if (final_dir != taken)
        kx_model_redirect(thread, ftq, 0, 1, taken);
    b.committed = commit_one(thread, ftq, 0, pc, taken, main_dir);
    return b;
}

/* Allocation attempt from a block that misses: main says taken, the branch
 * falls through. */
static commit_t allocate_at(int thread, uint64_t pc)
{
    return run_branch(thread, pc, 0, 1, 0).committed;
}

/* One trip of a loop: taken_count taken branches and an exit, main always
 * taken with confidence 0. Returns the prediction of the exit. */
static prediction_t run_loop(int thread, uint64_t pc, int taken_count)
{
    int i;

    for (i = 0; i < taken_count; i++)
        run_branch(thread, pc, 1, 1, 0);
    return run_branch(thread, pc, 0, 1, 0).predicted;
}

/* --------------------------------------------------------------------------
 * Cases
 * -------------------------------------------------------------------------- */

/* PC bits 38, 12, 9, 3 and 1. Set bits: 38 -> 0, 12 -> 4, and 9 and 3 both
 * land on bit 1 and cancel, so set 17. Tag bits: 38 -> 6, 12 -> 4, 9 -> 1,
 * so tag 0x052. Entry 17 * 4 + 0 = 68. */
static void case_fold(void)
{
    uint64_t pc = (1ull << 38) | (1ull << 12) | (1ull << 9) | (1ull << 3) |
                  (1ull << 1);
    commit_t c;
    entry_t  e;

    start(64, 48);
    c = allocate_at(0, pc);
    EXPECT(c.attempt, 1);
    EXPECT(c.alloc, 1);
    EXPECT(c.alloc_entry, 68);

    e = get_entry(68);
    EXPECT(e.valid, 1);
    EXPECT(e.thread, 0);
    EXPECT(e.domain, 0);
    EXPECT(e.tag, 0x052);
    EXPECT(e.trip, 0);
    EXPECT(e.conf, 0);
    EXPECT(e.age, 3);
    EXPECT(e.gen, 1);
    EXPECT(e.spec, 0);
    EXPECT(e.commit, 0);
}

/* Loop at 0x1000: set 16, tag 0x010, entry 64. Trip 1 allocates at the exit,
 * trip 2 learns trip 4, trips 3 to 9 raise conf to 7, trip 10 overrides. */
static void case_loop_trip4(void)
{
    uint64_t     pc = 0x1000;
    prediction_t exit_prediction;
    entry_t      e;
    int          round;

    start(64, 48);
    run_loop(0, pc, 4);
    e = get_entry(64);
    EXPECT(e.valid, 1);
    EXPECT(e.tag, 0x010);
    EXPECT(e.trip, 0);
    EXPECT(kx_model_tokens(0), 3);

    run_loop(0, pc, 4);
    e = get_entry(64);
    EXPECT(e.trip, 4);
    EXPECT(e.conf, 0);
    EXPECT(e.spec, 0);
    EXPECT(e.commit, 0);
    /* eight commits refilled the token */
    EXPECT(kx_model_tokens(0), 4);

    for (round = 3; round <= 9; round++)
        exit_prediction = run_loop(0, pc, 4);
    EXPECT(exit_prediction.hit, 1);
    EXPECT(exit_prediction.override_, 0);
    EXPECT(exit_prediction.loop_dir, 0);
    EXPECT(get_entry(64).conf, 7);
    EXPECT(kx_model_useful(0), 0);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 0);

    exit_prediction = run_loop(0, pc, 4);
    EXPECT(exit_prediction.hit, 1);
    EXPECT(exit_prediction.override_, 1);
    EXPECT(exit_prediction.loop_dir, 0);

    /* Only the exit disagrees with main, so useful +1 and age 3 -> 4. */
    e = get_entry(64);
    EXPECT(e.conf, 7);
    EXPECT(e.trip, 4);
    EXPECT(e.age, 4);
    EXPECT(e.spec, 0);
    EXPECT(e.commit, 0);
    EXPECT(kx_model_useful(0), 1);
    EXPECT(kx_model_reg_read(REG_USEFUL), 0x00000001);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 5);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 5);
    EXPECT(kx_model_log_occupancy(0), 0);
    EXPECT(kx_model_reg_read(REG_STATUS), 0);

    /* each overriding exit raises age by one, up to 7 */
    for (round = 11; round <= 14; round++)
        run_loop(0, pc, 4);
    EXPECT(get_entry(64).age, 7);
    run_loop(0, pc, 4);
    EXPECT(get_entry(64).age, 7);
    EXPECT(kx_model_useful(0), 6);
}

/* Block 0x3000, offsets 4 and 5: both slots at PC 0x3008 and 0x300A, set 50,
 * tag 0x030, entry 200. */
static void case_two_slots(void)
{
    uint64_t     block = 0x3000;
    uint64_t     slot0 = 0x3008;
    uint64_t     slot1 = 0x300A;
    int          k1;
    int          k2;
    int          k3;
    int          k4;
    prediction_t p;
    commit_t     c;
    entry_t      e;

    start(64, 48);
    c = allocate_at(0, slot0);
    EXPECT(c.alloc_entry, 200);
    EXPECT(get_entry(200).tag, 0x030);

    /* count 0 equals trip 0, so loop not taken; main taken leaves spec 1 */
    k1 = new_block(0);
    p  = predict_two(0, k1, block, 0x1, 4, 0, 0x1, 0);
    EXPECT(p.hit, 0x1);
    EXPECT(p.loop_dir, 0x0);
    EXPECT(get_entry(200).spec, 1);

    /* slot 0 sees 1 (loop taken, main not taken, spec 0), slot 1 sees 0 */
    k2 = new_block(0);
    p  = predict_two(0, k2, block, 0x3, 4, 5, 0x2, 0);
    EXPECT(p.hit, 0x3);
    EXPECT(p.override_, 0x0);
    EXPECT(p.loop_dir, 0x1);
    EXPECT(get_entry(200).spec, 1);
    EXPECT(kx_model_log_occupancy(0), 3);

    /* slot 0 final taken, so slot 1 is not live, reports its hit on the
     * count 0 that a not-taken slot 0 would leave, and logs nothing */
    k3 = new_block(0);
    p  = predict_two(0, k3, block, 0x3, 4, 5, 0x3, 0);
    EXPECT(p.hit, 0x3);
    EXPECT(p.loop_dir, 0x1);
    EXPECT(get_entry(200).spec, 2);
    EXPECT(kx_model_log_occupancy(0), 4);

    c = commit_one(0, k1, 0, slot0, 1, 1);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 1);
    EXPECT(c.entry, 200);
    EXPECT(c.count, 1);

    /* count 1 differs from trip 0, so trip becomes 1 */
    c = commit_one(0, k2, 0, slot0, 0, 0);
    EXPECT(c.live, 1);
    EXPECT(c.count, 0);
    EXPECT(get_entry(200).trip, 1);

    c = commit_one(0, k2, 1, slot1, 1, 1);
    EXPECT(c.live, 1);
    EXPECT(c.count, 1);

    c = commit_one(0, k3, 0, slot0, 1, 1);
    EXPECT(c.live, 1);
    EXPECT(c.count, 2);

    e = get_entry(200);
    EXPECT(e.spec, 2);
    EXPECT(e.commit, 2);
    EXPECT(e.trip, 1);
    EXPECT(kx_model_log_occupancy(0), 0);

    /* both loop taken against trip 1; slot 1 goes from 0 to 1 */
    k4 = new_block(0);
    p  = predict_two(0, k4, block, 0x3, 4, 5, 0x2, 0);
    EXPECT(p.hit, 0x3);
    EXPECT(p.loop_dir, 0x3);
    EXPECT(get_entry(200).spec, 1);

    /* slot 1 is younger than slot 0 of its block */
    kx_model_redirect(0, k4, 0, 0, 0);
    EXPECT(kx_model_log_occupancy(0), 1);
    EXPECT(get_entry(200).spec, 0);

    /* a commit of slot 1 finds slot 0 older, an orphan */
    c = commit_one(0, k4, 1, slot1, 1, 1);
    EXPECT(c.orphan, 1);
    EXPECT(c.retire, 0);
    EXPECT(kx_model_log_occupancy(0), 0);
}

/* E at 0x1000 (entry 64), F at 0x2000 (set 32, entry 128). */
static void case_redirect_undo(void)
{
    int      p1;
    int      p2;
    int      p3;
    int      p4;
    commit_t c;
    entry_t  e;

    start(64, 48);
    EXPECT(allocate_at(0, 0x1000).alloc_entry, 64);
    EXPECT(allocate_at(0, 0x2000).alloc_entry, 128);

    p1 = new_block(0);
    p2 = new_block(0);
    p3 = new_block(0);
    p4 = new_block(0);
    predict_one(0, p1, 0x1000, 1, 0);
    predict_one(0, p2, 0x1000, 1, 0);
    predict_one(0, p3, 0x2000, 1, 0);
    predict_one(0, p4, 0x1000, 1, 0);
    EXPECT(get_entry(64).spec, 3);
    EXPECT(get_entry(128).spec, 1);

    /* P4 restores E to 2, P3 restores F to 0, then P2 is corrected to
     * adv(1, 0) = 0 */
    kx_model_redirect(0, p2, 0, 1, 0);
    EXPECT(get_entry(64).spec, 0);
    EXPECT(get_entry(128).spec, 0);
    EXPECT(kx_model_log_occupancy(0), 2);

    /* equal point applies its own correction, adv(1, 1) = 2 */
    kx_model_redirect(0, p2, 0, 1, 1);
    EXPECT(get_entry(64).spec, 2);
    EXPECT(kx_model_log_occupancy(0), 2);

    /* younger point removes nothing and, without mispredict, corrects nothing */
    kx_model_redirect(0, p4, 0, 0, 0);
    EXPECT(get_entry(64).spec, 2);
    EXPECT(kx_model_log_occupancy(0), 2);

    c = commit_one(0, p1, 0, 0x1000, 1, 1);
    EXPECT(c.count, 1);
    c = commit_one(0, p2, 0, 0x1000, 1, 1);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 1);
    EXPECT(c.count, 2);
    EXPECT(c.attempt, 0);

    e = get_entry(64);
    EXPECT(e.spec, 2);
    EXPECT(e.commit, 2);
    EXPECT(e.trip, 0);
    EXPECT(kx_model_log_occupancy(0), 0);
}

/* The point record of a mispredict commits after the redirect removed a
 * younger record of the same entry. */
static void case_correction_commit(void)
{
    int          p1;
    int          p2;
    int          p3;
    prediction_t p;
    commit_t     c;

    start(64, 48);
    allocate_at(0, 0x1000);

    p1 = new_block(0);
    p2 = new_block(0);
    predict_one(0, p1, 0x1000, 0, 0);
    predict_one(0, p2, 0x1000, 1, 0);
    EXPECT(get_entry(64).spec, 1);

    /* P2 restores 0, P1 is corrected to adv(0, 1) = 1 */
    kx_model_redirect(0, p1, 0, 1, 1);
    EXPECT(get_entry(64).spec, 1);
    EXPECT(kx_model_log_occupancy(0), 1);

    c = commit_one(0, p1, 0, 0x1000, 1, 0);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 1);
    EXPECT(c.entry, 64);
    EXPECT(c.count, 1);
    EXPECT(c.attempt, 0);
    EXPECT(get_entry(64).commit, 1);

    /* count 1 against trip 0 predicts taken */
    p3 = new_block(0);
    p  = predict_one(0, p3, 0x1000, 1, 0);
    EXPECT(p.hit, 1);
    EXPECT(p.loop_dir, 1);
    EXPECT(get_entry(64).spec, 2);
    c = commit_one(0, p3, 0, 0x1000, 1, 1);
    EXPECT(c.count, 2);
    EXPECT(get_entry(64).commit, 2);
}

/* Commits that skip records. 0x2000 never allocates (main is right). */
static void case_orphan(void)
{
    int      p1;
    int      p2;
    int      p3;
    int      i;
    commit_t c;
    entry_t  e;

    start(64, 48);
    allocate_at(0, 0x1000);

    p1 = new_block(0);
    p2 = new_block(0);
    predict_one(0, p1, 0x1000, 1, 0);
    predict_one(0, p2, 0x1000, 1, 0);

    c = commit_one(0, p2, 0, 0x1000, 1, 1);
    EXPECT(c.retire, 0);
    EXPECT(c.orphan, 1);
    EXPECT(c.live, 0);
    EXPECT(kx_model_reg_read(REG_STATUS), 0x01000000);
    EXPECT(kx_model_log_occupancy(0), 1);

    /* the orphan changes no count */
    e = get_entry(64);
    EXPECT(e.commit, 0);
    EXPECT(e.spec, 2);

    /* a record younger than the commit is left alone */
    c = commit_one(0, p1, 0, 0x1000, 1, 1);
    EXPECT(c.retire, 0);
    EXPECT(c.orphan, 0);
    EXPECT(kx_model_log_occupancy(0), 1);
    EXPECT(get_entry(64).commit, 0);

    p3 = new_block(0);
    predict_one(0, p3, 0x2000, 1, 0);
    c = commit_one(0, p3, 0, 0x2000, 1, 1);
    EXPECT(c.orphan, 1);
    EXPECT(kx_model_reg_read(REG_STATUS), 0x02000000);
    EXPECT(kx_model_log_occupancy(0), 0);

    /* 298 more orphans saturate at 255 */
    for (i = 0; i < 298; i++) {
        int hit_block  = new_block(0);
        int miss_block = new_block(0);

        predict_one(0, hit_block, 0x1000, 1, 0);
        predict_one(0, miss_block, 0x2000, 1, 0);
        c = commit_one(0, miss_block, 0, 0x2000, 1, 1);
        EXPECT(c.orphan, 1);
    }
    EXPECT(kx_model_reg_read(REG_STATUS), 0xFF000000);
    EXPECT(kx_model_log_occupancy(0), 0);
}

/* TOKEN DEPTH 2, REFILL 3. Sets: 0x1000 -> 16, 0x2000 -> 32, 0x4000 -> 1,
 * 0x8000 -> 2. */
static void case_tokens(void)
{
    commit_t c;

    start(64, 48);
    kx_model_reg_write(REG_TOKEN, 0x00000302, 0xF);
    EXPECT(kx_model_reg_read(REG_TOKEN), 0x00000302);
    EXPECT(kx_model_tokens(0), 2);
    EXPECT(kx_model_tokens(1), 2);

    c = allocate_at(0, 0x1000);
    EXPECT(c.attempt, 1);
    EXPECT(c.alloc, 1);
    EXPECT(c.alloc_entry, 64);
    EXPECT(kx_model_tokens(0), 1);

    c = allocate_at(0, 0x2000);
    EXPECT(c.alloc_entry, 128);
    EXPECT(kx_model_tokens(0), 0);

    /* empty bucket drops the attempt; the third commit refills one token */
    c = allocate_at(0, 0x4000);
    EXPECT(c.attempt, 0);
    EXPECT(c.alloc, 0);
    EXPECT(get_entry(4).valid, 0);
    EXPECT(kx_model_tokens(0), 1);

    c = allocate_at(0, 0x4000);
    EXPECT(c.attempt, 1);
    EXPECT(c.alloc, 1);
    EXPECT(c.alloc_entry, 4);
    EXPECT(kx_model_tokens(0), 0);

    c = allocate_at(0, 0x8000);
    EXPECT(c.attempt, 0);
    EXPECT(get_entry(8).valid, 0);

    /* a commit without an attempt still counts toward the refill */
    c = run_branch(0, 0x8000, 1, 1, 0).committed;
    EXPECT(c.attempt, 0);
    EXPECT(kx_model_tokens(0), 1);
    EXPECT(kx_model_tokens(1), 2);

    kx_model_reg_write(REG_TOKEN, 0x00000302, 0xF);
    EXPECT(kx_model_tokens(0), 2);
    EXPECT(kx_model_tokens(1), 2);

    /* REFILL 0 acts as 1, so the token comes back in the same commit */
    kx_model_reg_write(REG_TOKEN, 0x00000002, 0xF);
    c = allocate_at(0, 0x8000);
    EXPECT(c.alloc_entry, 8);
    EXPECT(kx_model_tokens(0), 2);
}

/* Set 10 (PC bits 3 and 5) with tags from pairs of bits i and i + 6, which
 * cancel in the set fold. Entries 40 to 43. */
#define PC_A  0x00028ull
#define PC_B  0x04128ull
#define PC_C  0x08228ull
#define PC_D  0x10428ull
#define PC_E  0x20828ull
#define PC_F  0x41028ull

static void case_quota(void)
{
    commit_t c;
    entry_t  e;
    int      i;

    start(64, 48);
    kx_model_reg_write(REG_TOKEN, 0x0000010F, 0xF);

    /* both threads into one set, lane 0 then lane 1 */
    c = allocate_at(0, PC_A);
    EXPECT(c.alloc_entry, 40);
    c = allocate_at(1, PC_D);
    EXPECT(c.alloc_entry, 41);
    c = allocate_at(0, PC_B);
    EXPECT(c.alloc_entry, 42);
    c = allocate_at(1, PC_E);
    EXPECT(c.alloc_entry, 43);
    EXPECT(get_entry(42).tag, 0x041);
    EXPECT(get_entry(41).tag, 0x104);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00020002);

    /* at quota 2, thread 0 ages only its own ways */
    c = allocate_at(0, PC_C);
    EXPECT(c.attempt, 1);
    EXPECT(c.alloc, 0);
    for (i = 0; i < 3; i++) {
        c = allocate_at(1, PC_F);
        EXPECT(c.attempt, 1);
        EXPECT(c.alloc, 0);
    }
    EXPECT(get_entry(40).age, 2);
    EXPECT(get_entry(41).age, 0);
    EXPECT(get_entry(42).age, 2);
    EXPECT(get_entry(43).age, 0);

    /* thread 1 set idle is flushed, and q0 becomes 4 */
    kx_model_reg_write(REG_CTRL, 0x0000001F, 0xF);
    EXPECT(get_entry(41).valid, 0);
    EXPECT(get_entry(41).gen, 0);
    EXPECT(get_entry(43).valid, 0);
    EXPECT(get_entry(43).gen, 0);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00000002);
    kx_model_reg_write(REG_QUOTA, 0x00000412, 0xF);

    c = allocate_at(0, PC_C);
    EXPECT(c.alloc, 1);
    EXPECT(c.alloc_entry, 41);
    e = get_entry(41);
    EXPECT(e.thread, 0);
    EXPECT(e.tag, 0x082);
    EXPECT(e.age, 3);
    EXPECT(e.gen, 1);

    /* thread 1 may still allocate, up to Q1 = 1 */
    c = allocate_at(1, PC_F);
    EXPECT(c.alloc, 1);
    EXPECT(c.alloc_entry, 43);
    e = get_entry(43);
    EXPECT(e.thread, 1);
    EXPECT(e.tag, 0x410);
    EXPECT(e.gen, 1);
    c = allocate_at(1, PC_E);
    EXPECT(c.attempt, 1);
    EXPECT(c.alloc, 0);
    EXPECT(get_entry(40).age, 2);
    EXPECT(get_entry(42).age, 2);
    EXPECT(get_entry(43).age, 2);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00010003);
}

static void case_overflow(void)
{
    int      i;
    int      pa;
    int      pb;
    commit_t c;
    entry_t  e;

    start(64, 48);
    allocate_at(0, 0x1000);
    for (i = 0; i < 16383; i++)
        run_branch(0, 0x1000, 1, 1, 0);
    e = get_entry(64);
    EXPECT(e.valid, 1);
    EXPECT(e.commit, 16383);
    EXPECT(e.spec, 16383);

    /* spec saturates; the first taken commit past 16,383 invalidates */
    pa = new_block(0);
    pb = new_block(0);
    EXPECT(predict_one(0, pa, 0x1000, 1, 0).loop_dir, 1);
    predict_one(0, pb, 0x1000, 1, 0);
    EXPECT(get_entry(64).spec, 16383);

    c = commit_one(0, pa, 0, 0x1000, 1, 1);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 1);
    EXPECT(c.inval, 1);
    e = get_entry(64);
    EXPECT(e.valid, 0);
    EXPECT(e.gen, 0);

    c = commit_one(0, pb, 0, 0x1000, 1, 1);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 0);
    EXPECT(c.inval, 0);
    EXPECT(kx_model_log_occupancy(0), 0);
}

/* Thread 0 domain 0 at 0x1000 (64), thread 1 domain 0 at 0x4000 (4),
 * thread 0 domain 1 at 0x2000 (128), thread 1 domain 1 at 0x8000 (8). */
static void case_flush(void)
{
    int      b0;
    int      b1;
    int      b2;
    int      b3;
    commit_t c;

    start(64, 48);
    allocate_at(0, 0x1000);
    allocate_at(1, 0x4000);
    kx_model_reg_write(REG_DOMAIN, 0x00000011, 0xF);
    allocate_at(0, 0x2000);
    allocate_at(1, 0x8000);
    EXPECT(get_entry(128).domain, 1);
    EXPECT(get_entry(8).domain, 1);

    b1 = new_block(0);
    b3 = new_block(1);
    EXPECT(predict_one(0, b1, 0x2000, 1, 0).hit, 1);
    EXPECT(predict_one(1, b3, 0x8000, 1, 0).hit, 1);
    kx_model_reg_write(REG_DOMAIN, 0x00000000, 0xF);
    b0 = new_block(0);
    b2 = new_block(1);
    EXPECT(predict_one(0, b0, 0x1000, 1, 0).hit, 1);
    EXPECT(predict_one(1, b2, 0x4000, 1, 0).hit, 1);

    /* domain flush */
    kx_model_flush(1, 0, 1);
    EXPECT(get_entry(128).valid, 0);
    EXPECT(get_entry(128).gen, 0);
    EXPECT(get_entry(8).valid, 0);
    EXPECT(get_entry(8).gen, 0);
    EXPECT(get_entry(64).valid, 1);
    EXPECT(get_entry(4).valid, 1);

    c = commit_one(0, b1, 0, 0x2000, 1, 1);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 0);
    c = commit_one(0, b0, 0, 0x1000, 1, 1);
    EXPECT(c.live, 1);
    EXPECT(c.count, 1);
    c = commit_one(1, b3, 0, 0x8000, 1, 1);
    EXPECT(c.live, 0);
    c = commit_one(1, b2, 0, 0x4000, 1, 1);
    EXPECT(c.live, 1);
    EXPECT(c.count, 1);

    /* kind 3 is ignored */
    kx_model_flush(3, 0, 0);
    EXPECT(get_entry(64).valid, 1);
    EXPECT(get_entry(4).valid, 1);

    /* thread flush */
    b2 = new_block(1);
    b0 = new_block(0);
    predict_one(1, b2, 0x4000, 1, 0);
    predict_one(0, b0, 0x1000, 1, 0);
    kx_model_flush(0, 1, 0);
    EXPECT(get_entry(4).valid, 0);
    EXPECT(get_entry(4).gen, 0);
    EXPECT(get_entry(64).valid, 1);
    c = commit_one(1, b2, 0, 0x4000, 1, 1);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 0);
    c = commit_one(0, b0, 0, 0x1000, 1, 1);
    EXPECT(c.live, 1);
    EXPECT(c.count, 2);

    /* flush all; invalid entries keep their generation */
    b0 = new_block(0);
    predict_one(0, b0, 0x1000, 1, 0);
    kx_model_flush(2, 0, 0);
    EXPECT(get_entry(64).valid, 0);
    EXPECT(get_entry(64).gen, 0);
    EXPECT(get_entry(128).gen, 0);
    EXPECT(get_entry(8).gen, 0);
    EXPECT(get_entry(4).gen, 0);
    c = commit_one(0, b0, 0, 0x1000, 1, 1);
    EXPECT(c.live, 0);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0);
}

/* A record killed by a flush whose entry is reallocated to the same
 * generation must still be removed without undo. */
static void case_dead_record(void)
{
    int point;
    int killed;
    int q;

    start(64, 48);
    allocate_at(0, 0x1000);
    EXPECT(get_entry(64).gen, 1);

    point  = new_block(0);
    killed = new_block(0);
    predict_one(0, point, 0x2000, 1, 0);
    EXPECT(predict_one(0, killed, 0x1000, 1, 0).hit, 1);
    EXPECT(get_entry(64).spec, 1);

    kx_model_flush(1, 0, 0);
    EXPECT(get_entry(64).gen, 0);

    /* thread 1 takes way 0 back to generation 1 */
    EXPECT(allocate_at(1, 0x1000).alloc_entry, 64);
    EXPECT(get_entry(64).gen, 1);
    q = new_block(1);
    predict_one(1, q, 0x1000, 1, 0);
    q = new_block(1);
    predict_one(1, q, 0x1000, 1, 0);
    EXPECT(get_entry(64).spec, 2);

    /* a dead point record takes no correction */
    kx_model_redirect(0, killed, 0, 1, 1);
    EXPECT(kx_model_log_occupancy(0), 1);
    EXPECT(get_entry(64).spec, 2);

    kx_model_redirect(0, point, 0, 0, 0);
    EXPECT(kx_model_log_occupancy(0), 0);
    EXPECT(kx_model_log_occupancy(1), 2);
    EXPECT(get_entry(64).spec, 2);
}

/* Loops X at 0x1000 (64) and Y at 0x2000 (128), both learned to trip 4 and
 * conf 7 by nine trips. */
static void case_useful_gate(void)
{
    branch_t b;
    int      round;
    int      block;

    start(64, 48);
    for (round = 0; round < 9; round++)
        run_loop(0, 0x1000, 4);
    for (round = 0; round < 9; round++)
        run_loop(0, 0x2000, 4);
    EXPECT(get_entry(64).conf, 7);
    EXPECT(get_entry(128).conf, 7);
    EXPECT(kx_model_useful(0), 0);

    /* X runs 5 taken: the fifth overrides not taken and is wrong */
    run_loop(0, 0x1000, 5);
    EXPECT(kx_model_useful(0), -1);
    EXPECT(kx_model_reg_read(REG_USEFUL), 0x000000FF);
    EXPECT(get_entry(64).trip, 5);
    EXPECT(get_entry(64).conf, 0);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 5);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 4);

    /* negative usefulness blocks Y's overrides; its exit brings it back */
    b = run_branch(0, 0x2000, 1, 1, 0);
    EXPECT(b.predicted.hit, 1);
    EXPECT(b.predicted.override_, 0);
    EXPECT(b.predicted.loop_dir, 1);
    run_branch(0, 0x2000, 1, 1, 0);
    run_branch(0, 0x2000, 1, 1, 0);
    run_branch(0, 0x2000, 1, 1, 0);
    b = run_branch(0, 0x2000, 0, 1, 0);
    EXPECT(b.predicted.override_, 0);
    EXPECT(b.predicted.loop_dir, 0);
    EXPECT(kx_model_useful(0), 0);
    EXPECT(get_entry(128).conf, 7);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 5);

    b = run_branch(0, 0x2000, 1, 1, 0);
    EXPECT(b.predicted.override_, 1);

    /* OVR_EN[0] clear */
    kx_model_reg_write(REG_CTRL, 0x0000003D, 0xF);
    b = run_branch(0, 0x2000, 1, 1, 0);
    EXPECT(b.predicted.hit, 1);
    EXPECT(b.predicted.override_, 0);
    kx_model_reg_write(REG_CTRL, 0x0000003F, 0xF);

    /* CONF_LIMIT 2 */
    kx_model_reg_write(REG_QUOTA, 0x00000222, 0xF);
    b = run_branch(0, 0x2000, 1, 1, 2);
    EXPECT(b.predicted.override_, 0);
    b = run_branch(0, 0x2000, 1, 1, 1);
    EXPECT(b.predicted.override_, 1);
    b = run_branch(0, 0x2000, 0, 1, 1);
    EXPECT(b.predicted.override_, 1);
    EXPECT(b.predicted.loop_dir, 0);

    EXPECT(kx_model_useful(0), 1);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 8);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 7);
    EXPECT(kx_model_reg_read(REG_OVR_CNT1), 0);

    /* a dead record still moves usefulness and the counters */
    block = new_block(0);
    b.predicted = predict_one(0, block, 0x2000, 0, 0);
    EXPECT(b.predicted.override_, 1);
    EXPECT(b.predicted.loop_dir, 1);
    kx_model_flush(2, 0, 0);
    b.committed = commit_one(0, block, 0, 0x2000, 1, 0);
    EXPECT(b.committed.retire, 1);
    EXPECT(b.committed.live, 0);
    EXPECT(kx_model_useful(0), 2);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 9);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 8);
}

static void case_counter_clear(void)
{
    int round;
    int i;

    start(64, 48);
    for (round = 0; round < 10; round++)
        run_loop(0, 0x1000, 4);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 5);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 5);

    /* no strobe, no clear */
    kx_model_reg_write(REG_OVR_CNT0, 0xFFFFFFFF, 0x0);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 5);

    /* any strobe clears, whatever the data */
    kx_model_reg_write(REG_OVR_CNT0, 0x12345678, 0x1);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 0);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 5);

    run_loop(0, 0x1000, 4);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 5);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 10);

    /* a clear in the cycle of a commit drops that commit */
    run_branch(0, 0x1000, 1, 1, 0);
    kx_model_reg_write(REG_OVR_OK0, 0, 0x8);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 0);
    for (i = 0; i < 3; i++)
        run_branch(0, 0x1000, 1, 1, 0);
    run_branch(0, 0x1000, 0, 1, 0);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 4);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 10);
    EXPECT(kx_model_reg_read(REG_OVR_OK1), 0);
}

static void case_registers(void)
{
    start(64, 48);
    EXPECT(kx_model_reg_read(0x000), 0x4B580100);
    EXPECT(kx_model_reg_read(REG_CTRL), 0x0000003F);
    EXPECT(kx_model_reg_read(REG_QUOTA), 0x00000422);
    EXPECT(kx_model_reg_read(REG_TOKEN), 0x00000804);
    EXPECT(kx_model_reg_read(REG_DOMAIN), 0);
    EXPECT(kx_model_reg_read(REG_STATUS), 0);
    EXPECT(kx_model_reg_read(REG_USEFUL), 0);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0);
    EXPECT(kx_model_tokens(0), 4);
    EXPECT(kx_model_tokens(1), 4);

    kx_model_reg_write(0x000, 0xFFFFFFFF, 0xF);
    EXPECT(kx_model_reg_read(0x000), 0x4B580100);

    kx_model_reg_write(REG_CTRL, 0xFFFFFFC0, 0xF);
    EXPECT(kx_model_reg_read(REG_CTRL), 0);
    kx_model_reg_write(REG_CTRL, 0xFFFFFFFF, 0xF);
    EXPECT(kx_model_reg_read(REG_CTRL), 0x0000003F);

    /* byte 0 only: Q0 = Q1 = 7, CONF_LIMIT kept */
    kx_model_reg_write(REG_QUOTA, 0xFFFFFFFF, 0x1);
    EXPECT(kx_model_reg_read(REG_QUOTA), 0x00000477);

    /* byte 1 only: REFILL 0x1F, DEPTH kept, buckets reloaded */
    allocate_at(0, 0x1000);
    EXPECT(kx_model_tokens(0), 3);
    kx_model_reg_write(REG_TOKEN, 0x00001F03, 0x2);
    EXPECT(kx_model_reg_read(REG_TOKEN), 0x00001F04);
    EXPECT(kx_model_tokens(0), 4);

    /* paddr bits 1:0 are not decoded */
    kx_model_reg_write(0x013, 0x000000A5, 0x1);
    EXPECT(kx_model_reg_read(REG_DOMAIN), 0x000000A5);
    EXPECT(kx_model_reg_read(0x012), 0x000000A5);

    kx_model_reg_write(0x040, 0xFFFFFFFF, 0xF);
    EXPECT(kx_model_reg_read(0x040), 0);
    EXPECT(kx_model_reg_read(0xFFC), 0);

    /* EN clear: every slot misses and nothing is logged */
    kx_model_reg_write(REG_CTRL, 0x0000003E, 0xF);
    kx_model_reg_write(REG_DOMAIN, 0, 0xF);
    EXPECT(predict_one(0, new_block(0), 0x1000, 1, 0).hit, 0);
    EXPECT(kx_model_log_occupancy(0), 0);

    /* TRAIN_EN clear: no attempt */
    kx_model_reg_write(REG_CTRL, 0x00000037, 0xF);
    EXPECT(allocate_at(0, 0x2000).attempt, 0);
    EXPECT(get_entry(128).valid, 0);
}

/* Formal sizes: 2 sets, FTQ 3 (index 1:0, wrap bit 2), log 6. Set is the
 * parity of PC bits 38:2, so 0x1000 is in set 1 (entry 4). Pointers run
 * 0, 1, 2, 4, 5, 6, 0. */
static void case_small_wrap(void)
{
    int pointer;
    int i;

    start(2, 3);
    EXPECT(allocate_at(0, 0x1000).alloc_entry, 4);

    for (i = 0; i < 4; i++)
        new_block(0);
    pointer = new_block(0);
    EXPECT(pointer, 6);
    predict_one(0, pointer, 0x1000, 1, 0);
    pointer = new_block(0);
    EXPECT(pointer, 0);
    predict_one(0, pointer, 0x1000, 1, 0);
    EXPECT(get_entry(4).spec, 2);

    /* pointer 0 is younger than pointer 6 */
    kx_model_redirect(0, 6, 0, 0, 0);
    EXPECT(kx_model_log_occupancy(0), 1);
    EXPECT(get_entry(4).spec, 1);

    /* slot 1 of block 6 is younger than slot 0, slot 0 is not */
    kx_model_redirect(0, 6, 1, 0, 0);
    EXPECT(kx_model_log_occupancy(0), 1);
    kx_model_redirect(0, 5, 1, 0, 0);
    EXPECT(kx_model_log_occupancy(0), 0);
    EXPECT(get_entry(4).spec, 0);
}

/* A thread at its quota sees no invalid way, and a sibling exactly at its
 * quota keeps its ways. Same set 10 as above. */
static void case_quota_edges(void)
{
    commit_t c;

    start(64, 48);
    kx_model_reg_write(REG_TOKEN, 0x0000010F, 0xF);

    /* thread 0 at 2 of 2 with ways 42 and 43 invalid */
    allocate_at(0, PC_A);
    allocate_at(0, PC_B);
    c = allocate_at(0, PC_C);
    EXPECT(c.attempt, 1);
    EXPECT(c.alloc, 0);
    EXPECT(get_entry(40).age, 2);
    EXPECT(get_entry(41).age, 2);
    EXPECT(get_entry(42).valid, 0);

    /* thread 1 fills 42 and 43 and ages them to 0 */
    allocate_at(1, PC_D);
    allocate_at(1, PC_E);
    allocate_at(1, PC_F);
    allocate_at(1, PC_F);
    allocate_at(1, PC_F);
    EXPECT(get_entry(42).age, 0);
    EXPECT(get_entry(43).age, 0);

    /* Q0 = 3, Q1 = 2: thread 1 is not above its quota */
    kx_model_reg_write(REG_QUOTA, 0x00000423, 0xF);
    c = allocate_at(0, PC_C);
    EXPECT(c.attempt, 1);
    EXPECT(c.alloc, 0);
    EXPECT(get_entry(40).age, 1);
    EXPECT(get_entry(41).age, 1);
    EXPECT(get_entry(42).age, 0);

    /* Q1 = 1 flushes thread 1, so ways 42 and 43 are both free */
    kx_model_reg_write(REG_QUOTA, 0x00000413, 0xF);
    EXPECT(get_entry(42).valid, 0);
    EXPECT(get_entry(42).gen, 0);
    EXPECT(get_entry(43).valid, 0);
    EXPECT(get_entry(43).gen, 0);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00000002);
    c = allocate_at(0, PC_C);
    EXPECT(c.alloc, 1);
    EXPECT(c.alloc_entry, 42);
    EXPECT(get_entry(42).thread, 0);
}

/* Thread 1 holds set 10 alone with a record on way 40. Setting thread 0
 * active drops q1 to 2 and flushes thread 1 with its records, so the record
 * stays dead after thread 0's allocation brings way 40 back to its
 * generation. */
static void case_allocation_kill(void)
{
    int      record_block;
    commit_t c;
    int      way;

    start(64, 48);
    kx_model_reg_write(REG_TOKEN, 0x0000010F, 0xF);
    kx_model_reg_write(REG_CTRL, 0x0000002F, 0xF);
    EXPECT(allocate_at(1, PC_A).alloc_entry, 40);
    EXPECT(allocate_at(1, PC_B).alloc_entry, 41);
    EXPECT(allocate_at(1, PC_C).alloc_entry, 42);
    EXPECT(allocate_at(1, PC_D).alloc_entry, 43);

    record_block = new_block(1);
    EXPECT(predict_one(1, record_block, PC_A, 1, 0).hit, 1);

    kx_model_reg_write(REG_CTRL, 0x0000003F, 0xF);
    for (way = 40; way < 44; way++) {
        EXPECT(get_entry(way).valid, 0);
        EXPECT(get_entry(way).gen, 0);
    }
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00000000);

    c = allocate_at(0, PC_E);
    EXPECT(c.alloc_entry, 40);
    EXPECT(get_entry(40).gen, 1);

    c = commit_one(1, record_block, 0, PC_A, 1, 1);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 0);
    EXPECT(get_entry(40).commit, 0);
}

/* Thread 0 alone holds set 10 with ages 1, 2, 2, 3 and way 41 at full
 * confidence. In the cycle of the CTRL write that sets thread 1 active, a
 * prediction hits way 42 and lane 0 commits the overriding exit of way 41,
 * which raises its age to 3. The write then flushes thread 0 whatever the
 * ages, and the record of the write-cycle prediction is dead. */
static void case_quota_drop(void)
{
    int          exit_block;
    int          hit_block;
    int          i;
    prediction_t p;
    commit_t     c;
    entry_t      e;

    start(64, 48);
    kx_model_reg_write(REG_TOKEN, 0x0000010F, 0xF);
    kx_model_reg_write(REG_CTRL, 0x0000001F, 0xF);

    /* ages 3 3 3 3, then 2 2 2 2 */
    EXPECT(allocate_at(0, PC_A).alloc_entry, 40);
    kx_model_reg_write(REG_DOMAIN, 0x00000005, 0xF);
    EXPECT(allocate_at(0, PC_B).alloc_entry, 41);
    EXPECT(allocate_at(0, PC_C).alloc_entry, 42);
    kx_model_reg_write(REG_DOMAIN, 0x00000006, 0xF);
    EXPECT(allocate_at(0, PC_D).alloc_entry, 43);
    kx_model_reg_write(REG_DOMAIN, 0x00000000, 0xF);
    EXPECT(allocate_at(0, PC_E).alloc, 0);

    /* ways 41 and 42 again at age 3, way 41 learns trip 4 to conf 7 */
    kx_model_flush(1, 0, 5);
    EXPECT(allocate_at(0, PC_B).alloc_entry, 41);
    EXPECT(allocate_at(0, PC_C).alloc_entry, 42);
    for (i = 0; i < 8; i++)
        run_loop(0, PC_B, 4);
    EXPECT(get_entry(41).conf, 7);
    EXPECT(get_entry(41).trip, 4);

    /* 1 2 2 1, then way 43 again at age 3 */
    EXPECT(allocate_at(0, PC_E).alloc, 0);
    kx_model_flush(1, 0, 6);
    EXPECT(allocate_at(0, PC_D).alloc_entry, 43);
    EXPECT(get_entry(40).age, 1);
    EXPECT(get_entry(41).age, 2);
    EXPECT(get_entry(42).age, 2);
    EXPECT(get_entry(43).age, 3);

    /* four taken iterations, then the exit overrides a taken main */
    for (i = 0; i < 4; i++)
        run_branch(0, PC_B, 1, 1, 0);
    exit_block = new_block(0);
    p = predict_one(0, exit_block, PC_B, 1, 0);
    EXPECT(p.override_, 1);
    EXPECT(p.loop_dir, 0);

    /* write cycle: prediction, commit, write */
    hit_block = new_block(0);
    EXPECT(predict_one(0, hit_block, PC_C, 0, 0).hit, 1);
    c = commit_one(0, exit_block, 0, PC_B, 0, 1);
    EXPECT(c.live, 1);
    EXPECT(get_entry(41).age, 3);
    kx_model_reg_write(REG_CTRL, 0x0000003F, 0xF);

    for (i = 40; i < 44; i++) {
        e = get_entry(i);
        EXPECT(e.valid, 0);
        EXPECT(e.gen, 0);
    }
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00000000);

    c = commit_one(0, hit_block, 0, PC_C, 0, 0);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 0);
    EXPECT(kx_model_log_occupancy(0), 0);

    /* both threads now allocate within quota 2 */
    EXPECT(allocate_at(0, PC_A).alloc_entry, 40);
    EXPECT(allocate_at(1, PC_B).alloc_entry, 41);
    EXPECT(allocate_at(0, PC_C).alloc_entry, 42);
    EXPECT(allocate_at(1, PC_D).alloc_entry, 43);
    EXPECT(allocate_at(0, PC_E).alloc, 0);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00020002);
}

/* Lowering QUOTA flushes only a thread whose effective quota falls, and an
 * allocation made in the write's cycle is flushed with it, so its
 * generation is inverted twice. A thread set idle is flushed as well. */
static void case_quota_write(void)
{
    int      record_block;
    int      gen;
    commit_t c;

    start(64, 48);
    kx_model_reg_write(REG_TOKEN, 0x0000010F, 0xF);
    kx_model_reg_write(REG_CTRL, 0x0000002F, 0xF);
    EXPECT(allocate_at(1, PC_A).alloc_entry, 40);
    EXPECT(allocate_at(1, PC_B).alloc_entry, 41);
    EXPECT(allocate_at(1, PC_C).alloc_entry, 42);

    /* q1 stays 4 while thread 0 is idle */
    kx_model_reg_write(REG_QUOTA, 0x00000411, 0xF);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00030000);

    /* thread 0 active: q1 falls from 4 to 1, q0 stays 1 */
    kx_model_reg_write(REG_CTRL, 0x0000003F, 0xF);
    EXPECT(get_entry(40).valid, 0);
    EXPECT(get_entry(41).valid, 0);
    EXPECT(get_entry(42).valid, 0);
    EXPECT(get_entry(42).gen, 0);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00000000);

    /* raises and an equal write flush nothing */
    EXPECT(allocate_at(0, PC_A).alloc_entry, 40);
    kx_model_reg_write(REG_QUOTA, 0x00000422, 0xF);
    kx_model_reg_write(REG_QUOTA, 0x00000422, 0x1);
    EXPECT(allocate_at(1, PC_D).alloc_entry, 41);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00010001);

    /* Q1 = 1 flushes thread 1 only */
    kx_model_reg_write(REG_QUOTA, 0x00000412, 0x1);
    EXPECT(get_entry(40).valid, 1);
    EXPECT(get_entry(41).valid, 0);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00000001);

    /* Q1 = 0 in the cycle of a thread 1 allocation into way 41 */
    gen = get_entry(41).gen;
    c   = allocate_at(1, PC_C);
    EXPECT(c.alloc_entry, 41);
    EXPECT(get_entry(41).gen, gen ^ 1);
    kx_model_reg_write(REG_QUOTA, 0x00000402, 0x1);
    EXPECT(get_entry(41).valid, 0);
    EXPECT(get_entry(41).gen, gen);

    /* Q0 = 0 flushes thread 0 */
    kx_model_reg_write(REG_QUOTA, 0x00000400, 0x1);
    EXPECT(get_entry(40).valid, 0);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00000000);

    /* thread 1 set idle: its entries and records go, q0 rises to 4 */
    kx_model_reg_write(REG_QUOTA, 0x00000422, 0x1);
    EXPECT(allocate_at(1, PC_C).alloc_entry, 40);
    record_block = new_block(1);
    EXPECT(predict_one(1, record_block, PC_C, 1, 0).hit, 1);
    kx_model_reg_write(REG_CTRL, 0x0000001F, 0xF);
    EXPECT(get_entry(40).valid, 0);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00000000);
    c = commit_one(1, record_block, 0, PC_C, 1, 1);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 0);

    /* thread 0 reaches all four ways */
    EXPECT(allocate_at(0, PC_A).alloc_entry, 40);
    EXPECT(allocate_at(0, PC_B).alloc_entry, 41);
    EXPECT(allocate_at(0, PC_E).alloc_entry, 42);
    EXPECT(allocate_at(0, PC_F).alloc_entry, 43);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00000004);

    /* one write sets both threads idle and flushes both */
    EXPECT(allocate_at(1, PC_C).alloc, 0);
    kx_model_reg_write(REG_CTRL, 0x0000003F, 0xF);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00000000);
    EXPECT(allocate_at(0, PC_A).alloc_entry, 40);
    EXPECT(allocate_at(1, PC_B).alloc_entry, 41);
    kx_model_reg_write(REG_CTRL, 0x0000000F, 0xF);
    EXPECT(kx_model_reg_read(REG_OCCUPANCY), 0x00000000);
}

/* Y at 0x2000 (set 32, entry 128) learned to conf 7 and overrides disabled.
 * Commits name Y's records with a PC in set 16, so each record is retired
 * as dead but still moves usefulness: loop taken, main not taken. */
static void case_useful_saturation(void)
{
    int      round;
    int      block;
    int      i;
    commit_t c;
    entry_t  e;

    start(64, 48);
    for (round = 0; round < 9; round++)
        run_loop(0, 0x2000, 4);
    kx_model_reg_write(REG_CTRL, 0x0000003D, 0xF);

    for (i = 0; i < 130; i++) {
        block = new_block(0);
        predict_one(0, block, 0x2000, 0, 0);
        kx_model_commit(0, block, 0, 0x1000 >> 1, 0, 0, 0, &c.retire,
                        &c.orphan, &c.live, &c.entry, &c.count, &c.inval,
                        &c.invert, &c.attempt, &c.alloc, &c.alloc_entry);
        EXPECT(c.retire, 1);
        EXPECT(c.live, 0);
        EXPECT(c.entry, 128);
    }
    EXPECT(kx_model_useful(0), -128);
    EXPECT(kx_model_reg_read(REG_USEFUL), 0x00000080);

    e = get_entry(128);
    EXPECT(e.conf, 7);
    EXPECT(e.trip, 4);
    EXPECT(e.commit, 0);

    for (i = 0; i < 260; i++) {
        block = new_block(0);
        predict_one(0, block, 0x2000, 0, 0);
        kx_model_commit(0, block, 0, 0x1000 >> 1, 1, 0, 0, &c.retire,
                        &c.orphan, &c.live, &c.entry, &c.count, &c.inval,
                        &c.invert, &c.attempt, &c.alloc, &c.alloc_entry);
    }
    EXPECT(kx_model_useful(0), 127);
    EXPECT(kx_model_reg_read(REG_USEFUL), 0x0000007F);
    EXPECT(get_entry(128).commit, 0);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 0);
}

/* X at 0x1000 is entry 64. A commit before the response of its block finds
 * no record, and the commit after it retires the record. A squashed
 * request that the redirect left in the log is undone. */
static void case_early_commit(void)
{
    int          block;
    int          later;
    prediction_t p;
    commit_t     c;
    entry_t      e;

    start(64, 48);
    allocate_at(0, 0x1000);

    block = new_block(0);
    kx_model_predict(0, block, 0x1000 >> 5, 1, 0, 1, 0, &p.hit, &p.override_,
                     &p.loop_dir);
    EXPECT(p.hit, 1);
    c = commit_one(0, block, 0, 0x1000, 1, 1);
    EXPECT(c.retire, 0);
    EXPECT(c.orphan, 0);
    EXPECT(c.attempt, 0);
    EXPECT(kx_model_log_occupancy(0), 1);
    EXPECT(get_entry(64).commit, 0);

    kx_model_deliver(0, block);
    c = commit_one(0, block, 0, 0x1000, 1, 1);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 1);
    EXPECT(c.count, 1);
    EXPECT(kx_model_log_occupancy(0), 0);

    /* redirect at the undelivered block itself, which it squashes */
    later = new_block(0);
    kx_model_predict(0, later, 0x1000 >> 5, 1, 0, 1, 0, &p.hit, &p.override_,
                     &p.loop_dir);
    EXPECT(get_entry(64).spec, 2);
    kx_model_redirect(0, later, 0, 1, 0);
    EXPECT(kx_model_log_occupancy(0), 1);
    kx_model_squash(0, later);
    e = get_entry(64);
    EXPECT(kx_model_log_occupancy(0), 0);
    EXPECT(e.spec, 1);
    EXPECT(e.commit, 1);
}

/* Commits use the domain recorded when the block was requested, also for a
 * request with no slot, which is how a squashed request is modelled. */
static void case_block_domain(void)
{
    int          block;
    prediction_t p;
    commit_t     c;

    start(64, 48);
    kx_model_reg_write(REG_DOMAIN, 0x00000003, 0xF);
    block = new_block(0);
    predict_one(0, block, 0x1000, 1, 0);
    kx_model_reg_write(REG_DOMAIN, 0x00000000, 0xF);
    kx_model_redirect(0, block, 0, 1, 0);
    c = commit_one(0, block, 0, 0x1000, 0, 1);
    EXPECT(c.alloc_entry, 64);
    EXPECT(get_entry(64).domain, 3);

    kx_model_reg_write(REG_DOMAIN, 0x00000005, 0xF);
    block = new_block(0);
    kx_model_predict(0, block, 0x2000 >> 5, 0, 0, 0, 0, &p.hit, &p.override_,
                     &p.loop_dir);
    kx_model_deliver(0, block);
    EXPECT(p.hit, 0);
    kx_model_reg_write(REG_DOMAIN, 0x00000000, 0xF);
    c = commit_one(0, block, 0, 0x2000, 0, 1);
    EXPECT(c.alloc_entry, 128);
    EXPECT(get_entry(128).domain, 5);

    /* a hit needs the domain of the request */
    EXPECT(predict_one(0, new_block(0), 0x1000, 1, 0).hit, 0);
    kx_model_reg_write(REG_DOMAIN, 0x00000003, 0xF);
    EXPECT(predict_one(0, new_block(0), 0x1000, 1, 0).hit, 1);
    EXPECT(predict_one(1, new_block(1), 0x1000, 1, 0).hit, 0);
}

/* Loop at 0x1004 (set 17) learned to conf 7, then met as slot 1 behind a
 * missing slot 0 at 0x1000. CONF_LIMIT 2 tests the per-slot confidence. */
static void case_slot1_confidence(void)
{
    int          round;
    prediction_t p;

    start(64, 48);
    for (round = 0; round < 9; round++)
        run_loop(0, 0x1004, 4);
    EXPECT(get_entry(68).conf, 7);
    kx_model_reg_write(REG_QUOTA, 0x00000222, 0xF);

    /* slot 0 confidence 3, slot 1 confidence 0 */
    p = predict_two(0, new_block(0), 0x1000, 0x3, 0, 2, 0x2, 0x3);
    EXPECT(p.hit, 0x2);
    EXPECT(p.override_, 0x2);
    EXPECT(p.loop_dir, 0x2);
    EXPECT(get_entry(68).spec, 1);

    /* slot 0 confidence 0, slot 1 confidence 2 */
    p = predict_two(0, new_block(0), 0x1000, 0x3, 0, 2, 0x2, 0x8);
    EXPECT(p.hit, 0x2);
    EXPECT(p.override_, 0x0);
    EXPECT(p.loop_dir, 0x2);
    EXPECT(get_entry(68).spec, 2);
}

/* Entries 64 at 0x1000 and 68 at 0x1004 learn trip 2 to confidence 7, one
 * slot at a time. Slot 0 then overrides taken, or misses while the main
 * predicts it taken, and slot 1 still reports its hit and override, but
 * logs nothing and leaves its count alone. */
static void case_slot1_not_live(void)
{
    int          round;
    int          k1;
    int          k2;
    prediction_t p;
    commit_t     c;

    start(64, 48);
    for (round = 0; round < 9; round++) {
        run_loop(0, 0x1000, 2);
        run_loop(0, 0x1004, 2);
    }
    EXPECT(get_entry(64).conf, 7);
    EXPECT(get_entry(68).conf, 7);
    EXPECT(get_entry(68).trip, 2);
    kx_model_reg_write(REG_OVR_CNT0, 0, 0xF);

    /* slot 0 overrides taken at count 0 */
    k1 = new_block(0);
    p  = predict_two(0, k1, 0x1000, 0x3, 0, 2, 0x0, 0x0);
    EXPECT(p.hit, 0x3);
    EXPECT(p.override_, 0x3);
    EXPECT(p.loop_dir, 0x3);
    EXPECT(kx_model_log_occupancy(0), 1);
    EXPECT(get_entry(64).spec, 1);
    EXPECT(get_entry(68).spec, 0);

    /* slot 0 at 0x1008 misses and the main predicts it taken */
    k2 = new_block(0);
    p  = predict_two(0, k2, 0x1000, 0x3, 4, 2, 0x1, 0x0);
    EXPECT(p.hit, 0x2);
    EXPECT(p.override_, 0x2);
    EXPECT(p.loop_dir, 0x2);
    EXPECT(kx_model_log_occupancy(0), 1);
    EXPECT(get_entry(68).spec, 0);

    /* only slot 0 of the first block retires and counts */
    c = commit_one(0, k1, 0, 0x1000, 1, 0);
    EXPECT(c.retire, 1);
    EXPECT(c.count, 1);
    c = commit_one(0, k2, 0, 0x1008, 1, 1);
    EXPECT(c.retire, 0);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 1);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 1);
    EXPECT(get_entry(68).spec, 0);
    EXPECT(get_entry(68).commit, 0);
}

/* Both slots on entry 200 (0x3008 and 0x300A). With dir 1 slot 1 sees the
 * count 0 that a not-taken slot 0 leaves; with dir 0 it sees slot 0's count
 * plus one. Slot 0 taken leaves slot 1 without a record. */
static void case_two_slots_taken(void)
{
    int          round;
    int          i;
    prediction_t p;

    /* dir 1, trip 2, conf 7 */
    start(64, 48);
    for (round = 0; round < 9; round++)
        run_loop(0, 0x3008, 2);
    EXPECT(get_entry(200).conf, 7);
    EXPECT(get_entry(200).dir, 1);

    p = predict_two(0, new_block(0), 0x3000, 0x3, 4, 5, 0x0, 0x0);
    EXPECT(p.hit, 0x3);
    EXPECT(p.override_, 0x3);
    EXPECT(p.loop_dir, 0x3);
    EXPECT(get_entry(200).spec, 1);
    EXPECT(kx_model_log_occupancy(0), 1);

    p = predict_two(0, new_block(0), 0x3000, 0x3, 4, 5, 0x0, 0x0);
    EXPECT(p.loop_dir, 0x3);
    EXPECT(get_entry(200).spec, 2);
    EXPECT(kx_model_log_occupancy(0), 2);

    /* slot 0 exits at count 2, so slot 1 is live on count 0 */
    p = predict_two(0, new_block(0), 0x3000, 0x3, 4, 5, 0x0, 0x0);
    EXPECT(p.override_, 0x3);
    EXPECT(p.loop_dir, 0x2);
    EXPECT(get_entry(200).spec, 1);
    EXPECT(kx_model_log_occupancy(0), 4);

    /* dir 0, trip 2, conf 7: two not-taken iterations and a taken exit */
    start(64, 48);
    for (round = 0; round < 10; round++) {
        for (i = 0; i < 2; i++)
            run_branch(0, 0x3008, 0, 0, 0);
        run_branch(0, 0x3008, 1, 0, 0);
    }
    EXPECT(get_entry(200).dir, 0);
    EXPECT(get_entry(200).trip, 2);
    EXPECT(get_entry(200).conf, 7);
    EXPECT(get_entry(200).spec, 0);

    /* slot 0 continues not taken at count 0, slot 1 sees count 1 */
    p = predict_two(0, new_block(0), 0x3000, 0x3, 4, 5, 0x3, 0x0);
    EXPECT(p.hit, 0x3);
    EXPECT(p.override_, 0x3);
    EXPECT(p.loop_dir, 0x0);
    EXPECT(get_entry(200).spec, 2);
    EXPECT(kx_model_log_occupancy(0), 2);

    /* slot 0 exits taken at count 2, slot 1 reports count 3 */
    p = predict_two(0, new_block(0), 0x3000, 0x3, 4, 5, 0x0, 0x0);
    EXPECT(p.hit, 0x3);
    EXPECT(p.override_, 0x3);
    EXPECT(p.loop_dir, 0x1);
    EXPECT(get_entry(200).spec, 0);
    EXPECT(kx_model_log_occupancy(0), 3);
}

/* A branch at 0x1000 that leaves its loop when taken: three not-taken
 * iterations and a taken exit, main always not taken. Trip 1 allocates at
 * the exit with dir 1, the first not-taken commit of trip 2 inverts the
 * entry to count 1, and its exit learns trip 3. Trips 3 to 9 raise conf to
 * 7, and trip 10 predicts every iteration and the exit. */
static void case_exit_taken_loop(void)
{
    branch_t b;
    entry_t  e;
    int      round;
    int      i;

    start(64, 48);
    for (i = 0; i < 3; i++)
        run_branch(0, 0x1000, 0, 0, 0);
    b = run_branch(0, 0x1000, 1, 0, 0);
    EXPECT(b.committed.alloc_entry, 64);
    EXPECT(get_entry(64).dir, 1);
    EXPECT(get_entry(64).gen, 1);

    b = run_branch(0, 0x1000, 0, 0, 0);
    EXPECT(b.predicted.hit, 1);
    EXPECT(b.predicted.loop_dir, 0);
    EXPECT(b.committed.live, 1);
    EXPECT(b.committed.invert, 1);
    EXPECT(b.committed.count, 1);
    EXPECT(b.committed.attempt, 0);
    e = get_entry(64);
    EXPECT(e.valid, 1);
    EXPECT(e.dir, 0);
    EXPECT(e.gen, 0);
    EXPECT(e.trip, 0);
    EXPECT(e.conf, 0);
    EXPECT(e.age, 3);
    EXPECT(e.spec, 1);
    EXPECT(e.commit, 1);
    EXPECT(kx_model_tokens(0), 3);

    for (i = 0; i < 2; i++)
        EXPECT(run_branch(0, 0x1000, 0, 0, 0).committed.invert, 0);
    EXPECT(get_entry(64).commit, 3);
    b = run_branch(0, 0x1000, 1, 0, 0);
    EXPECT(b.predicted.loop_dir, 0);
    EXPECT(b.committed.attempt, 0);
    EXPECT(get_entry(64).trip, 3);
    EXPECT(get_entry(64).conf, 0);
    EXPECT(get_entry(64).spec, 0);

    for (round = 3; round <= 9; round++) {
        for (i = 0; i < 3; i++)
            run_branch(0, 0x1000, 0, 0, 0);
        run_branch(0, 0x1000, 1, 0, 0);
    }
    EXPECT(get_entry(64).conf, 7);
    kx_model_reg_write(REG_OVR_CNT0, 0, 0xF);
    kx_model_reg_write(REG_OVR_OK0, 0, 0xF);

    for (i = 0; i < 3; i++) {
        b = run_branch(0, 0x1000, 0, 0, 0);
        EXPECT(b.predicted.override_, 1);
        EXPECT(b.predicted.loop_dir, 0);
    }
    b = run_branch(0, 0x1000, 1, 0, 0);
    EXPECT(b.predicted.override_, 1);
    EXPECT(b.predicted.loop_dir, 1);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 4);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 4);
    EXPECT(kx_model_useful(0), 1);
    EXPECT(get_entry(64).age, 4);

    /* DBG_ENTRY: valid, dir 0, tag 0x010, conf 7, age 4, gen 0 */
    kx_model_reg_write(REG_DBG_INDEX, 64, 0xF);
    EXPECT(kx_model_debug_read(), 0x04701001);
    EXPECT(kx_model_reg_read(REG_DBG_TRIP), 3);
}

/* Entry 64 at trip 2 and conf 7 overrides a block that runs its loop with no
 * taken iteration. The zero trip inverts it and costs the override; the
 * next trip of two taken iterations exits at once in the new direction and
 * inverts it back, so the trip is learned again from 1. */
static void case_loop_once(void)
{
    branch_t b;
    entry_t  e;
    int      round;

    start(64, 48);
    for (round = 0; round < 9; round++)
        run_loop(0, 0x1000, 2);
    EXPECT(get_entry(64).conf, 7);
    EXPECT(get_entry(64).gen, 1);
    kx_model_reg_write(REG_OVR_CNT0, 0, 0xF);
    kx_model_reg_write(REG_OVR_OK0, 0, 0xF);

    b = run_branch(0, 0x1000, 0, 1, 0);
    EXPECT(b.predicted.override_, 1);
    EXPECT(b.predicted.loop_dir, 1);
    EXPECT(b.committed.invert, 1);
    EXPECT(b.committed.attempt, 0);
    EXPECT(kx_model_reg_read(REG_OVR_CNT0), 1);
    EXPECT(kx_model_reg_read(REG_OVR_OK0), 0);
    EXPECT(kx_model_useful(0), 0);
    e = get_entry(64);
    EXPECT(e.dir, 0);
    EXPECT(e.gen, 0);
    EXPECT(e.trip, 0);
    EXPECT(e.conf, 0);
    EXPECT(e.age, 3);
    EXPECT(e.spec, 1);
    EXPECT(e.commit, 1);

    /* T exits at count 1, T exits at count 0 and inverts, N exits at 1 */
    b = run_branch(0, 0x1000, 1, 1, 0);
    EXPECT(b.committed.invert, 0);
    EXPECT(get_entry(64).trip, 1);
    EXPECT(get_entry(64).commit, 0);
    b = run_branch(0, 0x1000, 1, 1, 0);
    EXPECT(b.committed.invert, 1);
    EXPECT(get_entry(64).dir, 1);
    EXPECT(get_entry(64).gen, 1);
    EXPECT(get_entry(64).commit, 1);
    b = run_branch(0, 0x1000, 0, 1, 0);
    EXPECT(b.committed.invert, 0);
    EXPECT(get_entry(64).trip, 1);
    EXPECT(get_entry(64).conf, 0);

    run_loop(0, 0x1000, 2);
    EXPECT(get_entry(64).trip, 2);
    EXPECT(get_entry(64).conf, 0);
    for (round = 0; round < 7; round++)
        run_loop(0, 0x1000, 2);
    EXPECT(get_entry(64).conf, 7);
    EXPECT(run_loop(0, 0x1000, 2).override_, 1);
    EXPECT(get_entry(64).dir, 1);
}

/* Entry 64 is allocated by a taken commit. Three blocks predict it at count
 * 0 before the first commits not taken and inverts it, which kills their
 * records. A fourth block counts in the new direction, and a redirect at the
 * second block rewinds across the inversion: the dead records restore
 * nothing, and the count returns to the committed 1. */
static void case_direction_rewind(void)
{
    int      k[4];
    int      i;
    commit_t c;

    start(64, 48);
    EXPECT(run_branch(0, 0x1000, 1, 0, 0).committed.alloc_entry, 64);
    for (i = 0; i < 3; i++) {
        k[i] = new_block(0);
        EXPECT(predict_one(0, k[i], 0x1000, 0, 0).hit, 1);
    }
    EXPECT(get_entry(64).spec, 0);
    EXPECT(kx_model_log_occupancy(0), 3);

    c = commit_one(0, k[0], 0, 0x1000, 0, 0);
    EXPECT(c.live, 1);
    EXPECT(c.invert, 1);
    EXPECT(get_entry(64).spec, 1);
    EXPECT(get_entry(64).dir, 0);

    k[3] = new_block(0);
    EXPECT(predict_one(0, k[3], 0x1000, 0, 0).loop_dir, 0);
    EXPECT(get_entry(64).spec, 2);

    kx_model_redirect(0, k[1], 0, 1, 1);
    EXPECT(kx_model_log_occupancy(0), 1);
    EXPECT(get_entry(64).spec, 1);
    EXPECT(get_entry(64).commit, 1);

    /* the dead record of the point retires without learning */
    c = commit_one(0, k[1], 0, 0x1000, 1, 0);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 0);
    EXPECT(c.attempt, 0);
    EXPECT(get_entry(64).spec, 1);
    EXPECT(get_entry(64).commit, 1);
    EXPECT(kx_model_log_occupancy(0), 0);
}

/* Two commits of entry 64 back to back, as lanes 0 and 1 of one cycle. A
 * zero trip on lane 0 kills lane 1's record, and a normal exit on lane 0
 * leaves lane 1 a zero trip that inverts. */
static void case_two_lanes_one_entry(void)
{
    int      k[4];
    int      round;
    int      i;
    commit_t c;

    /* lane 0 inverts a fresh entry, lane 1 retires dead */
    start(64, 48);
    EXPECT(allocate_at(0, 0x1000).alloc_entry, 64);
    for (i = 0; i < 2; i++) {
        k[i] = new_block(0);
        predict_one(0, k[i], 0x1000, 0, 0);
    }
    c = commit_one(0, k[0], 0, 0x1000, 0, 0);
    EXPECT(c.invert, 1);
    c = commit_one(0, k[1], 0, 0x1000, 0, 0);
    EXPECT(c.retire, 1);
    EXPECT(c.live, 0);
    EXPECT(get_entry(64).commit, 1);
    EXPECT(get_entry(64).spec, 1);
    EXPECT(get_entry(64).dir, 0);

    /* trip 2 at conf 3, then T T N and a lone N: lane 0 exits on the trip,
     * lane 1 exits at count 0 */
    start(64, 48);
    for (round = 0; round < 5; round++)
        run_loop(0, 0x1000, 2);
    EXPECT(get_entry(64).conf, 3);
    for (i = 0; i < 2; i++)
        run_branch(0, 0x1000, 1, 1, 0);
    for (i = 0; i < 2; i++) {
        k[i] = new_block(0);
        predict_one(0, k[i], 0x1000, 0, 0);
    }
    c = commit_one(0, k[0], 0, 0x1000, 0, 0);
    EXPECT(c.live, 1);
    EXPECT(c.invert, 0);
    EXPECT(c.count, 0);
    EXPECT(get_entry(64).conf, 4);
    c = commit_one(0, k[1], 0, 0x1000, 0, 0);
    EXPECT(c.live, 1);
    EXPECT(c.invert, 1);
    EXPECT(c.count, 1);
    EXPECT(get_entry(64).dir, 0);
    EXPECT(get_entry(64).conf, 0);
    EXPECT(get_entry(64).trip, 0);
}

/* gshare with 10 index bits and 8 history bits. Counters start weakly not
 * taken. Eight taken updates land on eight different histories; the ninth
 * and tenth both use history 0xFF. */
static void case_gshare(void)
{
    uint64_t pc = 0x1000 >> 1;
    int      dir;
    int      conf;
    int      i;

    case_errors = 0;
    kx_gshare_init(10, 8);
    kx_gshare_predict(0, pc, &dir, &conf);
    EXPECT(dir, 0);
    EXPECT(conf, 0);

    for (i = 0; i < 9; i++)
        kx_gshare_update(0, pc, 1);
    kx_gshare_predict(0, pc, &dir, &conf);
    EXPECT(dir, 1);
    EXPECT(conf, 0);

    kx_gshare_update(0, pc, 1);
    kx_gshare_predict(0, pc, &dir, &conf);
    EXPECT(dir, 1);
    EXPECT(conf, 3);

    /* thread 1 history is still 0, whose counter was raised once */
    kx_gshare_predict(1, pc, &dir, &conf);
    EXPECT(dir, 1);
    EXPECT(conf, 0);

    kx_gshare_reset();
    kx_gshare_predict(0, pc, &dir, &conf);
    EXPECT(dir, 0);
    EXPECT(conf, 0);
}

/* Block 0 of thread 0 has committed and blocks 1 to 48 (positions 1 to 48,
 * pointer 48 is wrap 1 index 0) are in flight with 96 records: slot 0 on A
 * at 0x1000 not taken and slot 1 on B at 0x1004, taken by the main. A
 * mispredict at (48, 1) corrects B, and the next redirect at (0, 1), older
 * by 48 positions, removes every record, so both counts return to the
 * committed ones. A record of thread 1 is left alone. */
static void case_redirect_wrap(void)
{
    int          block;
    int          first;
    int          last = 0;
    int          other;
    int          i;
    prediction_t p;
    commit_t     c;

    start(64, 48);
    EXPECT(allocate_at(0, 0x1000).alloc_entry, 64);
    EXPECT(allocate_at(0, 0x1004).alloc_entry, 68);
    EXPECT(allocate_at(1, 0x2000).alloc_entry, 128);
    ftq_next[0] = 0;

    /* block 0, committed in both slots */
    block = new_block(0);
    p = predict_two(0, block, 0x1000, 3, 0, 2, 2, 0);
    EXPECT(p.hit, 3);
    c = commit_one(0, block, 0, 0x1000, 0, 0);
    EXPECT(c.retire, 1);
    c = commit_one(0, block, 1, 0x1004, 1, 1);
    EXPECT(c.count, 1);
    EXPECT(get_entry(68).spec, 1);

    first = ftq_next[0];
    for (i = 0; i < 48; i++) {
        last = new_block(0);
        p = predict_two(0, last, 0x1000, 3, 0, 2, 2, 0);
        EXPECT(p.hit, 3);
    }
    EXPECT(first, 1);
    EXPECT(last, 64);
    EXPECT(kx_model_log_occupancy(0), 96);
    EXPECT(get_entry(68).spec, 49);

    /* A's commit of block 0 exited with count 0 and inverted it to count
     * 1, and its not-taken predictions count on */
    EXPECT(get_entry(64).dir, 0);
    EXPECT(get_entry(64).spec, 49);

    other = new_block(1);
    predict_one(1, other, 0x2000, 1, 0);
    EXPECT(get_entry(128).spec, 1);

    kx_model_redirect(0, 64, 1, 1, 0);
    EXPECT(kx_model_log_occupancy(0), 96);
    EXPECT(get_entry(68).spec, 0);

    kx_model_redirect(0, 0, 1, 0, 0);
    EXPECT(kx_model_log_occupancy(0), 0);
    EXPECT(get_entry(68).spec, 1);
    EXPECT(get_entry(68).commit, 1);
    EXPECT(get_entry(64).spec, 1);
    EXPECT(get_entry(64).commit, 1);
    EXPECT(kx_model_log_occupancy(1), 1);
    EXPECT(get_entry(128).spec, 1);

    /* a younger point than the last one removes nothing more */
    kx_model_redirect(0, 64, 1, 1, 1);
    EXPECT(get_entry(68).spec, 1);

    /* thread 0 restarts behind block 0 */
    ftq_next[0] = 1;
    block = new_block(0);
    p = predict_two(0, block, 0x1000, 3, 0, 2, 2, 0);
    EXPECT(p.hit, 3);
    c = commit_one(0, block, 0, 0x1000, 0, 0);
    EXPECT(c.retire, 1);
    EXPECT(c.orphan, 0);
    c = commit_one(0, block, 1, 0x1004, 1, 1);
    EXPECT(c.count, 2);
}

/* DBG_INDEX keeps the entry bits of the size, a snapshot shows every field
 * of a valid entry and only VALID and GEN of an invalid one, and DBG_TRIP
 * and DBG_COUNT keep the snapshot until the next read of DBG_ENTRY. */
static void case_debug_regs(void)
{
    int i;

    start(64, 48);
    EXPECT(kx_model_reg_read(REG_DBG_INDEX), 0);
    EXPECT(kx_model_reg_read(REG_DBG_TRIP), 0);
    EXPECT(kx_model_reg_read(REG_DBG_COUNT), 0);
    EXPECT(kx_model_reg_defined(REG_DBG_TRIP), 0xFFFFFFFF);
    kx_model_reg_write(REG_DBG_INDEX, 0xFFFFFFFF, 0xE);
    EXPECT(kx_model_reg_read(REG_DBG_INDEX), 0);
    kx_model_reg_write(REG_DBG_INDEX, 0xFFFFFFFF, 0xF);
    EXPECT(kx_model_reg_read(REG_DBG_INDEX), 0xFF);

    /* entry 64 at trip 4, conf 2, commit 1 and spec 2 */
    kx_model_reg_write(REG_DOMAIN, 0x00000009, 0xF);
    EXPECT(allocate_at(0, 0x1000).alloc_entry, 64);
    for (i = 0; i < 3; i++)
        run_loop(0, 0x1000, 4);
    run_branch(0, 0x1000, 1, 1, 0);
    predict_one(0, new_block(0), 0x1000, 1, 0);
    EXPECT(get_entry(64).conf, 2);

    kx_model_reg_write(REG_DBG_INDEX, 64, 0x1);
    EXPECT(kx_model_debug_read(), 0x13201095);
    EXPECT(kx_model_reg_read(REG_DBG_ENTRY), 0x13201095);
    EXPECT(kx_model_reg_defined(REG_DBG_ENTRY), 0x1777FFF7);
    EXPECT(kx_model_reg_read(REG_DBG_TRIP), 4);
    EXPECT(kx_model_reg_read(REG_DBG_COUNT), 0x00010002);
    EXPECT(kx_model_reg_defined(REG_DBG_COUNT), 0x3FFF3FFF);

    /* the snapshot stands while the entry changes */
    kx_model_flush(2, 0, 0);
    EXPECT(kx_model_reg_read(REG_DBG_TRIP), 4);
    EXPECT(kx_model_reg_read(REG_DBG_COUNT), 0x00010002);
    EXPECT(kx_model_debug_read(), 0x00000000);
    EXPECT(kx_model_reg_defined(REG_DBG_ENTRY), 0x10000001);
    EXPECT(kx_model_reg_defined(REG_DBG_TRIP), 0);
    EXPECT(kx_model_reg_defined(REG_DBG_COUNT), 0);

    /* entry 68 of thread 1 in domain 0, flushed and allocated again */
    kx_model_reg_write(REG_DBG_INDEX, 68, 0xF);
    EXPECT(allocate_at(1, 0x1004).alloc_entry, 68);
    kx_model_flush(0, 1, 0);
    EXPECT(kx_model_debug_read(), 0x00000000);
    EXPECT(allocate_at(1, 0x1004).alloc_entry, 68);
    EXPECT(kx_model_debug_read(), 0x13001007);
    kx_model_flush(1, 0, 9);
    EXPECT(kx_model_debug_read(), 0x13001007);

    /* way 40 replaced at age 0 and then flushed is invalid with gen 1 */
    kx_model_reg_write(REG_TOKEN, 0x0000010F, 0xF);
    kx_model_reg_write(REG_DOMAIN, 0x00000000, 0xF);
    EXPECT(allocate_at(0, PC_A).alloc_entry, 40);
    EXPECT(allocate_at(0, PC_B).alloc_entry, 41);
    for (i = 0; i < 3; i++)
        EXPECT(allocate_at(0, PC_C).alloc, 0);
    EXPECT(allocate_at(0, PC_C).alloc_entry, 40);
    kx_model_reg_write(REG_DBG_INDEX, 40, 0xF);
    EXPECT(kx_model_debug_read(), 0x03008205);
    kx_model_flush(0, 0, 0);
    EXPECT(kx_model_debug_read(), 0x10000000);
    EXPECT(kx_model_reg_defined(REG_DBG_ENTRY), 0x10000001);

    /* reset clears the index and the snapshot */
    kx_model_reset();
    EXPECT(kx_model_reg_read(REG_DBG_INDEX), 0);
    EXPECT(kx_model_reg_read(REG_DBG_COUNT), 0);

    /* 2 sets: 8 entries, a 3-bit index */
    start(2, 8);
    kx_model_reg_write(REG_DBG_INDEX, 0x000000FD, 0xF);
    EXPECT(kx_model_reg_read(REG_DBG_INDEX), 5);
    EXPECT(allocate_at(0, 0x1000).alloc_entry, 4);
    kx_model_reg_write(REG_DBG_INDEX, 4, 0xF);
    EXPECT(kx_model_debug_read(), 0x13001005);
}

/* --------------------------------------------------------------------------
 * Runner
 * -------------------------------------------------------------------------- */

typedef struct {
    const char *name;
    void      (*run)(void);
} test_case_t;

int main(void)
{
    static const test_case_t cases[] = {
        { "fold of a known pc",                    case_fold              },
        { "loop of trip 4 to confidence 7",        case_loop_trip4        },
        { "both slots on one entry",               case_two_slots         },
        { "redirect undo and correction",          case_redirect_undo     },
        { "correction then commit",                case_correction_commit },
        { "orphan records",                        case_orphan            },
        { "token bucket empty and refill",         case_tokens            },
        { "candidates under quotas",               case_quota             },
        { "trip count past 16383",                 case_overflow          },
        { "flush of each kind",                    case_flush             },
        { "dead record removed without undo",      case_dead_record       },
        { "usefulness and override gating",        case_useful_gate       },
        { "counter clear",                         case_counter_clear     },
        { "register access",                       case_registers         },
        { "pointer wrap at formal sizes",          case_small_wrap        },
        { "quota edges",                           case_quota_edges       },
        { "quota drop flushes with records",       case_allocation_kill   },
        { "quota drop beside a commit, ages moot", case_quota_drop        },
        { "quota writes and idle flush",           case_quota_write       },
        { "older second redirect across the wrap", case_redirect_wrap     },
        { "debug registers and snapshot",          case_debug_regs        },
        { "usefulness saturation, record off set", case_useful_saturation },
        { "commit before the response, squash",    case_early_commit      },
        { "block domain at request",               case_block_domain      },
        { "slot 1 main confidence",                case_slot1_confidence  },
        { "slot 1 reported after a taken slot 0",  case_slot1_not_live    },
        { "both slots on one entry, slot 0 taken", case_two_slots_taken   },
        { "loop that exits when taken",            case_exit_taken_loop   },
        { "loop entered once, no taken iteration", case_loop_once         },
        { "rewind across a direction change",      case_direction_rewind  },
        { "zero trip and trip on two lanes",       case_two_lanes_one_entry },
        { "gshare counters and history",           case_gshare            }
    };
    int count  = (int)(sizeof(cases) / sizeof(cases[0]));
    int passed = 0;
    int failed = 0;
    int i;

    for (i = 0; i < count; i++) {
        cases[i].run();
        if (case_errors == 0) {
            printf("PASS  %s\n", cases[i].name);
            passed++;
        } else {
            printf("FAIL  %s (%d mismatches)\n", cases[i].name, case_errors);
            failed++;
        }
    }
    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}
