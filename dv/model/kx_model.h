/* ==========================================================================
 * kx_model.h : Kalix-LP transaction-level reference model, DPI-C API
 * ========================================================================== */

#ifndef KX_MODEL_H
#define KX_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* --------------------------------------------------------------------------
 * Life cycle
 * -------------------------------------------------------------------------- */

/* Sizes as in the parameters of kx_top; the default is (64, 48, 96). */
void kx_model_init(int sets, int ftq_depth, int log_depth);

/* Reset state of the interface specification, section 2. */
void kx_model_reset(void);

/* --------------------------------------------------------------------------
 * Transactions, called in the order of section 10 within each cycle:
 * flush, predict, redirect, commit lane 0, commit lane 1, register write.
 * -------------------------------------------------------------------------- */

void kx_model_flush(int kind, int thread, int domain);

/* blk holds PC bits 38:5, slot_off the two 4-bit offsets (slot 1 in 7:4),
 * main_dir and main_conf the values sampled in the request's P2 cycle.
 * Outputs hold 2 bits each, slot 1 in bit 1. */
void kx_model_predict(int thread, int ftq, uint64_t blk, int slot_valid,
                      int slot_off, int main_dir, int main_conf,
                      int *hit, int *override_, int *loop_dir);

/* Response of block (thread, ftq) delivered; call after the commits of
 * that cycle. Until then a commit finds none of the block's records. */
void kx_model_deliver(int thread, int ftq);

/* Request (thread, ftq) squashed by a redirect of this cycle; call after
 * the redirect, for the younger squashed request first. */
void kx_model_squash(int thread, int ftq);

void kx_model_redirect(int thread, int ftq, int slot, int mispredict,
                       int taken);

/* pc holds PC bits 38:1. The outputs are the observation fields of the
 * interface specification, section 13.1. */
void kx_model_commit(int thread, int ftq, int slot, uint64_t pc, int taken,
                     int backward, int main_dir,
                     int *retire, int *orphan, int *live, int *entry,
                     int *count, int *inval, int *invert, int *attempt,
                     int *alloc, int *alloc_entry);

void kx_model_reg_write(int addr, uint32_t data, int strb);

/* --------------------------------------------------------------------------
 * Queries
 * -------------------------------------------------------------------------- */

/* Value of a register whose contents the model defines (every register
 * but STATUS, whose ORPHAN field alone is returned, in bits 31:24). A read
 * of DBG_ENTRY returns the last snapshot, which kx_model_debug_read takes. */
uint32_t kx_model_reg_read(int addr);

/* Bits of kx_model_reg_read(addr) that the specification defines: ORPHAN
 * of STATUS, and VALID and GEN alone after a snapshot of an invalid entry. */
uint32_t kx_model_reg_defined(int addr);

/* Snapshot of entry DBG_INDEX.ENTRY for a read of DBG_ENTRY, whose value it
 * returns. DBG_TRIP and DBG_COUNT then read the same snapshot. */
uint32_t kx_model_debug_read(void);

void kx_model_get_entry(int entry, int *valid, int *thread, int *domain,
                        int *tag, int *trip, int *conf, int *age, int *gen,
                        int *spec, int *commit);

/* Loop direction of an entry, 1 when taken continues its loop. */
int kx_model_entry_dir(int entry);

/* Number of records in the log of a thread. */
int kx_model_log_occupancy(int thread);

/* Usefulness counter of a thread, as a signed value. */
int kx_model_useful(int thread);

/* Tokens in the bucket of a thread. */
int kx_model_tokens(int thread);

#ifdef __cplusplus
}
#endif

#endif
