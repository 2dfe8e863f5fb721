/* ==========================================================================
 * kx_regs.h : Kalix-LP register offsets, fields and reset values
 * ========================================================================== */

#ifndef KX_REGS_H
#define KX_REGS_H

/* --------------------------------------------------------------------------
 * Offsets
 * -------------------------------------------------------------------------- */
#define KX_ID_OFFSET              0x000u
#define KX_CTRL_OFFSET            0x004u
#define KX_QUOTA_OFFSET           0x008u
#define KX_TOKEN_OFFSET           0x00Cu
#define KX_DOMAIN_OFFSET          0x010u
#define KX_STATUS_OFFSET          0x014u
#define KX_USEFUL_OFFSET          0x018u
#define KX_OCCUPANCY_OFFSET       0x01Cu
#define KX_OVR_CNT0_OFFSET        0x020u
#define KX_OVR_CNT1_OFFSET        0x024u
#define KX_OVR_OK0_OFFSET         0x028u
#define KX_OVR_OK1_OFFSET         0x02Cu
#define KX_DBG_INDEX_OFFSET       0x030u
#define KX_DBG_ENTRY_OFFSET       0x034u
#define KX_DBG_TRIP_OFFSET        0x038u
#define KX_DBG_COUNT_OFFSET       0x03Cu

/* Per-thread counters */
#define KX_OVR_CNT_OFFSET(t)      (KX_OVR_CNT0_OFFSET + 4u * (t))
#define KX_OVR_OK_OFFSET(t)       (KX_OVR_OK0_OFFSET + 4u * (t))

/* --------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define KX_ID_VALUE               0x4B580100u
#define KX_CTRL_RESET             0x0000003Fu
#define KX_QUOTA_RESET            0x00000422u
#define KX_TOKEN_RESET            0x00000804u
#define KX_DOMAIN_RESET           0x00000000u
#define KX_STATUS_RESET           0x00000000u
#define KX_USEFUL_RESET           0x00000000u
#define KX_OCCUPANCY_RESET        0x00000000u
#define KX_OVR_RESET              0x00000000u
#define KX_DBG_INDEX_RESET        0x00000000u
#define KX_DBG_ENTRY_RESET        0x00000000u
#define KX_DBG_TRIP_RESET         0x00000000u
#define KX_DBG_COUNT_RESET        0x00000000u

/* --------------------------------------------------------------------------
 * CTRL
 * -------------------------------------------------------------------------- */
#define KX_CTRL_EN_SHIFT          0u
#define KX_CTRL_EN_MASK           0x00000001u
#define KX_CTRL_OVR_EN_SHIFT      1u
#define KX_CTRL_OVR_EN_MASK       0x00000006u
#define KX_CTRL_TRAIN_EN_SHIFT    3u
#define KX_CTRL_TRAIN_EN_MASK     0x00000008u
#define KX_CTRL_ACTIVE_SHIFT      4u
#define KX_CTRL_ACTIVE_MASK       0x00000030u

/* --------------------------------------------------------------------------
 * QUOTA
 * -------------------------------------------------------------------------- */
#define KX_QUOTA_Q0_SHIFT         0u
#define KX_QUOTA_Q0_MASK          0x00000007u
#define KX_QUOTA_Q1_SHIFT         4u
#define KX_QUOTA_Q1_MASK          0x00000070u
#define KX_QUOTA_CONF_LIMIT_SHIFT 8u
#define KX_QUOTA_CONF_LIMIT_MASK  0x00000700u

/* --------------------------------------------------------------------------
 * TOKEN
 * -------------------------------------------------------------------------- */
#define KX_TOKEN_DEPTH_SHIFT      0u
#define KX_TOKEN_DEPTH_MASK       0x0000000Fu
#define KX_TOKEN_REFILL_SHIFT     8u
#define KX_TOKEN_REFILL_MASK      0x0000FF00u

/* --------------------------------------------------------------------------
 * DOMAIN
 * -------------------------------------------------------------------------- */
#define KX_DOMAIN_D0_SHIFT        0u
#define KX_DOMAIN_D0_MASK         0x0000000Fu
#define KX_DOMAIN_D1_SHIFT        4u
#define KX_DOMAIN_D1_MASK         0x000000F0u

/* --------------------------------------------------------------------------
 * STATUS
 * -------------------------------------------------------------------------- */
#define KX_STATUS_BUSY_SHIFT      0u
#define KX_STATUS_BUSY_MASK       0x00000001u
#define KX_STATUS_PENDING_SHIFT   1u
#define KX_STATUS_PENDING_MASK    0x00000006u
#define KX_STATUS_OCC0_SHIFT      8u
#define KX_STATUS_OCC0_MASK       0x00007F00u
#define KX_STATUS_OCC1_SHIFT      16u
#define KX_STATUS_OCC1_MASK       0x007F0000u
#define KX_STATUS_ORPHAN_SHIFT    24u
#define KX_STATUS_ORPHAN_MASK     0xFF000000u

/* --------------------------------------------------------------------------
 * USEFUL (two's complement per thread)
 * -------------------------------------------------------------------------- */
#define KX_USEFUL_U0_SHIFT        0u
#define KX_USEFUL_U0_MASK         0x000000FFu
#define KX_USEFUL_U1_SHIFT        8u
#define KX_USEFUL_U1_MASK         0x0000FF00u

/* --------------------------------------------------------------------------
 * OCCUPANCY
 * -------------------------------------------------------------------------- */
#define KX_OCCUPANCY_N0_SHIFT     0u
#define KX_OCCUPANCY_N0_MASK      0x000001FFu
#define KX_OCCUPANCY_N1_SHIFT     16u
#define KX_OCCUPANCY_N1_MASK      0x01FF0000u

/* --------------------------------------------------------------------------
 * OVR_CNT0/1, OVR_OK0/1
 * -------------------------------------------------------------------------- */
/* A write with any byte strobe set clears the counter, whatever the data. */
#define KX_OVR_COUNT_SHIFT        0u
#define KX_OVR_COUNT_MASK         0xFFFFFFFFu

/* --------------------------------------------------------------------------
 * DBG_INDEX, DBG_ENTRY, DBG_TRIP, DBG_COUNT
 * -------------------------------------------------------------------------- */
/* ENTRY is set * 4 + way. At a reduced size only log2(SETS) + 2 bits exist. */
#define KX_DBG_INDEX_ENTRY_SHIFT  0u
#define KX_DBG_INDEX_ENTRY_MASK   0x000000FFu

/* A DBG_ENTRY read takes the snapshot that DBG_TRIP and DBG_COUNT return. */
#define KX_DBG_ENTRY_VALID_SHIFT  0u
#define KX_DBG_ENTRY_VALID_MASK   0x00000001u
#define KX_DBG_ENTRY_THREAD_SHIFT 1u
#define KX_DBG_ENTRY_THREAD_MASK  0x00000002u
#define KX_DBG_ENTRY_DIR_SHIFT    2u
#define KX_DBG_ENTRY_DIR_MASK     0x00000004u
#define KX_DBG_ENTRY_DOMAIN_SHIFT 4u
#define KX_DBG_ENTRY_DOMAIN_MASK  0x000000F0u
#define KX_DBG_ENTRY_TAG_SHIFT    8u
#define KX_DBG_ENTRY_TAG_MASK     0x000FFF00u
#define KX_DBG_ENTRY_CONF_SHIFT   20u
#define KX_DBG_ENTRY_CONF_MASK    0x00700000u
#define KX_DBG_ENTRY_AGE_SHIFT    24u
#define KX_DBG_ENTRY_AGE_MASK     0x07000000u
#define KX_DBG_ENTRY_GEN_SHIFT    28u
#define KX_DBG_ENTRY_GEN_MASK     0x10000000u

#define KX_DBG_TRIP_TRIP_SHIFT    0u
#define KX_DBG_TRIP_TRIP_MASK     0x00003FFFu

#define KX_DBG_COUNT_SPEC_SHIFT   0u
#define KX_DBG_COUNT_SPEC_MASK    0x00003FFFu
#define KX_DBG_COUNT_COMMIT_SHIFT 16u
#define KX_DBG_COUNT_COMMIT_MASK  0x3FFF0000u

/* Field access */
#define KX_FIELD_GET(reg, field)  (((reg) & field##_MASK) >> field##_SHIFT)
#define KX_FIELD_SET(field, val)  ((((unsigned int)(val)) << field##_SHIFT) & field##_MASK)

#endif
