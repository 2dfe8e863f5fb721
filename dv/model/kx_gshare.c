/* ==========================================================================
 * kx_gshare.c : gshare main predictor for the testbench
 * ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kx_gshare.h"

/* --------------------------------------------------------------------------
 * State
 * -------------------------------------------------------------------------- */

#define GSHARE_THREADS       2
#define GSHARE_INDEX_MAX     24
#define GSHARE_HISTORY_MAX   64
#define GSHARE_WEAK_NOT      1
#define GSHARE_STRONG_TAKEN  3

typedef struct {
    int       index_bits;
    int       history_bits;
    uint8_t  *counters;
    uint64_t  history[GSHARE_THREADS];
} gshare_state_t;

static gshare_state_t gshare;

/* --------------------------------------------------------------------------
 * Life cycle
 * -------------------------------------------------------------------------- */

void kx_gshare_init(int index_bits, int history_bits)
{
    if (index_bits < 1)
        index_bits = 1;
    if (index_bits > GSHARE_INDEX_MAX)
        index_bits = GSHARE_INDEX_MAX;
    if (history_bits < 0)
        history_bits = 0;
    if (history_bits > GSHARE_HISTORY_MAX)
        history_bits = GSHARE_HISTORY_MAX;

    free(gshare.counters);
    gshare.index_bits   = index_bits;
    gshare.history_bits = history_bits;
    gshare.counters     = (uint8_t *)malloc((size_t)1 << index_bits);
    if (gshare.counters == NULL) {
        fprintf(stderr, "kx_gshare: out of memory\n");
        abort();
    }
    kx_gshare_reset();
}

void kx_gshare_reset(void)
{
    int t;

    if (gshare.counters == NULL) {
        kx_gshare_init(12, 12);
        return;
    }
    memset(gshare.counters, GSHARE_WEAK_NOT, (size_t)1 << gshare.index_bits);
    for (t = 0; t < GSHARE_THREADS; t++)
        gshare.history[t] = 0;
}

/* --------------------------------------------------------------------------
 * Index
 * -------------------------------------------------------------------------- */

static uint64_t fold(uint64_t value, int bits)
{
    uint64_t mask   = ((uint64_t)1 << bits) - 1;
    uint64_t folded = 0;

    while (value != 0) {
        folded ^= value & mask;
        value >>= bits;
    }
    return folded;
}

static size_t gshare_index(int thread, uint64_t pc)
{
    int bits = gshare.index_bits;

    return (size_t)(fold(pc, bits) ^ fold(gshare.history[thread & 1], bits));
}

/* --------------------------------------------------------------------------
 * Predict and update
 * -------------------------------------------------------------------------- */

void kx_gshare_predict(int thread, uint64_t pc, int *dir, int *conf)
{
    int counter;

    if (gshare.counters == NULL)
        kx_gshare_init(12, 12);
    counter = gshare.counters[gshare_index(thread, pc)];
    *dir  = counter >= 2;
    *conf = (counter == 0 || counter == GSHARE_STRONG_TAKEN) ? 3 : 0;
}

void kx_gshare_update(int thread, uint64_t pc, int taken)
{
    uint8_t  *counter;
    uint64_t  mask;

    if (gshare.counters == NULL)
        kx_gshare_init(12, 12);
    counter = &gshare.counters[gshare_index(thread, pc)];
    if (taken && *counter < GSHARE_STRONG_TAKEN)
        (*counter)++;
    if (!taken && *counter > 0)
        (*counter)--;

    mask = gshare.history_bits >= 64 ? ~(uint64_t)0
                                     : ((uint64_t)1 << gshare.history_bits) - 1;
    gshare.history[thread & 1] =
        ((gshare.history[thread & 1] << 1) | (uint64_t)(taken & 1)) & mask;
}
