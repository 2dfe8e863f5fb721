/* ==========================================================================
 * kx_gshare.h : gshare main predictor for the testbench, DPI-C API
 * ========================================================================== */

#ifndef KX_GSHARE_H
#define KX_GSHARE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

void kx_gshare_init(int index_bits, int history_bits);

/* pc holds PC bits 38:1. conf is 3 for a saturated counter, 0 otherwise. */
void kx_gshare_predict(int thread, uint64_t pc, int *dir, int *conf);

void kx_gshare_update(int thread, uint64_t pc, int taken);

void kx_gshare_reset(void);

#ifdef __cplusplus
}
#endif

#endif
