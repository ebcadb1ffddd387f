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
#define LOR_TED_CTRL_OFFSET           0x00C0u
#define LOR_TED_ACQUIRE_OFFSET        0x00C4u
#define LOR_MSE_THRESH_ECHO_OFFSET    0x00C8u
#define LOR_MSE_THRESH_FFE_OFFSET     0x00CCu
#define LOR_MSE_THRESH_NEXT_OFFSET    0x00D0u
#define LOR_MSE_THRESH_DFE_OFFSET     0x00D4u
#define LOR_MSE_THRESH_DATA_OFFSET    0x00D8u
#define LOR_ALARM_CTRL_OFFSET         0x00DCu
#define LOR_ALARM_THRESH_OFFSET       0x00E0u
#define LOR_DIAG_CTRL_OFFSET          0x00E4u
#define LOR_RESTARTS_OFFSET           0x00E8u
#define LOR_TED_HOLD_OFFSET           0x00ECu
#define LOR_SNR_OFFSET(p)             (0x00F0u + 4u * (unsigned)(p))
#define LOR_DIAG_TAP_OFFSET           0x0100u
#define LOR_DIAG_AMPLITUDE_OFFSET     0x0104u
#define LOR_DIAG_DISTANCE_OFFSET      0x0108u
#define LOR_ALIGN_OFFSET              0x010Cu
#define LOR_ALIGN_CTRL_OFFSET         0x0110u
#define LOR_TED_GEAR_OFFSET           0x0114u
#define LOR_TED_FREQ_OFFSET           0x0118u
#define LOR_COEF_WINDOW_OFFSET        0x8000u
#define LOR_COEF_WINDOW_END           0xFFFCu

#define LOR_NUM_PAIRS                 4u
#define LOR_NUM_NEXT                  12u

/* Reset values */
#define LOR_ID_RESET                  0x4C4F4543u
#define LOR_CTRL_RESET                0x00000000u
#define LOR_STATUS_RESET              0x00000000u
#define LOR_IRQ_STATUS_RESET          0x00000000u
#define LOR_IRQ_ENABLE_RESET          0x00000000u
#define LOR_DURATION_AGC_RESET        8192u
#define LOR_DURATION_ECHO_RESET       60000u
#define LOR_DURATION_FFE_RESET        100000u
#define LOR_DURATION_NEXT_RESET       60000u
#define LOR_DURATION_DFE_RESET        100000u
#define LOR_DURATION_REFRESH_RESET    256u
#define LOR_GROUP_EC_HEAD_RESET       0x02000907u
#define LOR_GROUP_EC_TAIL_RESET       0x02000B09u
#define LOR_GROUP_NEXT_RESET          0x04000B09u
#define LOR_GROUP_FFE_RESET           0x03000C09u
#define LOR_GROUP_DFE_RESET           0x03000100u
#define LOR_LOOP_START_RESET          0x00030303u
#define LOR_LOOP_GAIN_RESET           0x0A03060Au
#define LOR_GAIN_INIT_RESET           128u
#define LOR_AGC_RESET                 0x01000200u
#define LOR_IMPULSE_RESET             0x00000010u
#define LOR_MSE_CTRL_RESET            10u
#define LOR_SKEW_RESET                0x00000000u
#define LOR_PAIR_MAP_RESET            0x000000E4u
#define LOR_MSE_RESET                 0x00000000u
#define LOR_COUNT_RESET               0x00000000u
#define LOR_PGA_RESET                 0x20202020u
#define LOR_PHASE_RESET               0x00000000u
#define LOR_GAIN_RESET                128u
#define LOR_TED_CTRL_RESET            0x00024008u
#define LOR_TED_ACQUIRE_RESET         0x00001000u
#define LOR_MSE_THRESH_ECHO_RESET     0x00000000u
#define LOR_MSE_THRESH_FFE_RESET      0x00000032u
#define LOR_MSE_THRESH_NEXT_RESET     0x00000008u
#define LOR_MSE_THRESH_DFE_RESET      0x00000008u
#define LOR_MSE_THRESH_DATA_RESET     0x00000400u
#define LOR_ALARM_CTRL_RESET          0x00000000u
#define LOR_ALARM_THRESH_RESET        0x00000000u
#define LOR_DIAG_CTRL_RESET           0x00000000u
#define LOR_RESTARTS_RESET            0x00000000u
#define LOR_TED_HOLD_RESET            0x2000000Fu
#define LOR_SNR_RESET                 0x0000FFFFu
#define LOR_DIAG_TAP_RESET            0x00000000u
#define LOR_DIAG_AMPLITUDE_RESET      0x00000000u
#define LOR_DIAG_DISTANCE_RESET       0x00000000u
#define LOR_ALIGN_RESET               0x00000000u
#define LOR_ALIGN_CTRL_RESET          0x1014A681u
#define LOR_TED_GEAR_RESET            0x20000602u
#define LOR_TED_FREQ_RESET            0x00002000u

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
#define LOR_STATUS_PHASE_ACQUIRED_SHIFT 7u
#define LOR_STATUS_PHASE_ACQUIRED_MASK 0x00000080u
#define LOR_STATUS_DIAG_BUSY_SHIFT    8u
#define LOR_STATUS_DIAG_BUSY_MASK     0x00000100u
#define LOR_STATUS_LINE_BLOCK_SHIFT   9u
#define LOR_STATUS_LINE_BLOCK_MASK    0x00000200u
#define LOR_STATUS_FREQ_LOCKED_SHIFT  10u
#define LOR_STATUS_FREQ_LOCKED_MASK   0x00000400u
#define LOR_STATUS_ALIGN_DONE_SHIFT   11u
#define LOR_STATUS_ALIGN_DONE_MASK    0x00000800u
#define LOR_STATUS_MSE_ALARM_SHIFT(p) (12u + (unsigned)(p))
#define LOR_STATUS_MSE_ALARM_MASK(p)  (0x1u << LOR_STATUS_MSE_ALARM_SHIFT(p))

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
#define LOR_IRQ_STATE_SHIFT           3u
#define LOR_IRQ_STATE_MASK            0x00000008u
#define LOR_IRQ_MSE_ALARM_SHIFT       4u
#define LOR_IRQ_MSE_ALARM_MASK        0x00000010u
#define LOR_IRQ_RETRAIN_SHIFT         5u
#define LOR_IRQ_RETRAIN_MASK          0x00000020u
#define LOR_IRQ_RESTART_SHIFT         6u
#define LOR_IRQ_RESTART_MASK          0x00000040u
#define LOR_IRQ_IMPULSE_SHIFT         7u
#define LOR_IRQ_IMPULSE_MASK          0x00000080u
#define LOR_IRQ_DIAG_DONE_SHIFT       8u
#define LOR_IRQ_DIAG_DONE_MASK        0x00000100u
#define LOR_IRQ_LINE_BLOCK_SHIFT      9u
#define LOR_IRQ_LINE_BLOCK_MASK       0x00000200u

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

/* PHASE. LINE_OFFSET is a signed 3-bit field. */
#define LOR_PHASE_CODE_SHIFT          0u
#define LOR_PHASE_CODE_MASK           0x000003FFu
#define LOR_PHASE_LINE_OFFSET_SHIFT   16u
#define LOR_PHASE_LINE_OFFSET_MASK    0x00070000u
#define LOR_PHASE_GEAR_SHIFT          24u
#define LOR_PHASE_GEAR_MASK           0x0F000000u

/* GAIN_p */
#define LOR_GAIN_VALUE_SHIFT          0u
#define LOR_GAIN_VALUE_MASK           0x0000FFFFu

/* TED_CTRL */
#define LOR_TED_CTRL_TARGET_SHIFT     0u
#define LOR_TED_CTRL_TARGET_MASK      0x000000FFu
#define LOR_TED_CTRL_SLEW_SHIFT       8u
#define LOR_TED_CTRL_SLEW_MASK        0x0000FF00u
#define LOR_TED_CTRL_DEADBAND_SHIFT   16u
#define LOR_TED_CTRL_DEADBAND_MASK    0x00070000u

/* TED_ACQUIRE */
#define LOR_TED_ACQUIRE_WINDOWS_SHIFT 0u
#define LOR_TED_ACQUIRE_WINDOWS_MASK  0x0000FFFFu

/* MSE_THRESH_* and ALARM_THRESH take the whole word */
#define LOR_THRESH_VALUE_SHIFT        0u
#define LOR_THRESH_VALUE_MASK         0xFFFFFFFFu

/* ALARM_CTRL */
#define LOR_ALARM_CTRL_HOLDOFF_SHIFT  0u
#define LOR_ALARM_CTRL_HOLDOFF_MASK   0x0000FFFFu
#define LOR_ALARM_CTRL_RETRAIN_STATE_SHIFT 16u
#define LOR_ALARM_CTRL_RETRAIN_STATE_MASK 0x000F0000u
#define LOR_ALARM_CTRL_ENABLE_SHIFT   31u
#define LOR_ALARM_CTRL_ENABLE_MASK    0x80000000u

/* DIAG_CTRL, START reads 0 */
#define LOR_DIAG_CTRL_START_SHIFT     0u
#define LOR_DIAG_CTRL_START_MASK      0x00000001u
#define LOR_DIAG_CTRL_PAIR_SHIFT      4u
#define LOR_DIAG_CTRL_PAIR_MASK       0x00000030u
#define LOR_DIAG_CTRL_FIRST_TAP_SHIFT 8u
#define LOR_DIAG_CTRL_FIRST_TAP_MASK  0x0000FF00u
#define LOR_DIAG_CTRL_TAP_LENGTH_SHIFT 16u
#define LOR_DIAG_CTRL_TAP_LENGTH_MASK 0xFFFF0000u

/* RESTARTS, both counts saturate */
#define LOR_RESTARTS_STARTUP_SHIFT    0u
#define LOR_RESTARTS_STARTUP_MASK     0x0000FFFFu
#define LOR_RESTARTS_RETRAIN_SHIFT    16u
#define LOR_RESTARTS_RETRAIN_MASK     0xFFFF0000u

/* TED_HOLD */
#define LOR_TED_HOLD_LEVEL_SHIFT      0u
#define LOR_TED_HOLD_LEVEL_MASK       0x0000001Fu
#define LOR_TED_HOLD_STEP_SHIFT       16u
#define LOR_TED_HOLD_STEP_MASK        0xFFFF0000u

/* SNR_p */
#define LOR_SNR_VALUE_SHIFT           0u
#define LOR_SNR_VALUE_MASK            0x0000FFFFu

/* Diagnostics results. DIAG_AMPLITUDE reads sign-extended to 32 bits. */
#define LOR_DIAG_TAP_VALUE_SHIFT      0u
#define LOR_DIAG_TAP_VALUE_MASK       0x000000FFu
#define LOR_DIAG_AMPLITUDE_VALUE_SHIFT 0u
#define LOR_DIAG_AMPLITUDE_VALUE_MASK 0x0003FFFFu
#define LOR_DIAG_DISTANCE_VALUE_SHIFT 0u
#define LOR_DIAG_DISTANCE_VALUE_MASK  0x00FFFFFFu

/* ALIGN, one signed 2-bit field per physical pair */
#define LOR_ALIGN_PAIR_SHIFT(p)       (2u * (unsigned)(p))
#define LOR_ALIGN_PAIR_MASK(p)        (0x3u << LOR_ALIGN_PAIR_SHIFT(p))

/* ALIGN_CTRL, levels in sixteenths of the FFE main tap */
#define LOR_ALIGN_CTRL_ENABLE_SHIFT   0u
#define LOR_ALIGN_CTRL_ENABLE_MASK    0x00000001u
#define LOR_ALIGN_CTRL_DWELL_SHIFT    4u
#define LOR_ALIGN_CTRL_DWELL_MASK     0x000000F0u
#define LOR_ALIGN_CTRL_MINUS_SHIFT    8u
#define LOR_ALIGN_CTRL_MINUS_MASK     0x00000F00u
#define LOR_ALIGN_CTRL_LEVEL_SHIFT    12u
#define LOR_ALIGN_CTRL_LEVEL_MASK     0x0000F000u
#define LOR_ALIGN_CTRL_PLUS_SHIFT     16u
#define LOR_ALIGN_CTRL_PLUS_MASK      0x001F0000u
#define LOR_ALIGN_CTRL_SETTLE_SHIFT   24u
#define LOR_ALIGN_CTRL_SETTLE_MASK    0xFF000000u

/* TED_GEAR, STEP 0 runs at TED_KP and TED_KI at once */
#define LOR_TED_GEAR_KP_ACQ_SHIFT     0u
#define LOR_TED_GEAR_KP_ACQ_MASK      0x0000001Fu
#define LOR_TED_GEAR_KI_ACQ_SHIFT     8u
#define LOR_TED_GEAR_KI_ACQ_MASK      0x00001F00u
#define LOR_TED_GEAR_STEP_SHIFT       16u
#define LOR_TED_GEAR_STEP_MASK        0xFFFF0000u

/* TED_FREQ, START 0 turns the slave-role acquisition off */
#define LOR_TED_FREQ_START_SHIFT      0u
#define LOR_TED_FREQ_START_MASK       0x0000FFFFu

/* Coefficient window, full size. Words are sign-extended tap registers. */
#define LOR_EC_TAPS                   224u
#define LOR_EC_HEAD_TAPS              32u
#define LOR_NEXT_TAPS                 48u
#define LOR_FFE_TAPS                  16u
#define LOR_DFE_TAPS                  24u
#define LOR_COEF_ECHO_OFFSET(p, j)    (0x8000u + 0x400u * (unsigned)(p) + 4u * (unsigned)(j))
#define LOR_COEF_NEXT_OFFSET(c, j)    (0x9000u + 0x100u * (unsigned)(c) + 4u * (unsigned)(j))
#define LOR_COEF_FFE_OFFSET(p, k)     (0xA000u + 0x40u * (unsigned)(p) + 4u * (unsigned)(k))
#define LOR_COEF_DFE_OFFSET(i, k)     (0xA100u + 0x80u * (unsigned)(i) + 4u * ((unsigned)(k) - 1u))

#endif /* LOR_REGS_H */
