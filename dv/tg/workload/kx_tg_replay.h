/* ==========================================================================
 * kx_tg_replay.h : Front-end replay of a branch stream, DPI-C API
 * ========================================================================== */

#ifndef KX_TG_REPLAY_H
#define KX_TG_REPLAY_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Opens a block stream of the workload flow. limit caps the correct-path
 * blocks (0 for the whole stream); seed draws the wrong-path lengths and
 * commit delays. Returns 0 on success. */
int kx_tg_replay_open(const char *stream, int limit, int seed);

/* Every cycle, in this order: the outputs that the block shows in the
 * cycle, then the inputs to drive in the same cycle. */
void kx_tg_replay_observe(int req_ready, int rsp_valid, int rsp_thread, int rsp_ftq,
                          int rsp_dir, int rsp_conf, int rsp_provider, int rsp_alt);
void kx_tg_replay_drive(int *req_valid, int *req_thread, int *req_ftq, int64_t *req_pc,
                        int *req_slot_valid, int *req_slot_off, int *req_hist_count,
                        int *req_hist_dir, int *cmt_valid, int *cmt_thread, int *cmt_ftq,
                        int64_t *cmt_pc, int *cmt_slot_valid, int *cmt_slot_off,
                        int *cmt_taken, int *rdr_valid, int *rdr_ftq);

/* 1 once every block of the stream has committed. */
int kx_tg_replay_done(void);

/* Prints the FIGURE lines of the kernel and returns the number of failed
 * checks (history invariant, stream order, targets). */
int kx_tg_replay_report(const char *kernel);

#ifdef __cplusplus
}
#endif

#endif
