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
#define TIC_ID_MAJOR_SHIFT       4u
#define TIC_ID_MAJOR_MASK        0x000000f0u
#define TIC_ID_MINOR_SHIFT       0u
#define TIC_ID_MINOR_MASK        0x0000000fu
#define TIC_ID_MAGIC             0x5443u
#define TIC_ID_MAJOR             1u
#define TIC_ID_MINOR             0u
#define TIC_ID_RESET                                                                          \
  ((TIC_ID_MAGIC << TIC_ID_MAGIC_SHIFT) | ((TIC_LANES) << TIC_ID_LANES_SHIFT) |              \
   (TIC_ID_MAJOR << TIC_ID_MAJOR_SHIFT) | (TIC_ID_MINOR << TIC_ID_MINOR_SHIFT))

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
#define TIC_ERR_CAPTURE_REFUSED_SHIFT 4u
#define TIC_ERR_CAPTURE_REFUSED_MASK  0x00000010u
#define TIC_ERR_AUTO_DROPPED_SHIFT    5u
#define TIC_ERR_AUTO_DROPPED_MASK     0x00000020u
#define TIC_ERR_ALL_MASK              0x0000003fu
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

/* CAPTURE_CTRL; ARM reads 1 while a capture is armed or storing, DONE is read-only */
#define TIC_CAPTURE_CTRL               0x0040u
#define TIC_CAPTURE_CTRL_ARM_SHIFT     0u
#define TIC_CAPTURE_CTRL_ARM_MASK      0x00000001u
#define TIC_CAPTURE_CTRL_AT_SYNC_SHIFT 1u
#define TIC_CAPTURE_CTRL_AT_SYNC_MASK  0x00000002u
#define TIC_CAPTURE_CTRL_SOURCE_SHIFT  2u
#define TIC_CAPTURE_CTRL_SOURCE_MASK   0x00000004u
#define TIC_CAPTURE_CTRL_DONE_SHIFT    8u
#define TIC_CAPTURE_CTRL_DONE_MASK     0x00000100u
#define TIC_CAPTURE_SOURCE_OUTPUT      0u
#define TIC_CAPTURE_SOURCE_INPUT       1u
#define TIC_CAPTURE_CTRL_RESET         0x00000000u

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

/* CALIBRATION PLANE */

/* EST_CTRL */
#define TIC_EST_CTRL                    0x1000u
#define TIC_EST_CTRL_RECURSIVE_SHIFT    0u
#define TIC_EST_CTRL_RECURSIVE_MASK     0x00000001u
#define TIC_EST_CTRL_BETA_K_SHIFT       1u
#define TIC_EST_CTRL_BETA_K_MASK        0x0000003eu
#define TIC_EST_CTRL_BETA_K_MIN         4u
#define TIC_EST_CTRL_BETA_K_MAX         20u
#define TIC_EST_CTRL_BLOCK_LOG2_SHIFT   8u
#define TIC_EST_CTRL_BLOCK_LOG2_MASK    0x00001f00u
#define TIC_EST_CTRL_BLOCK_LOG2_MIN     4u
#define TIC_EST_CTRL_BLOCK_LOG2_MAX     16u
#define TIC_EST_CTRL_EST_REF_SHIFT      16u
#define TIC_EST_CTRL_EST_REF_MASK       0x001f0000u
#define TIC_EST_CTRL_ENABLE_SHIFT       24u
#define TIC_EST_CTRL_ENABLE_MASK        0x01000000u
#define TIC_EST_CTRL_RESET              0x00000d18u

/* EST_WINDOW */
#define TIC_EST_WINDOW                  0x1004u
#define TIC_EST_WINDOW_MASK             0x0000001fu
#define TIC_EST_WINDOW_MIN              8u
#define TIC_EST_WINDOW_MAX              16u
#define TIC_EST_WINDOW_RESET            8u

/* EST_SIGMA2, output LSB squared */
#define TIC_EST_SIGMA2                  0x1008u
#define TIC_EST_SIGMA2_RESET            0u

/* Qualification bounds */
#define TIC_QUAL_BW_LO                  0x100cu
#define TIC_QUAL_BW_LO_RESET            131u
#define TIC_QUAL_BW_HI                  0x1010u
#define TIC_QUAL_BW_HI_RESET            32768u
#define TIC_QUAL_LAG                    0x1014u
#define TIC_QUAL_LAG_RESET              6144u
#define TIC_QUAL_POWER                  0x1018u
#define TIC_QUAL_POWER_RESET            1024u
#define TIC_QUAL_CLIP                   0x101cu
#define TIC_QUAL_CLIP_RESET             16u
#define TIC_QUAL_VAR                    0x1020u
#define TIC_QUAL_VAR_RESET              32768u
#define TIC_QUAL_SPREAD                 0x1024u
#define TIC_QUAL_SPREAD_RESET           16384u
#define TIC_QUAL_HALF_MASK              0x0000ffffu

/* QUAL_STATUS, one byte per group */
#define TIC_QUAL_STATUS                      0x1028u
#define TIC_QUAL_STATUS_GROUP_SHIFT(group)   (8u * (unsigned)(group))
#define TIC_QUAL_STATUS_REASONS_MASK         0x0000007fu
#define TIC_QUAL_STATUS_QUALIFIED_MASK       0x00000080u
#define TIC_QUAL_FAIL_BW_LOW                 0x01u
#define TIC_QUAL_FAIL_BW_HIGH                0x02u
#define TIC_QUAL_FAIL_LAG                    0x04u
#define TIC_QUAL_FAIL_POWER                  0x08u
#define TIC_QUAL_FAIL_CLIP                   0x10u
#define TIC_QUAL_FAIL_VAR                    0x20u
#define TIC_QUAL_FAIL_SPREAD                 0x40u

/* QUAL_COUNT, one half word per group */
#define TIC_QUAL_COUNT                       0x102cu
#define TIC_QUAL_COUNT_GROUP_SHIFT(group)    (16u * (unsigned)(group))
#define TIC_QUAL_COUNT_MASK                  0x0000ffffu

/* TRACK_GAIN */
#define TIC_TRACK_GAIN                   0x1030u
#define TIC_TRACK_GAIN_INIT_SHIFT        0u
#define TIC_TRACK_GAIN_INIT_MASK         0x0000001fu
#define TIC_TRACK_GAIN_FLOOR_SHIFT       8u
#define TIC_TRACK_GAIN_FLOOR_MASK        0x00001f00u
#define TIC_TRACK_GAIN_RESET             0x00000c01u

/* OG_GAIN */
#define TIC_OG_GAIN                      0x1034u
#define TIC_OG_GAIN_OFFSET_SHIFT_SHIFT   0u
#define TIC_OG_GAIN_OFFSET_SHIFT_MASK    0x0000000fu
#define TIC_OG_GAIN_GAIN_SHIFT_SHIFT     8u
#define TIC_OG_GAIN_GAIN_SHIFT_MASK      0x00000f00u
#define TIC_OG_GAIN_RAMP_SHIFT           16u
#define TIC_OG_GAIN_RAMP_MASK            0x000f0000u
#define TIC_OG_GAIN_SHIFT_MIN            1u
#define TIC_OG_GAIN_RESET                0x00090101u

/* Acquisition, trim threshold and step learning */
#define TIC_ACQ_PASSES                   0x1038u
#define TIC_ACQ_PASSES_MASK              0x0000000fu
#define TIC_ACQ_PASSES_MIN               1u
#define TIC_ACQ_PASSES_RESET             3u
#define TIC_ACQ_SETTLED                  0x103cu
#define TIC_ACQ_SETTLED_MASK             0x000000ffu
#define TIC_ACQ_SETTLED_RESET            16u
#define TIC_TRIM_THRESHOLD               0x1040u
#define TIC_TRIM_THRESHOLD_MASK          0x0000ffffu
#define TIC_TRIM_THRESHOLD_MIN           1048u
#define TIC_TRIM_THRESHOLD_MAX           31457u
#define TIC_TRIM_THRESHOLD_RESET         3146u
#define TIC_LEARN_PERIOD                 0x1044u
#define TIC_LEARN_PERIOD_MASK            0x000000ffu
#define TIC_LEARN_PERIOD_MIN             1u
#define TIC_LEARN_PERIOD_RESET           16u
#define TIC_LEARN_SHIFT                  0x1048u
#define TIC_LEARN_SHIFT_MASK             0x0000000fu
#define TIC_LEARN_SHIFT_RESET            2u

/* EST_STATUS, running mode except the clamps */
#define TIC_EST_STATUS                        0x104cu
#define TIC_EST_STATUS_STATE_SHIFT(group)     (2u * (unsigned)(group))
#define TIC_EST_STATUS_STATE_MASK             0x00000003u
#define TIC_EST_STATUS_PASSES_SHIFT(group)    (4u + 4u * (unsigned)(group))
#define TIC_EST_STATUS_PASSES_MASK            0x0000000fu
#define TIC_EST_STATUS_VALID_SHIFT            12u
#define TIC_EST_STATUS_VALID_MASK             0x00003000u
#define TIC_EST_STATUS_CLAMPS_SHIFT           16u
#define TIC_EST_STATUS_CLAMPS_MASK            0xffff0000u
#define TIC_CAL_SETTLE                        0u
#define TIC_CAL_ACQUIRE                       1u
#define TIC_CAL_TRACK                         2u

/* OG_COUNT, offset and gain loop runs per group, running mode */
#define TIC_OG_COUNT                          0x1050u
#define TIC_OG_COUNT_GROUP_SHIFT(group)       (16u * (unsigned)(group))
#define TIC_OG_COUNT_MASK                     0x0000ffffu

/* SNAPSHOT; the read-only valid bits are ignored on write */
#define TIC_SNAPSHOT                     0x1100u
#define TIC_SNAPSHOT_TAKE_MASK           0x00000001u
#define TIC_SNAPSHOT_VALID_SHIFT         1u
#define TIC_SNAPSHOT_VALID_MASK          0x00000006u

/* ACQ_EST[l], 2^-20 Ts, sign extended */
#define TIC_ACQ_EST_BASE                 0x1200u
#define TIC_ACQ_EST(lane)                TIC_LANE_ADDR(TIC_ACQ_EST_BASE, lane)

/* Tracker weights w(1,0), w(1,1), w(2,0), w(2,1), w(3,0), w(3,1) and filter f0, f1, f2, signed
   with 12 fraction bits */
#define TIC_TRACK_WEIGHTS                6u
#define TIC_TRACK_FILTER_TAPS            3u
#define TIC_TRACK_WEIGHT_SINGLE_BASE     0x1300u
#define TIC_TRACK_WEIGHT_DUAL_BASE       0x1320u
#define TIC_TRACK_FILTER_SINGLE_BASE     0x1340u
#define TIC_TRACK_FILTER_DUAL_BASE       0x1350u
#define TIC_TRACK_WEIGHT_SINGLE(i)       TIC_LANE_ADDR(TIC_TRACK_WEIGHT_SINGLE_BASE, i)
#define TIC_TRACK_WEIGHT_DUAL(i)         TIC_LANE_ADDR(TIC_TRACK_WEIGHT_DUAL_BASE, i)
#define TIC_TRACK_FILTER_SINGLE(i)       TIC_LANE_ADDR(TIC_TRACK_FILTER_SINGLE_BASE, i)
#define TIC_TRACK_FILTER_DUAL(i)         TIC_LANE_ADDR(TIC_TRACK_FILTER_DUAL_BASE, i)
#define TIC_TRACK_COEF_MIN               (-32768)
#define TIC_TRACK_COEF_MAX               32767
#define TIC_TRACK_COEF_ONE               4096

/* SNAP[q][l][w]: 16-bit chunk w of value q of lane l; word 2 of the mean is sign extended */
#define TIC_SNAP_BASE                    0x2000u
#define TIC_SNAP_C1                      0u
#define TIC_SNAP_C2                      1u
#define TIC_SNAP_C3                      2u
#define TIC_SNAP_POWER                   3u
#define TIC_SNAP_MEAN                    4u
#define TIC_SNAP_VARIANCE                5u
#define TIC_SNAP_WORDS                   3u
#define TIC_SNAP_CHUNK_MASK              0x0000ffffu
#define TIC_SNAP(value, lane, word) \
  (TIC_SNAP_BASE + 0x200u * (unsigned)(value) + 16u * (unsigned)(lane) + 4u * (unsigned)(word))

/* CAPTURE[f][w]: words 0 to TIC_LANES/2 - 1 hold lanes 2w and 2w + 1, then TUSER */
#define TIC_CAPTURE_BASE                 0x4000u
#define TIC_CAPTURE_FRAMES               256u
#define TIC_CAPTURE_DATA_WORDS           ((TIC_LANES) / 2u)
#define TIC_CAPTURE_TUSER_WORD           16u
#define TIC_CAPTURE_TUSER_WORDS          (((TIC_LANES) + 2u + 31u) / 32u)
#define TIC_CAPTURE(frame, word) \
  (TIC_CAPTURE_BASE + 128u * (unsigned)(frame) + 4u * (unsigned)(word))
#define TIC_CAPTURE_LANE_WORD(lane)      ((unsigned)(lane) / 2u)
#define TIC_CAPTURE_LANE_SHIFT(lane)     (16u * ((unsigned)(lane) % 2u))

/* Trim codes and steps */
#define TIC_TRIM_CODE_MASK         0x0000007fu
#define TIC_TRIM_CODE_RESET        64u
#define TIC_TRIM_STEP_MASK         0x0000ffffu
#define TIC_TRIM_STEP_MIN          1888u   /* lowest value a write accepts */
#define TIC_TRIM_STEP_LEARNED_MIN  1510u   /* lowest value step learning leaves */
#define TIC_TRIM_STEP_RESET        2097u

#endif
