#ifndef TIC_REGS_H
#define TIC_REGS_H

/* Define TIC_LANES as 8 for the small build. */
#ifndef TIC_LANES
#define TIC_LANES 32u
#endif

#define TIC_LANE_MASK_ALL (0xffffffffu >> (32u - (TIC_LANES)))

/* ID */
#define TIC_ID                   0x0000u
#define TIC_ID_MAGIC_SHIFT       16u
#define TIC_ID_MAGIC_MASK        0xffff0000u
#define TIC_ID_LANES_SHIFT       8u
#define TIC_ID_LANES_MASK        0x0000ff00u
#define TIC_ID_VERSION_SHIFT     0u
#define TIC_ID_VERSION_MASK      0x000000ffu
#define TIC_ID_MAGIC             0x5443u
#define TIC_ID_VERSION           1u
#define TIC_ID_RESET \
  ((TIC_ID_MAGIC << TIC_ID_MAGIC_SHIFT) | ((TIC_LANES) << TIC_ID_LANES_SHIFT) | TIC_ID_VERSION)

/* CTRL */
#define TIC_CTRL                 0x0004u
#define TIC_CTRL_FREEZE_SHIFT    0u
#define TIC_CTRL_FREEZE_MASK     0x00000001u
#define TIC_CTRL_CAL_RESET_SHIFT 1u
#define TIC_CTRL_CAL_RESET_MASK  0x00000002u
#define TIC_CTRL_RESET           0x00000000u

/* STATUS */
#define TIC_STATUS                      0x0008u
#define TIC_STATUS_MODE_SHIFT           0u
#define TIC_STATUS_MODE_MASK            0x00000001u
#define TIC_STATUS_SWITCH_PENDING_SHIFT 1u
#define TIC_STATUS_SWITCH_PENDING_MASK  0x00000002u
#define TIC_STATUS_APPLY_PENDING_SHIFT  2u
#define TIC_STATUS_APPLY_PENDING_MASK   0x00000004u
#define TIC_STATUS_FREEZE_ACK_SHIFT     3u
#define TIC_STATUS_FREEZE_ACK_MASK      0x00000008u
#define TIC_STATUS_TRIM_BUSY_SHIFT      4u
#define TIC_STATUS_TRIM_BUSY_MASK       0x00000010u
#define TIC_STATUS_BANK_SHIFT           5u
#define TIC_STATUS_BANK_MASK            0x00000060u
#define TIC_STATUS_FREE_BANKS_SHIFT     8u
#define TIC_STATUS_FREE_BANKS_MASK      0x00000700u

/* MODE */
#define TIC_MODE                 0x000cu
#define TIC_MODE_TARGET_SHIFT    0u
#define TIC_MODE_TARGET_MASK     0x00000001u
#define TIC_MODE_AT_SYNC_SHIFT   1u
#define TIC_MODE_AT_SYNC_MASK    0x00000002u
#define TIC_MODE_SINGLE          0u
#define TIC_MODE_DUAL            1u
#define TIC_MODE_RESET           0x00000000u

/* APPLY */
#define TIC_APPLY                0x0010u
#define TIC_APPLY_OFFSET_SHIFT   0u
#define TIC_APPLY_OFFSET_MASK    0x00000001u
#define TIC_APPLY_GAIN_SHIFT     1u
#define TIC_APPLY_GAIN_MASK      0x00000002u
#define TIC_APPLY_SKEW_SHIFT     2u
#define TIC_APPLY_SKEW_MASK      0x00000004u
#define TIC_APPLY_AT_SYNC_SHIFT  8u
#define TIC_APPLY_AT_SYNC_MASK   0x00000100u

/* TRIM_CTRL */
#define TIC_TRIM_CTRL              0x0014u
#define TIC_TRIM_CTRL_SETTLE_SHIFT 0u
#define TIC_TRIM_CTRL_SETTLE_MASK  0x00000007u
#define TIC_TRIM_CTRL_SETTLE_MIN   1u
#define TIC_TRIM_CTRL_SETTLE_MAX   5u
#define TIC_TRIM_CTRL_RESET        0x00000004u

/* TRIM_MOVE */
#define TIC_TRIM_MOVE              0x0018u
#define TIC_TRIM_MOVE_REQ_SHIFT    0u
#define TIC_TRIM_MOVE_REQ_MASK     0x00000001u

/* ERR */
#define TIC_ERR                       0x001cu
#define TIC_ERR_APPLY_REFUSED_SHIFT   0u
#define TIC_ERR_APPLY_REFUSED_MASK    0x00000001u
#define TIC_ERR_SWITCH_REFUSED_SHIFT  1u
#define TIC_ERR_SWITCH_REFUSED_MASK   0x00000002u
#define TIC_ERR_MOVE_REFUSED_SHIFT    2u
#define TIC_ERR_MOVE_REFUSED_MASK     0x00000004u
#define TIC_ERR_SYNC_HELD_SHIFT       3u
#define TIC_ERR_SYNC_HELD_MASK        0x00000008u
#define TIC_ERR_RESET                 0x00000000u

/* IRQ_STATUS and IRQ_ENABLE share the bit layout */
#define TIC_IRQ_STATUS             0x0020u
#define TIC_IRQ_ENABLE             0x0024u
#define TIC_IRQ_QUAL_LOSS0_SHIFT   0u
#define TIC_IRQ_QUAL_LOSS0_MASK    0x00000001u
#define TIC_IRQ_QUAL_LOSS1_SHIFT   1u
#define TIC_IRQ_QUAL_LOSS1_MASK    0x00000002u
#define TIC_IRQ_EST_RANGE_SHIFT    2u
#define TIC_IRQ_EST_RANGE_MASK     0x00000004u
#define TIC_IRQ_TRIM_RAIL_SHIFT    3u
#define TIC_IRQ_TRIM_RAIL_MASK     0x00000008u
#define TIC_IRQ_PATTERN_SHIFT      4u
#define TIC_IRQ_PATTERN_MASK       0x00000010u
#define TIC_IRQ_CAPTURE_DONE_SHIFT 5u
#define TIC_IRQ_CAPTURE_DONE_MASK  0x00000020u
#define TIC_IRQ_SWITCH_DONE_SHIFT  6u
#define TIC_IRQ_SWITCH_DONE_MASK   0x00000040u
#define TIC_IRQ_ACQ_DONE_SHIFT     7u
#define TIC_IRQ_ACQ_DONE_MASK      0x00000080u
#define TIC_IRQ_ALL_MASK           0x000000ffu
#define TIC_IRQ_STATUS_RESET       0x00000000u
#define TIC_IRQ_ENABLE_RESET       0x00000000u

/* PATTERN */
#define TIC_PATTERN                0x0028u
#define TIC_PATTERN_MODE_SHIFT     0u
#define TIC_PATTERN_MODE_MASK      0x00000003u
#define TIC_PATTERN_OFF            0u
#define TIC_PATTERN_RAMP           1u
#define TIC_PATTERN_PRBS           2u
#define TIC_PATTERN_RESET          0x00000000u

/* PATTERN_ERR, one bit per physical lane, and OVR_STATUS, one bit per channel */
#define TIC_PATTERN_ERR            0x002cu
#define TIC_PATTERN_ERR_MASK       TIC_LANE_MASK_ALL
#define TIC_OVR_STATUS             0x0030u
#define TIC_OVR_STATUS_MASK        TIC_LANE_MASK_ALL

/* ARRAYS */
#define TIC_LANE_STRIDE            4u
#define TIC_LANE_ADDR(base, lane)  ((base) + TIC_LANE_STRIDE * (unsigned)(lane))

#define TIC_PATTERN_COUNT_BASE     0x0100u
#define TIC_OVR_COUNT_BASE         0x0180u
#define TIC_LANE_MAP_SINGLE_BASE   0x0200u
#define TIC_LANE_MAP_DUAL_BASE     0x0280u
#define TIC_OFFSET_STAGE_BASE      0x0400u
#define TIC_GAIN_STAGE_BASE        0x0480u
#define TIC_SKEW_STAGE_BASE        0x0500u
#define TIC_ESQ_STAGE_BASE         0x0580u
#define TIC_OFFSET_BASE            0x0600u
#define TIC_GAIN_BASE              0x0680u
#define TIC_SKEW_BASE              0x0700u
#define TIC_ESQ_BASE               0x0780u
#define TIC_TRIM_STAGE_BASE        0x0800u
#define TIC_TRIM_CODE_BASE         0x0880u
#define TIC_TRIM_STEP_BASE         0x0900u

#define TIC_PATTERN_COUNT(lane)    TIC_LANE_ADDR(TIC_PATTERN_COUNT_BASE, lane)
#define TIC_OVR_COUNT(lane)        TIC_LANE_ADDR(TIC_OVR_COUNT_BASE, lane)
#define TIC_LANE_MAP_SINGLE(lane)  TIC_LANE_ADDR(TIC_LANE_MAP_SINGLE_BASE, lane)
#define TIC_LANE_MAP_DUAL(lane)    TIC_LANE_ADDR(TIC_LANE_MAP_DUAL_BASE, lane)
#define TIC_OFFSET_STAGE(lane)     TIC_LANE_ADDR(TIC_OFFSET_STAGE_BASE, lane)
#define TIC_GAIN_STAGE(lane)       TIC_LANE_ADDR(TIC_GAIN_STAGE_BASE, lane)
#define TIC_SKEW_STAGE(lane)       TIC_LANE_ADDR(TIC_SKEW_STAGE_BASE, lane)
#define TIC_ESQ_STAGE(lane)        TIC_LANE_ADDR(TIC_ESQ_STAGE_BASE, lane)
#define TIC_OFFSET(lane)           TIC_LANE_ADDR(TIC_OFFSET_BASE, lane)
#define TIC_GAIN(lane)             TIC_LANE_ADDR(TIC_GAIN_BASE, lane)
#define TIC_SKEW(lane)             TIC_LANE_ADDR(TIC_SKEW_BASE, lane)
#define TIC_ESQ(lane)              TIC_LANE_ADDR(TIC_ESQ_BASE, lane)
#define TIC_TRIM_STAGE(lane)       TIC_LANE_ADDR(TIC_TRIM_STAGE_BASE, lane)
#define TIC_TRIM_CODE(lane)        TIC_LANE_ADDR(TIC_TRIM_CODE_BASE, lane)
#define TIC_TRIM_STEP(lane)        TIC_LANE_ADDR(TIC_TRIM_STEP_BASE, lane)

/* Counts saturate at 65535 */
#define TIC_COUNT_MASK             0x0000ffffu
#define TIC_COUNT_RESET            0u

/* Lane maps reset to the identity, so LANE_MAP_x(l) reads l */
#define TIC_LANE_MAP_MASK          ((TIC_LANES) - 1u)

/* Coefficient fields; signed fields read back sign extended */
#define TIC_OFFSET_MASK            0x00000fffu
#define TIC_OFFSET_MIN             (-2048)
#define TIC_OFFSET_MAX             2047
#define TIC_GAIN_MASK              0x0000ffffu
#define TIC_GAIN_MIN               (-32768)
#define TIC_GAIN_MAX               32767
#define TIC_SKEW_MASK              0x0000ffffu
#define TIC_SKEW_MIN               (-31457)
#define TIC_SKEW_MAX               31457
#define TIC_ESQ_MASK               0x0000ffffu
#define TIC_COEF_RESET             0u

/* Trim codes and steps */
#define TIC_TRIM_CODE_MASK         0x0000007fu
#define TIC_TRIM_CODE_RESET        64u
#define TIC_TRIM_STEP_MASK         0x0000ffffu
#define TIC_TRIM_STEP_MIN          1888u
#define TIC_TRIM_STEP_RESET        2097u

#endif
