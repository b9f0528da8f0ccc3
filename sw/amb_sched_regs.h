/* ============================================================================
 * amb_sched_regs.h : power scheduler register offsets and fields
 * ============================================================================ */

#ifndef AMB_SCHED_REGS_H
#define AMB_SCHED_REGS_H

/* Every _MASK is in register position, so a field reads as
 * (value & AMB_SCHED_X_MASK) >> AMB_SCHED_X_SHIFT. */

/* ============================================================================
 * Offsets
 * ============================================================================ */

#define AMB_SCHED_ID_OFFSET            0x000u
#define AMB_SCHED_BUILD_OFFSET         0x004u
#define AMB_SCHED_CAP_OFFSET           0x008u
#define AMB_SCHED_AGE_OFFSET           0x00Cu
#define AMB_SCHED_LIMIT_OFFSET         0x010u
#define AMB_SCHED_CHARGED_OFFSET       0x014u
#define AMB_SCHED_GRANTS_OFFSET        0x018u
#define AMB_SCHED_ERR_LOG_OFFSET       0x01Cu
#define AMB_SCHED_IRQ_STATUS_OFFSET    0x020u
#define AMB_SCHED_IRQ_ENABLE_OFFSET    0x024u
#define AMB_SCHED_HOLD_OFFSET          0x028u
#define AMB_SCHED_TILE_STATE0_OFFSET   0x100u
#define AMB_SCHED_TILE_WAIT0_OFFSET    0x104u

#define AMB_SCHED_TILES_MAX            32u

/* Tile t, unmapped at or above BUILD.TILES */
#define AMB_SCHED_TILE_STATE_OFFSET(t) (AMB_SCHED_TILE_STATE0_OFFSET + 8u * (t))
#define AMB_SCHED_TILE_WAIT_OFFSET(t)  (AMB_SCHED_TILE_WAIT0_OFFSET + 8u * (t))

/* ============================================================================
 * Reset values
 * ============================================================================ */

#define AMB_SCHED_ID_VALUE             0x414D5320u
#define AMB_SCHED_CAP_RESET            0x00001FFFu
#define AMB_SCHED_AGE_RESET            0x00000100u
#define AMB_SCHED_HOLD_RESET           0x00000020u

/* ============================================================================
 * Fields
 * ============================================================================ */

#define AMB_SCHED_ID_MINOR_SHIFT       0u
#define AMB_SCHED_ID_MINOR_MASK        0x0000000Fu
#define AMB_SCHED_ID_MAJOR_SHIFT       4u
#define AMB_SCHED_ID_MAJOR_MASK        0x000000F0u
#define AMB_SCHED_ID_DEVICE_SHIFT      8u
#define AMB_SCHED_ID_DEVICE_MASK       0xFFFFFF00u

#define AMB_SCHED_BUILD_TILES_SHIFT        0u
#define AMB_SCHED_BUILD_TILES_MASK         0x0000003Fu
#define AMB_SCHED_BUILD_COST_LIMIT_SHIFT   8u
#define AMB_SCHED_BUILD_COST_LIMIT_MASK    0x0000FF00u
#define AMB_SCHED_BUILD_SYNC_STAGES_SHIFT  16u
#define AMB_SCHED_BUILD_SYNC_STAGES_MASK   0x00030000u

/* CAP, LIMIT and CHARGED hold budget units in 13 bits */
#define AMB_SCHED_CAP_SHIFT            0u
#define AMB_SCHED_CAP_MASK             0x00001FFFu

#define AMB_SCHED_AGE_SHIFT            0u
#define AMB_SCHED_AGE_MASK             0x0000FFFFu

#define AMB_SCHED_LIMIT_LIMIT_SHIFT    0u
#define AMB_SCHED_LIMIT_LIMIT_MASK     0x00001FFFu
#define AMB_SCHED_LIMIT_BUDGET_SHIFT   16u
#define AMB_SCHED_LIMIT_BUDGET_MASK    0x1FFF0000u

#define AMB_SCHED_CHARGED_SUM_SHIFT    0u
#define AMB_SCHED_CHARGED_SUM_MASK     0x00001FFFu
#define AMB_SCHED_CHARGED_GRANTED_SHIFT 16u
#define AMB_SCHED_CHARGED_GRANTED_MASK  0x1FFF0000u

#define AMB_SCHED_ERR_LOG_COST_SHIFT     0u
#define AMB_SCHED_ERR_LOG_COST_MASK      0x000000FFu
#define AMB_SCHED_ERR_LOG_TILE_SHIFT     8u
#define AMB_SCHED_ERR_LOG_TILE_MASK      0x00001F00u
#define AMB_SCHED_ERR_LOG_OVERFLOW_MASK  0x40000000u
#define AMB_SCHED_ERR_LOG_VALID_MASK     0x80000000u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define AMB_SCHED_IRQ_OVER_LIMIT       0x00000001u
#define AMB_SCHED_IRQ_WITHDRAW         0x00000002u

#define AMB_SCHED_HOLD_SHIFT           0u
#define AMB_SCHED_HOLD_MASK            0x000000FFu

#define AMB_SCHED_TILE_REQUEST         0x00000001u
#define AMB_SCHED_TILE_ACTIVE          0x00000002u
#define AMB_SCHED_TILE_GRANT           0x00000004u
#define AMB_SCHED_TILE_CHARGED         0x00000008u
#define AMB_SCHED_TILE_WAITING         0x00000010u
#define AMB_SCHED_TILE_WITHDRAWN       0x00000020u
#define AMB_SCHED_TILE_OVER_LIMIT      0x00000040u
#define AMB_SCHED_TILE_TAKEN           0x00000080u
#define AMB_SCHED_TILE_COST_SHIFT      8u
#define AMB_SCHED_TILE_COST_MASK       0x0000FF00u

#define AMB_SCHED_TILE_WAIT_SHIFT      0u
#define AMB_SCHED_TILE_WAIT_MASK       0x0000FFFFu

#endif /* AMB_SCHED_REGS_H */
