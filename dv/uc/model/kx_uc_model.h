/* ==========================================================================
 * kx_uc_model.h : Kalix-UC transaction-level reference model, DPI-C API
 * ========================================================================== */

#ifndef KX_UC_MODEL_H
#define KX_UC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* --------------------------------------------------------------------------
 * Sizes and codes
 * -------------------------------------------------------------------------- */

#define KX_UC_WAYS        8
#define KX_UC_UOPS        6
#define KX_UC_PARTS       3
#define KX_UC_CAUSES      8

#define KX_UC_DROP_OFF     0
#define KX_UC_DROP_ORPHAN  1
#define KX_UC_DROP_MALFORM 2
#define KX_UC_DROP_LENGTH  3
#define KX_UC_DROP_SPACE   4
#define KX_UC_DROP_RESTART 5
#define KX_UC_DROP_CROSS   6
#define KX_UC_DROP_STALE   7

#define KX_UC_REG_ID        0x000
#define KX_UC_REG_CTRL      0x004
#define KX_UC_REG_FILL_WAIT 0x008
#define KX_UC_REG_STATUS    0x00C
#define KX_UC_REG_INV_COUNT 0x010
#define KX_UC_REG_INV_LINES 0x014
#define KX_UC_REG_THREAD    0x040
#define KX_UC_REG_REQ       0x00
#define KX_UC_REG_HIT       0x04
#define KX_UC_REG_UOPS      0x08
#define KX_UC_REG_INSTALL   0x0C
#define KX_UC_REG_DROP      0x10

/* --------------------------------------------------------------------------
 * Life cycle
 * -------------------------------------------------------------------------- */

/* Sizes as the parameters of kx_uc_top. */
void kx_uc_model_init(int sets, int fill_lines, int fill_runs);

/* State of the block after reset (interface section 2). */
void kx_uc_model_reset(void);

/* --------------------------------------------------------------------------
 * One cycle, called in this order:
 *   kx_uc_model_apb         register access phase, if any
 *   kx_uc_model_kills       flush, invalidation, mode change, install steps
 *   kx_uc_model_request     request accepted
 *   kx_uc_model_rsp_*       response handshake
 *   kx_uc_model_redirect    redirect
 *   kx_uc_model_fill        fill beat (after kx_uc_model_fill_uop)
 *   kx_uc_model_end_cycle
 * -------------------------------------------------------------------------- */

/* Access phase of an APB transfer. Returns the expected read data, which
 * reflects the start of the cycle, and the expected PSLVERR. *defined gets
 * the bits of the read data that the specification fixes at this point. */
uint32_t kx_uc_model_apb(int write, int addr, uint32_t wdata, int *slverr,
                         uint32_t *defined);

/* Kill phase and install steps of the cycle. The step inputs are the
 * observation nets of interface section 13; the outputs are the values that
 * the model expects from them (-1 where the net is not valid). */
void kx_uc_model_kills(int flush_valid, int flush_all, int flush_thread,
                       int inv_valid, uint64_t inv_line,
                       int evict_valid, int evict_set, int evict_ways,
                       int place_valid, int place_ways,
                       int end_valid, int end_commit,
                       int *exp_evict_ways, int *exp_place_ways,
                       int *exp_end_commit);

/* Request accepted this cycle; addr is the window address (bits 43:5). */
void kx_uc_model_request(int thread, int ftq, uint64_t addr, int entry,
                         int exit_off);

/* Head of the expected response queue. Returns 0 when the queue is empty. */
int kx_uc_model_rsp_head(int *thread, int *ftq, int *hit, int *last,
                         int *count, int *end, int *part, int64_t *accepted);
void kx_uc_model_rsp_uop(int slot, uint64_t *payload, int *offset);

/* Handshake of the head response this cycle. */
void kx_uc_model_rsp_pop(void);

void kx_uc_model_redirect(int thread);

/* Micro-op slot of the beat of this cycle, then the beat itself. */
void kx_uc_model_fill_uop(int slot, uint64_t payload, int offset);
void kx_uc_model_fill(int thread, int first, int last, uint64_t addr,
                      int entry, int ticket, int count, int end);

void kx_uc_model_end_cycle(void);

/* --------------------------------------------------------------------------
 * Queries
 * -------------------------------------------------------------------------- */

/* Epochs as shown on m_epoch in the current cycle, thread 1 in bits 15:8. */
int kx_uc_model_epoch(void);

/* Register value at the start of the current cycle, whatever its access. */
uint32_t kx_uc_model_reg(int addr);

/* No response pending, no thread open or dropping, no install queued. */
int kx_uc_model_quiet(void);

int kx_uc_model_pending(void);
int kx_uc_model_installs_queued(void);
int kx_uc_model_open_state(int thread);
int64_t kx_uc_model_cycle(void);

/* Valid line of a way, for directed checks: returns valid and the key. */
int kx_uc_model_line(int set, int way, int *thread, uint64_t *tag,
                     int *entry, int *part);

/* Drops counted by the last kx_uc_model_fill, bit 8*thread + cause. */
int kx_uc_model_last_drops(void);

/* Install step outcomes seen since reset, by kind. */
int kx_uc_model_step_count(int kind);
#define KX_UC_STEP_REPLACE      0
#define KX_UC_STEP_EVICT        1
#define KX_UC_STEP_PLACE        2
#define KX_UC_STEP_COMMIT       3
#define KX_UC_STEP_STALE        4
#define KX_UC_STEP_REPLACE_HELD 5
#define KX_UC_STEP_FREE_NEW_HIT 6
#define KX_UC_STEP_KINDS        7

/* Checks of the model itself that the design broke, with their text. */
int kx_uc_model_errors(void);
const char *kx_uc_model_error_text(void);
void kx_uc_model_clear_errors(void);

#ifdef __cplusplus
}
#endif

#endif
