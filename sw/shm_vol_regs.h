#ifndef SHM_VOL_REGS_H
#define SHM_VOL_REGS_H

/* register offsets */
#define SHM_VOL_REG_ID                      0x000u
#define SHM_VOL_REG_STATUS                  0x004u
#define SHM_VOL_REG_STICKY                  0x008u
#define SHM_VOL_REG_CTRL                    0x00Cu
#define SHM_VOL_REG_MODE                    0x010u
#define SHM_VOL_REG_WINDOW_MS               0x014u
#define SHM_VOL_REG_THRESHOLD               0x018u
#define SHM_VOL_REG_HOLD_MS                 0x01Cu
#define SHM_VOL_REG_SCAN_INTERVAL           0x020u
#define SHM_VOL_REG_DETECT_PROFILE          0x024u
#define SHM_VOL_REG_PROFILE_RATE(p)         (0x040u + 0x10u * (p))
#define SHM_VOL_REG_PROFILE_TOLERANCE(p)    (0x044u + 0x10u * (p))
#define SHM_VOL_REG_PROFILE_ACTION(p)       (0x048u + 0x10u * (p))
#define SHM_VOL_REG_ACTIVE_MODE             0x0C0u
#define SHM_VOL_REG_ACTIVE_WINDOW_MS        0x0C4u
#define SHM_VOL_REG_ACTIVE_THRESHOLD        0x0C8u
#define SHM_VOL_REG_ACTIVE_HOLD_MS          0x0CCu
#define SHM_VOL_REG_ACTIVE_SCAN_INTERVAL    0x0D0u
#define SHM_VOL_REG_ACTIVE_DETECT_PROFILE   0x0D4u
#define SHM_VOL_REG_WSALT_LO                0x0E0u
#define SHM_VOL_REG_WSALT_HI                0x0E4u
#define SHM_VOL_REG_PSALT_LO                0x0E8u
#define SHM_VOL_REG_PSALT_HI                0x0ECu
#define SHM_VOL_REG_PSALT_GEN               0x0F0u
#define SHM_VOL_REG_OP_KEY0                 0x100u
#define SHM_VOL_REG_OP_KEY1                 0x104u
#define SHM_VOL_REG_OP_KEY2                 0x108u
#define SHM_VOL_REG_OP_ARG                  0x10Cu
#define SHM_VOL_REG_OP_CMD                  0x110u
#define SHM_VOL_REG_OP_STATUS               0x120u
#define SHM_VOL_REG_OP_RES_EXPIRY           0x124u
#define SHM_VOL_REG_OP_RES_TAT0             0x128u
#define SHM_VOL_REG_OP_RES_TAT1             0x12Cu
#define SHM_VOL_REG_OP_RES_TAT2             0x130u
#define SHM_VOL_REG_OP_RES_COUNT(r)         (0x134u + 0x4u * (r))
#define SHM_VOL_REG_OP_RES_ESTIMATE         0x144u
#define SHM_VOL_REG_CNT_HEADERS             0x200u
#define SHM_VOL_REG_CNT_CONFORM             0x204u
#define SHM_VOL_REG_CNT_EXCEED              0x208u
#define SHM_VOL_REG_CNT_INSERT              0x20Cu
#define SHM_VOL_REG_CNT_RELEASE             0x210u
#define SHM_VOL_REG_CNT_REFUSE              0x214u
#define SHM_VOL_REG_CNT_EVT_LOSS            0x218u
#define SHM_VOL_REG_CNT_SCAN_WAIT           0x21Cu
#define SHM_VOL_REG_CNT_TIME_STEP           0x220u
#define SHM_VOL_REG_POL_OCCUPANCY           0x224u
#define SHM_VOL_REG_MS_NOW                  0x228u
#define SHM_VOL_REG_EPOCH                   0x22Cu

#define SHM_VOL_PROFILES                    8u
#define SHM_VOL_CMS_ROWS                    4u
#define SHM_VOL_ID_VALUE                    0x564F4C10u

/* ID */
#define SHM_VOL_ID_BLOCK_SHIFT              8u
#define SHM_VOL_ID_BLOCK_MASK               0xFFFFFF00u
#define SHM_VOL_ID_MAJOR_SHIFT              4u
#define SHM_VOL_ID_MAJOR_MASK               0x000000F0u
#define SHM_VOL_ID_MINOR_SHIFT              0u
#define SHM_VOL_ID_MINOR_MASK               0x0000000Fu

/* bus responses */
#define SHM_VOL_RESP_OKAY                   0x0u
#define SHM_VOL_RESP_SLVERR                 0x2u

/* STATUS */
#define SHM_VOL_STATUS_INIT_DONE_SHIFT      0u
#define SHM_VOL_STATUS_INIT_DONE_MASK       0x00000001u
#define SHM_VOL_STATUS_COMMIT_PEND_SHIFT    1u
#define SHM_VOL_STATUS_COMMIT_PEND_MASK     0x00000002u
#define SHM_VOL_STATUS_WSALT_PEND_SHIFT     2u
#define SHM_VOL_STATUS_WSALT_PEND_MASK      0x00000004u
#define SHM_VOL_STATUS_OP_BUSY_SHIFT        3u
#define SHM_VOL_STATUS_OP_BUSY_MASK         0x00000008u
#define SHM_VOL_STATUS_BANK_SHIFT           4u
#define SHM_VOL_STATUS_BANK_MASK            0x00000010u

/* STICKY, write 1 to clear */
#define SHM_VOL_STICKY_EVT_LOST_SHIFT       0u
#define SHM_VOL_STICKY_EVT_LOST_MASK        0x00000001u
#define SHM_VOL_STICKY_OVERDUE_SHIFT        1u
#define SHM_VOL_STICKY_OVERDUE_MASK         0x00000002u
#define SHM_VOL_STICKY_TIME_STEP_SHIFT      2u
#define SHM_VOL_STICKY_TIME_STEP_MASK       0x00000004u

/* CTRL */
#define SHM_VOL_CTRL_COMMIT_SHIFT           0u
#define SHM_VOL_CTRL_COMMIT_MASK            0x00000001u
#define SHM_VOL_CTRL_WSALT_STAGE_SHIFT      1u
#define SHM_VOL_CTRL_WSALT_STAGE_MASK       0x00000002u

/* MODE and ACTIVE_MODE */
#define SHM_VOL_MODE_DIRECTION_SHIFT        0u
#define SHM_VOL_MODE_DIRECTION_MASK         0x00000001u
#define SHM_VOL_MODE_METRIC_SHIFT           1u
#define SHM_VOL_MODE_METRIC_MASK            0x00000002u
#define SHM_VOL_MODE_V4_LEN_SHIFT           8u
#define SHM_VOL_MODE_V4_LEN_MASK            0x00003F00u
#define SHM_VOL_MODE_V6_LEN_SHIFT           16u
#define SHM_VOL_MODE_V6_LEN_MASK            0x007F0000u

#define SHM_VOL_DIRECTION_SOURCE            0u
#define SHM_VOL_DIRECTION_DESTINATION       1u
#define SHM_VOL_METRIC_PACKETS              0u
#define SHM_VOL_METRIC_BYTES                1u

/* PROFILE_RATE, time per byte is mantissa * 2^exponent / 65536 ns */
#define SHM_VOL_RATE_MANT_SHIFT             0u
#define SHM_VOL_RATE_MANT_MASK              0x00000FFFu
#define SHM_VOL_RATE_EXP_SHIFT              16u
#define SHM_VOL_RATE_EXP_MASK               0x001F0000u

/* PROFILE_ACTION */
#define SHM_VOL_ACTION_SHIFT                0u
#define SHM_VOL_ACTION_MASK                 0x00000003u

#define SHM_VOL_ACTION_PASS                 0u
#define SHM_VOL_ACTION_MARK                 1u
#define SHM_VOL_ACTION_DROP                 2u
#define SHM_VOL_ACTION_MIRROR               3u

/* shadow ranges, THRESHOLD runs up to the largest count */
#define SHM_VOL_V4_LEN_MIN                  1u
#define SHM_VOL_V4_LEN_MAX                  32u
#define SHM_VOL_V6_LEN_MIN                  1u
#define SHM_VOL_V6_LEN_MAX                  64u
#define SHM_VOL_WINDOW_MS_MIN               1u
#define SHM_VOL_WINDOW_MS_MAX               1000u
#define SHM_VOL_THRESHOLD_MIN               1u
#define SHM_VOL_HOLD_MS_MIN                 1u
#define SHM_VOL_HOLD_MS_MAX                 0x7FFFFFFFu
#define SHM_VOL_SCAN_INTERVAL_MIN           4u
#define SHM_VOL_SCAN_INTERVAL_MAX           2048u
#define SHM_VOL_RATE_MANT_MIN               1u
#define SHM_VOL_RATE_MANT_MAX               4095u
#define SHM_VOL_RATE_EXP_MAX                31u
#define SHM_VOL_TOLERANCE_MIN               1u
#define SHM_VOL_OP_ARG_MAX                  0x7FFFFFFFu

/* PSALT_GEN, EPOCH and OP_KEY2 */
#define SHM_VOL_PSALT_GEN_MASK              0x0000000Fu
#define SHM_VOL_EPOCH_MASK                  0x0000FFFFu
#define SHM_VOL_OP_KEY2_MASK                0x000000FFu

/* key tag in OP_KEY2 */
#define SHM_VOL_TAG_IPV6_SHIFT              7u
#define SHM_VOL_TAG_IPV6_MASK               0x00000080u
#define SHM_VOL_TAG_DIRECTION_SHIFT         6u
#define SHM_VOL_TAG_DIRECTION_MASK          0x00000040u
#define SHM_VOL_TAG_LEN_MINUS_ONE_SHIFT     0u
#define SHM_VOL_TAG_LEN_MINUS_ONE_MASK      0x0000003Fu

/* OP_CMD */
#define SHM_VOL_OP_CMD_CODE_SHIFT           0u
#define SHM_VOL_OP_CMD_CODE_MASK            0x00000007u
#define SHM_VOL_OP_CMD_PROFILE_SHIFT        4u
#define SHM_VOL_OP_CMD_PROFILE_MASK         0x00000070u
#define SHM_VOL_OP_CMD_STATIC_SHIFT         8u
#define SHM_VOL_OP_CMD_STATIC_MASK          0x00000100u

#define SHM_VOL_OP_POL_INSERT               1u
#define SHM_VOL_OP_POL_DELETE               2u
#define SHM_VOL_OP_POL_READ                 3u
#define SHM_VOL_OP_CMS_READ                 4u

/* OP_STATUS */
#define SHM_VOL_OP_STATUS_BUSY_SHIFT        0u
#define SHM_VOL_OP_STATUS_BUSY_MASK         0x00000001u
#define SHM_VOL_OP_STATUS_DONE_SHIFT        1u
#define SHM_VOL_OP_STATUS_DONE_MASK         0x00000002u
#define SHM_VOL_OP_STATUS_RESULT_SHIFT      4u
#define SHM_VOL_OP_STATUS_RESULT_MASK       0x00000070u
#define SHM_VOL_OP_STATUS_WAY_SHIFT         8u
#define SHM_VOL_OP_STATUS_WAY_MASK          0x00000300u
#define SHM_VOL_OP_STATUS_SET_SHIFT         16u
#define SHM_VOL_OP_STATUS_SET_MASK          0x00FF0000u
#define SHM_VOL_OP_STATUS_VALID_SHIFT       24u
#define SHM_VOL_OP_STATUS_VALID_MASK        0x01000000u
#define SHM_VOL_OP_STATUS_STATIC_SHIFT      25u
#define SHM_VOL_OP_STATUS_STATIC_MASK       0x02000000u
#define SHM_VOL_OP_STATUS_PROFILE_SHIFT     28u
#define SHM_VOL_OP_STATUS_PROFILE_MASK      0x70000000u

#define SHM_VOL_RES_OK                      0u
#define SHM_VOL_RES_NOT_FOUND               1u
#define SHM_VOL_RES_UPDATED                 2u
#define SHM_VOL_RES_FULL                    3u
#define SHM_VOL_RES_STALE                   4u

/* OP_RES_TAT2, TAT is in 1/256 ns */
#define SHM_VOL_OP_RES_TAT2_MASK            0x000000FFu
#define SHM_VOL_TAT_FRAC_BITS               8u

#endif
