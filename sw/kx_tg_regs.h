/* ==========================================================================
 * kx_tg_regs.h : Kalix-TG register offsets, fields and reset values
 * ========================================================================== */

#ifndef KX_TG_REGS_H
#define KX_TG_REGS_H

/* --------------------------------------------------------------------------
 * Offsets
 * -------------------------------------------------------------------------- */
#define KX_TG_ID_OFFSET             0x000u
#define KX_TG_CTRL_OFFSET           0x004u
#define KX_TG_STATUS_OFFSET         0x008u
#define KX_TG_USE_ALT_OFFSET        0x00Cu

/* Slots predicted with provider k (0 base, 1 to 4 for T1 to T4), both threads */
#define KX_TG_PROV_OFFSET(k)        (0x010u + 4u * (k))
#define KX_TG_PROVIDERS             5u

/* Per-thread counters */
#define KX_TG_THREAD_OFFSET(t)      (0x040u + 0x040u * (t))
#define KX_TG_PRED_OFFSET(t)        (KX_TG_THREAD_OFFSET(t) + 0x00u)
#define KX_TG_ALT_OFFSET(t)         (KX_TG_THREAD_OFFSET(t) + 0x04u)
#define KX_TG_TRAIN_OFFSET(t)       (KX_TG_THREAD_OFFSET(t) + 0x08u)
#define KX_TG_MISP_OFFSET(t)        (KX_TG_THREAD_OFFSET(t) + 0x0Cu)
#define KX_TG_ALLOC_OFFSET(t)       (KX_TG_THREAD_OFFSET(t) + 0x10u)
#define KX_TG_FAIL_OFFSET(t)        (KX_TG_THREAD_OFFSET(t) + 0x14u)
#define KX_TG_RDR_OFFSET(t)         (KX_TG_THREAD_OFFSET(t) + 0x18u)
#define KX_TG_THREADS               2u

/* --------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define KX_TG_ID_VALUE              0x4B540100u
#define KX_TG_CTRL_RESET            0x00000001u
#define KX_TG_STATUS_RESET          0x00000000u
#define KX_TG_USE_ALT_RESET         0x00000088u
#define KX_TG_COUNT_RESET           0x00000000u

/* --------------------------------------------------------------------------
 * CTRL
 * -------------------------------------------------------------------------- */
/* CLR reads 0. Writing 1 clears every counter. */
#define KX_TG_CTRL_EN_SHIFT         0u
#define KX_TG_CTRL_EN_MASK          0x00000001u
#define KX_TG_CTRL_CLR_SHIFT        1u
#define KX_TG_CTRL_CLR_MASK         0x00000002u

/* --------------------------------------------------------------------------
 * STATUS
 * -------------------------------------------------------------------------- */
#define KX_TG_STATUS_REPAIR0_SHIFT  0u
#define KX_TG_STATUS_REPAIR0_MASK   0x00000001u
#define KX_TG_STATUS_REPAIR1_SHIFT  1u
#define KX_TG_STATUS_REPAIR1_MASK   0x00000002u
#define KX_TG_STATUS_REPAIR_SHIFT   0u
#define KX_TG_STATUS_REPAIR_MASK    0x00000003u
#define KX_TG_STATUS_STALL_SHIFT    2u
#define KX_TG_STATUS_STALL_MASK     0x00000004u

/* --------------------------------------------------------------------------
 * USE_ALT
 * -------------------------------------------------------------------------- */
#define KX_TG_USE_ALT0_SHIFT        0u
#define KX_TG_USE_ALT0_MASK         0x0000000Fu
#define KX_TG_USE_ALT1_SHIFT        4u
#define KX_TG_USE_ALT1_MASK         0x000000F0u

/* --------------------------------------------------------------------------
 * Counters
 * -------------------------------------------------------------------------- */
/* Every counter has 32 bits and wraps. CTRL.CLR resets all of them. */
#define KX_TG_COUNT_SHIFT           0u
#define KX_TG_COUNT_MASK            0xFFFFFFFFu

/* Field access */
#define KX_TG_FIELD_GET(reg, field) (((reg) & field##_MASK) >> field##_SHIFT)
#define KX_TG_FIELD_SET(field, val) ((((unsigned int)(val)) << field##_SHIFT) & field##_MASK)

#endif
