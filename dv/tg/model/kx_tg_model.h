/* ==========================================================================
 * kx_tg_model.h : Kalix-TG reference model, DPI-C API
 * ========================================================================== */

#ifndef KX_TG_MODEL_H
#define KX_TG_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Sizes of the block under test, as the parameters of kx_tg_top. Clears all
 * state as a reset would, and must be called before the first cycle. */
void kx_tg_model_config(int ftq_depth, int base_w, int idx_w, int hist_w,
                        int len1, int len2, int len3, int len4);

/* One clock cycle. The inputs are the port values sampled in the cycle; the
 * outputs are the values that the ports must show in that same cycle.
 * Multi-bit fields are packed as on the ports (slot or thread s at the bits
 * the interface specification gives). A request takes place when req_valid
 * is set and bit req_thread of the returned req_ready is set. */
void kx_tg_model_cycle(
    /* reset */
    int rst_n,
    /* prediction request */
    int req_valid, int req_thread, int req_ftq, int64_t req_pc,
    int req_slot_valid, int req_slot_off, int req_hist_count, int req_hist_dir,
    /* commit */
    int cmt_valid, int cmt_thread, int cmt_ftq, int64_t cmt_pc,
    int cmt_slot_valid, int cmt_slot_off, int cmt_taken,
    /* redirect lanes */
    int rdr_valid, int rdr_ftq,
    /* APB4 */
    int apb_psel, int apb_penable, int apb_pwrite, int apb_paddr, int apb_pwdata,
    /* expected outputs of this cycle */
    int *req_ready,
    int *rsp_valid, int *rsp_thread, int *rsp_ftq, int *rsp_dir,
    int *rsp_conf, int *rsp_provider, int *rsp_alt,
    int *apb_prdata, int *apb_pslverr);

/* Protocol errors that the model found in the last cycle, one bit each in
 * the order of the interface specification's table: hist_count, req_index,
 * req_live, rdr_point, cmt_record, cmt_fields, slot_off. */
int kx_tg_model_protocol(void);

/* History bit j (0 the most recent) of a thread as it stands after the last
 * cycle, and the fold that the last accepted request of the thread was
 * looked up with (kind 0 FI, 1 FT, 2 FU; table 1 to 4). */
int kx_tg_model_history(int thread, int j);
int kx_tg_model_fold(int thread, int kind, int table);

/* Entry state for debugging and for directed tests: field 0 valid, 1 tag,
 * 2 ctr, 3 useful, 4 gen. Base counters and use-alternate counters. */
int kx_tg_model_entry(int table, int slot, int index, int field);
int kx_tg_model_base(int index);
int kx_tg_model_use_alt(int thread);

/* Index and tag functions of the specification, for tests that aim at one
 * entry: table 0 gives the base index; kind 0 index, 1 tag. The folds are
 * those that a request of the thread would be looked up with now, after
 * inserting count bits (0 to 2) ending in dir. */
int kx_tg_model_hash(int thread, int64_t pc, int off, int table, int kind,
                     int count, int dir);

#ifdef __cplusplus
}
#endif

#endif
