/* ==========================================================================
 * kx_uc_regs.h : Kalix-UC register offsets, fields and reset values
 * ========================================================================== */

#ifndef KX_UC_REGS_H
#define KX_UC_REGS_H

/* --------------------------------------------------------------------------
 * Offsets
 * -------------------------------------------------------------------------- */
#define KX_UC_ID_OFFSET             0x000u
#define KX_UC_CTRL_OFFSET           0x004u
#define KX_UC_FILL_WAIT_OFFSET      0x008u
#define KX_UC_STATUS_OFFSET         0x00Cu
#define KX_UC_INV_COUNT_OFFSET      0x010u
#define KX_UC_INV_LINES_OFFSET      0x014u

/* Per-thread counters */
#define KX_UC_THREAD_OFFSET(t)      (0x040u + 0x040u * (t))
#define KX_UC_REQ_OFFSET(t)         (KX_UC_THREAD_OFFSET(t) + 0x00u)
#define KX_UC_HIT_OFFSET(t)         (KX_UC_THREAD_OFFSET(t) + 0x04u)
#define KX_UC_UOPS_OFFSET(t)        (KX_UC_THREAD_OFFSET(t) + 0x08u)
#define KX_UC_INSTALL_OFFSET(t)     (KX_UC_THREAD_OFFSET(t) + 0x0Cu)
#define KX_UC_DROP_OFFSET(t, k)     (KX_UC_THREAD_OFFSET(t) + 0x10u + 4u * (k))

/* --------------------------------------------------------------------------
 * Drop causes
 * -------------------------------------------------------------------------- */
#define KX_UC_DROP_OFF              0u
#define KX_UC_DROP_ORPHAN           1u
#define KX_UC_DROP_MALFORM          2u
#define KX_UC_DROP_LENGTH           3u
#define KX_UC_DROP_SPACE            4u
#define KX_UC_DROP_RESTART          5u
#define KX_UC_DROP_CROSS            6u
#define KX_UC_DROP_STALE            7u
#define KX_UC_DROP_CAUSES           8u

/* --------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define KX_UC_ID_VALUE              0x4B550100u
#define KX_UC_CTRL_RESET            0x00000007u
#define KX_UC_FILL_WAIT_RESET       0x00000004u
#define KX_UC_STATUS_RESET          0x00000000u
#define KX_UC_COUNT_RESET           0x00000000u

/* --------------------------------------------------------------------------
 * CTRL
 * -------------------------------------------------------------------------- */
#define KX_UC_CTRL_EN_SHIFT         0u
#define KX_UC_CTRL_EN_MASK          0x00000001u
#define KX_UC_CTRL_ACTIVE_SHIFT     1u
#define KX_UC_CTRL_ACTIVE_MASK      0x00000006u
#define KX_UC_CTRL_CLEAR_SHIFT      8u
#define KX_UC_CTRL_CLEAR_MASK       0x00000100u

/* --------------------------------------------------------------------------
 * FILL_WAIT
 * -------------------------------------------------------------------------- */
#define KX_UC_FILL_WAIT_WAIT_SHIFT  0u
#define KX_UC_FILL_WAIT_WAIT_MASK   0x0000000Fu

/* --------------------------------------------------------------------------
 * STATUS
 * -------------------------------------------------------------------------- */
#define KX_UC_STATUS_BUSY_SHIFT     0u
#define KX_UC_STATUS_BUSY_MASK      0x00000001u
#define KX_UC_STATUS_OPEN0_SHIFT    1u
#define KX_UC_STATUS_OPEN0_MASK     0x00000002u
#define KX_UC_STATUS_OPEN1_SHIFT    2u
#define KX_UC_STATUS_OPEN1_MASK     0x00000004u
#define KX_UC_STATUS_EPOCH0_SHIFT   8u
#define KX_UC_STATUS_EPOCH0_MASK    0x0000FF00u
#define KX_UC_STATUS_EPOCH1_SHIFT   16u
#define KX_UC_STATUS_EPOCH1_MASK    0x00FF0000u

/* --------------------------------------------------------------------------
 * Counters
 * -------------------------------------------------------------------------- */
/* Every counter has 32 bits and wraps. CTRL.CLEAR resets all of them. */
#define KX_UC_COUNT_SHIFT           0u
#define KX_UC_COUNT_MASK            0xFFFFFFFFu

/* Field access */
#define KX_UC_FIELD_GET(reg, field) (((reg) & field##_MASK) >> field##_SHIFT)
#define KX_UC_FIELD_SET(field, val) ((((unsigned int)(val)) << field##_SHIFT) & field##_MASK)

#endif
