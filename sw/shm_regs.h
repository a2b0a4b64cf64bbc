#ifndef SHM_REGS_H
#define SHM_REGS_H

/* register offsets */
#define SHM_REG_ID                    0x000u
#define SHM_REG_STATUS                0x004u
#define SHM_REG_STICKY                0x008u
#define SHM_REG_CTRL                  0x00Cu
#define SHM_REG_MODE                  0x010u
#define SHM_REG_WINDOW_MS             0x014u
#define SHM_REG_THRESHOLD             0x018u
#define SHM_REG_BLOCK_MS              0x01Cu
#define SHM_REG_SCAN_INTERVAL         0x020u
#define SHM_REG_ACTIVE_MODE           0x030u
#define SHM_REG_ACTIVE_WINDOW_MS      0x034u
#define SHM_REG_ACTIVE_THRESHOLD      0x038u
#define SHM_REG_ACTIVE_BLOCK_MS       0x03Cu
#define SHM_REG_ACTIVE_SCAN_INTERVAL  0x040u
#define SHM_REG_WSALT_LO              0x050u
#define SHM_REG_WSALT_HI              0x054u
#define SHM_REG_BSALT_LO              0x058u
#define SHM_REG_BSALT_HI              0x05Cu
#define SHM_REG_BSALT_GEN             0x060u
#define SHM_REG_OP_KEY_LO             0x080u
#define SHM_REG_OP_KEY_HI             0x084u
#define SHM_REG_OP_ARG                0x088u
#define SHM_REG_OP_CMD                0x08Cu
#define SHM_REG_OP_BITMAP0            0x090u
#define SHM_REG_OP_BITMAP1            0x094u
#define SHM_REG_OP_BITMAP2            0x098u
#define SHM_REG_OP_BITMAP3            0x09Cu
#define SHM_REG_OP_STATUS             0x0A0u
#define SHM_REG_OP_RES_EXPIRY         0x0A4u
#define SHM_REG_OP_RES_SLOT           0x0A8u
#define SHM_REG_OP_RES_BITMAP0        0x0B0u
#define SHM_REG_OP_RES_BITMAP1        0x0B4u
#define SHM_REG_OP_RES_BITMAP2        0x0B8u
#define SHM_REG_OP_RES_BITMAP3        0x0BCu
#define SHM_REG_CNT_HEADERS           0x100u
#define SHM_REG_CNT_PASS              0x104u
#define SHM_REG_CNT_MARK              0x108u
#define SHM_REG_CNT_DROP              0x10Cu
#define SHM_REG_CNT_MIRROR            0x110u
#define SHM_REG_CNT_INSERT            0x114u
#define SHM_REG_CNT_RELEASE           0x118u
#define SHM_REG_CNT_OVERFLOW          0x11Cu
#define SHM_REG_CNT_EVT_LOSS          0x120u
#define SHM_REG_CNT_SCAN_WAIT         0x124u
#define SHM_REG_CNT_TIME_STEP         0x128u
#define SHM_REG_BL_OCCUPANCY          0x12Cu
#define SHM_REG_MS_NOW                0x130u
#define SHM_REG_EPOCH                 0x134u

#define SHM_OP_BITMAP_WORDS           4u
#define SHM_ID_VALUE                  0x53434410u

/* ID */
#define SHM_ID_BLOCK_SHIFT            8u
#define SHM_ID_BLOCK_MASK             0xFFFFFF00u
#define SHM_ID_MAJOR_SHIFT            4u
#define SHM_ID_MAJOR_MASK             0x000000F0u
#define SHM_ID_MINOR_SHIFT            0u
#define SHM_ID_MINOR_MASK             0x0000000Fu

/* bus responses */
#define SHM_RESP_OKAY                 0x0u
#define SHM_RESP_SLVERR               0x2u

/* STATUS */
#define SHM_STATUS_INIT_DONE_SHIFT    0u
#define SHM_STATUS_INIT_DONE_MASK     0x00000001u
#define SHM_STATUS_COMMIT_PEND_SHIFT  1u
#define SHM_STATUS_COMMIT_PEND_MASK   0x00000002u
#define SHM_STATUS_WSALT_PEND_SHIFT   2u
#define SHM_STATUS_WSALT_PEND_MASK    0x00000004u
#define SHM_STATUS_OP_BUSY_SHIFT      3u
#define SHM_STATUS_OP_BUSY_MASK       0x00000008u
#define SHM_STATUS_BANK_SHIFT         4u
#define SHM_STATUS_BANK_MASK          0x00000010u

/* STICKY, write 1 to clear */
#define SHM_STICKY_EVT_LOST_SHIFT     0u
#define SHM_STICKY_EVT_LOST_MASK      0x00000001u
#define SHM_STICKY_OVERDUE_SHIFT      1u
#define SHM_STICKY_OVERDUE_MASK       0x00000002u
#define SHM_STICKY_TIME_STEP_SHIFT    2u
#define SHM_STICKY_TIME_STEP_MASK     0x00000004u

/* CTRL */
#define SHM_CTRL_COMMIT_SHIFT         0u
#define SHM_CTRL_COMMIT_MASK          0x00000001u
#define SHM_CTRL_WSALT_STAGE_SHIFT    1u
#define SHM_CTRL_WSALT_STAGE_MASK     0x00000002u

/* MODE and ACTIVE_MODE */
#define SHM_MODE_V4_PREFIX24_SHIFT    0u
#define SHM_MODE_V4_PREFIX24_MASK     0x00000001u
#define SHM_MODE_V6_FOLD128_SHIFT     1u
#define SHM_MODE_V6_FOLD128_MASK      0x00000002u
#define SHM_MODE_FIELD_SHIFT          2u
#define SHM_MODE_FIELD_MASK           0x0000000Cu
#define SHM_MODE_ACTION_SHIFT         4u
#define SHM_MODE_ACTION_MASK          0x00000030u

#define SHM_FIELD_ADDR                0u
#define SHM_FIELD_PORT                1u
#define SHM_FIELD_PAIR                2u

#define SHM_ACTION_PASS               0u
#define SHM_ACTION_MARK               1u
#define SHM_ACTION_DROP               2u
#define SHM_ACTION_MIRROR             3u

/* shadow ranges, THRESHOLD runs up to the bitmap width */
#define SHM_WINDOW_MS_MIN             1u
#define SHM_WINDOW_MS_MAX             60000u
#define SHM_THRESHOLD_MIN             1u
#define SHM_BLOCK_MS_MIN              1u
#define SHM_BLOCK_MS_MAX              0x7FFFFFFFu
#define SHM_SCAN_INTERVAL_MIN         4u
#define SHM_SCAN_INTERVAL_MAX         2048u
#define SHM_OP_ARG_MAX                0x7FFFFFFFu

/* BSALT_GEN and EPOCH */
#define SHM_BSALT_GEN_MASK            0x0000000Fu
#define SHM_EPOCH_MASK                0x0000FFFFu

/* OP_CMD */
#define SHM_OP_CMD_CODE_SHIFT         0u
#define SHM_OP_CMD_CODE_MASK          0x00000007u

#define SHM_OP_BL_INSERT              1u
#define SHM_OP_BL_DELETE              2u
#define SHM_OP_BL_READ                3u
#define SHM_OP_SK_INSERT              4u
#define SHM_OP_SK_DELETE              5u
#define SHM_OP_SK_READ                6u

/* OP_STATUS */
#define SHM_OP_STATUS_BUSY_SHIFT      0u
#define SHM_OP_STATUS_BUSY_MASK       0x00000001u
#define SHM_OP_STATUS_DONE_SHIFT      1u
#define SHM_OP_STATUS_DONE_MASK       0x00000002u
#define SHM_OP_STATUS_RESULT_SHIFT    4u
#define SHM_OP_STATUS_RESULT_MASK     0x00000070u
#define SHM_OP_STATUS_WAY_SHIFT       8u
#define SHM_OP_STATUS_WAY_MASK        0x00000300u
#define SHM_OP_STATUS_SET_SHIFT       16u
#define SHM_OP_STATUS_SET_MASK        0xFFFF0000u

#define SHM_RES_OK                    0u
#define SHM_RES_NOT_FOUND             1u
#define SHM_RES_EXISTS                2u
#define SHM_RES_FULL                  3u
#define SHM_RES_STALE                 4u

/* OP_RES_SLOT */
#define SHM_OP_RES_SLOT_COUNT_SHIFT   0u
#define SHM_OP_RES_SLOT_COUNT_MASK    0x000000FFu
#define SHM_OP_RES_SLOT_REPORTED_SHIFT 8u
#define SHM_OP_RES_SLOT_REPORTED_MASK 0x00000100u
#define SHM_OP_RES_SLOT_STAMP_SHIFT   16u
#define SHM_OP_RES_SLOT_STAMP_MASK    0x00FF0000u

#endif
