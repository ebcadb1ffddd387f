/* Lorient-EC register map */
#ifndef LOR_REGS_H
#define LOR_REGS_H

/* Byte offsets */
#define LOR_ID_OFFSET                 0x0000u
#define LOR_CTRL_OFFSET               0x0004u
#define LOR_STATUS_OFFSET             0x0008u
#define LOR_IRQ_STATUS_OFFSET         0x000Cu
#define LOR_IRQ_ENABLE_OFFSET         0x0010u
#define LOR_DURATION_AGC_OFFSET       0x0014u
#define LOR_DURATION_ECHO_OFFSET      0x0018u
#define LOR_DURATION_FFE_OFFSET       0x001Cu
#define LOR_DURATION_NEXT_OFFSET      0x0020u
#define LOR_DURATION_DFE_OFFSET       0x0024u
#define LOR_DURATION_REFRESH_OFFSET   0x0028u
#define LOR_GROUP_EC_HEAD_OFFSET      0x0030u
#define LOR_GROUP_EC_TAIL_OFFSET      0x0034u
#define LOR_GROUP_NEXT_OFFSET         0x0038u
#define LOR_GROUP_FFE_OFFSET          0x003Cu
#define LOR_GROUP_DFE_OFFSET          0x0040u
#define LOR_LOOP_START_OFFSET         0x0044u
#define LOR_LOOP_GAIN_OFFSET          0x0048u
#define LOR_GAIN_INIT_OFFSET          0x004Cu
#define LOR_AGC_OFFSET                0x0050u
#define LOR_IMPULSE_OFFSET            0x0054u
#define LOR_MSE_CTRL_OFFSET           0x0058u
#define LOR_SKEW_OFFSET               0x0060u
#define LOR_PAIR_MAP_OFFSET           0x0064u
#define LOR_MSE_OFFSET(p)             (0x0080u + 4u * (unsigned)(p))
#define LOR_COUNT_OFFSET(p)           (0x0090u + 4u * (unsigned)(p))
#define LOR_PGA_OFFSET                0x00A0u
#define LOR_PHASE_OFFSET              0x00A4u
#define LOR_GAIN_OFFSET(p)            (0x00A8u + 4u * (unsigned)(p))
#define LOR_COEF_WINDOW_OFFSET        0x8000u
#define LOR_COEF_WINDOW_END           0xFFFCu

#define LOR_NUM_PAIRS                 4u

/* Reset values */
#define LOR_ID_RESET                  0x4C4F4543u
#define LOR_CTRL_RESET                0x00000000u
#define LOR_STATUS_RESET              0x00000000u
#define LOR_IRQ_STATUS_RESET          0x00000000u
#define LOR_IRQ_ENABLE_RESET          0x00000000u
#define LOR_DURATION_AGC_RESET        8192u
#define LOR_DURATION_ECHO_RESET       120000u
#define LOR_DURATION_FFE_RESET        80000u
#define LOR_DURATION_NEXT_RESET       60000u
#define LOR_DURATION_DFE_RESET        60000u
#define LOR_DURATION_REFRESH_RESET    256u
#define LOR_GROUP_EC_HEAD_RESET       0x02000D0Au
#define LOR_GROUP_EC_TAIL_RESET       0x0200110Eu
#define LOR_GROUP_NEXT_RESET          0x04000F0Cu
#define LOR_GROUP_FFE_RESET           0x03000A07u
#define LOR_GROUP_DFE_RESET           0x05000200u
#define LOR_LOOP_START_RESET          0x00030303u
#define LOR_LOOP_GAIN_RESET           0x0E0C0610u
#define LOR_GAIN_INIT_RESET           128u
#define LOR_AGC_RESET                 0x01800300u
#define LOR_IMPULSE_RESET             0x00000010u
#define LOR_MSE_CTRL_RESET            10u
#define LOR_SKEW_RESET                0x00000000u
#define LOR_PAIR_MAP_RESET            0x000000E4u
#define LOR_MSE_RESET                 0x00000000u
#define LOR_COUNT_RESET               0x00000000u
#define LOR_PGA_RESET                 0x20202020u
#define LOR_PHASE_RESET               0x00000000u
#define LOR_GAIN_RESET                128u

/* CTRL */
#define LOR_CTRL_START_SHIFT          0u
#define LOR_CTRL_START_MASK           0x00000001u
#define LOR_CTRL_SOFT_RESET_SHIFT     1u
#define LOR_CTRL_SOFT_RESET_MASK      0x00000002u
#define LOR_CTRL_ROLE_MASTER_SHIFT    2u
#define LOR_CTRL_ROLE_MASTER_MASK     0x00000004u
#define LOR_CTRL_REF_PAIR_SHIFT       4u
#define LOR_CTRL_REF_PAIR_MASK        0x00000030u

/* STATUS */
#define LOR_STATUS_STATE_SHIFT        0u
#define LOR_STATUS_STATE_MASK         0x0000000Fu
#define LOR_STATUS_EXPORT_READY_SHIFT 4u
#define LOR_STATUS_EXPORT_READY_MASK  0x00000010u
#define LOR_STATUS_DP_READY_SHIFT     5u
#define LOR_STATUS_DP_READY_MASK      0x00000020u
#define LOR_STATUS_DATA_MODE_SHIFT    6u
#define LOR_STATUS_DATA_MODE_MASK     0x00000040u

/* Sequencer states in STATUS.STATE */
#define LOR_STATE_IDLE                0u
#define LOR_STATE_AGC                 1u
#define LOR_STATE_ECHO                2u
#define LOR_STATE_FFE                 3u
#define LOR_STATE_NEXT                4u
#define LOR_STATE_DFE                 5u
#define LOR_STATE_EXPORT              6u
#define LOR_STATE_DATA                7u
#define LOR_STATE_QUIET               8u
#define LOR_STATE_REFRESH             9u

/* IRQ_STATUS and IRQ_ENABLE */
#define LOR_IRQ_EXPORT_READY_SHIFT    0u
#define LOR_IRQ_EXPORT_READY_MASK     0x00000001u
#define LOR_IRQ_DATA_MODE_SHIFT       1u
#define LOR_IRQ_DATA_MODE_MASK        0x00000002u
#define LOR_IRQ_CLIP_SHIFT            2u
#define LOR_IRQ_CLIP_MASK             0x00000004u

/* DURATION_* */
#define LOR_DURATION_WINDOWS_SHIFT    0u
#define LOR_DURATION_WINDOWS_MASK     0x000FFFFFu

/* GROUP_* */
#define LOR_GROUP_MU_ACQ_SHIFT        0u
#define LOR_GROUP_MU_ACQ_MASK         0x0000001Fu
#define LOR_GROUP_MU_TRACK_SHIFT      8u
#define LOR_GROUP_MU_TRACK_MASK       0x00001F00u
#define LOR_GROUP_LEAK_SHIFT          16u
#define LOR_GROUP_LEAK_MASK           0x001F0000u
#define LOR_GROUP_START_SHIFT         24u
#define LOR_GROUP_START_MASK          0x0F000000u
#define LOR_GROUP_FREEZE_SHIFT        31u
#define LOR_GROUP_FREEZE_MASK         0x80000000u

/* LOOP_START */
#define LOR_LOOP_START_GAIN_SHIFT     0u
#define LOR_LOOP_START_GAIN_MASK      0x0000000Fu
#define LOR_LOOP_START_BLW_SHIFT      8u
#define LOR_LOOP_START_BLW_MASK       0x00000F00u
#define LOR_LOOP_START_TED_SHIFT      16u
#define LOR_LOOP_START_TED_MASK       0x000F0000u

/* LOOP_GAIN */
#define LOR_LOOP_GAIN_GAIN_SHIFT_SHIFT 0u
#define LOR_LOOP_GAIN_GAIN_SHIFT_MASK 0x0000001Fu
#define LOR_LOOP_GAIN_BLW_SHIFT_SHIFT 8u
#define LOR_LOOP_GAIN_BLW_SHIFT_MASK  0x00001F00u
#define LOR_LOOP_GAIN_TED_KP_SHIFT    16u
#define LOR_LOOP_GAIN_TED_KP_MASK     0x001F0000u
#define LOR_LOOP_GAIN_TED_KI_SHIFT    24u
#define LOR_LOOP_GAIN_TED_KI_MASK     0x1F000000u

/* GAIN_INIT */
#define LOR_GAIN_INIT_VALUE_SHIFT     0u
#define LOR_GAIN_INIT_VALUE_MASK      0x0000FFFFu

/* AGC */
#define LOR_AGC_HIGH_SHIFT            0u
#define LOR_AGC_HIGH_MASK             0x000007FFu
#define LOR_AGC_LOW_SHIFT             16u
#define LOR_AGC_LOW_MASK              0x07FF0000u

/* IMPULSE */
#define LOR_IMPULSE_CLIP_HOLD_SHIFT   0u
#define LOR_IMPULSE_CLIP_HOLD_MASK    0x000000FFu
#define LOR_IMPULSE_THRESHOLD_SHIFT   16u
#define LOR_IMPULSE_THRESHOLD_MASK    0x3FFF0000u

/* MSE_CTRL */
#define LOR_MSE_CTRL_SHIFT_SHIFT      0u
#define LOR_MSE_CTRL_SHIFT_MASK       0x0000000Fu

/* SKEW, one field per physical pair */
#define LOR_SKEW_DEPTH_SHIFT(p)       (4u * (unsigned)(p))
#define LOR_SKEW_DEPTH_MASK(p)        (0xFu << LOR_SKEW_DEPTH_SHIFT(p))
#define LOR_SKEW_DEPTH_MAX            12u

/* PAIR_MAP, one lane field and one polarity bit per logical lane */
#define LOR_PAIR_MAP_LANE_SHIFT(i)    (2u * (unsigned)(i))
#define LOR_PAIR_MAP_LANE_MASK(i)     (0x3u << LOR_PAIR_MAP_LANE_SHIFT(i))
#define LOR_PAIR_MAP_POL_SHIFT(i)     (8u + (unsigned)(i))
#define LOR_PAIR_MAP_POL_MASK(i)      (0x1u << LOR_PAIR_MAP_POL_SHIFT(i))

/* COUNT_p */
#define LOR_COUNT_CLIP_SHIFT          0u
#define LOR_COUNT_CLIP_MASK           0x0000FFFFu
#define LOR_COUNT_IMPULSE_SHIFT       16u
#define LOR_COUNT_IMPULSE_MASK        0xFFFF0000u

/* PGA, one code per pair */
#define LOR_PGA_CODE_SHIFT(p)         (8u * (unsigned)(p))
#define LOR_PGA_CODE_MASK(p)          (0x3Fu << LOR_PGA_CODE_SHIFT(p))

/* PHASE */
#define LOR_PHASE_CODE_SHIFT          0u
#define LOR_PHASE_CODE_MASK           0x000003FFu

/* GAIN_p */
#define LOR_GAIN_VALUE_SHIFT          0u
#define LOR_GAIN_VALUE_MASK           0x0000FFFFu

#endif /* LOR_REGS_H */
