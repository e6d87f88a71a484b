/* Itaipu-ATW register map, as seen from software. */
#ifndef ATW_REGS_H
#define ATW_REGS_H

/* Control and status */
#define ATW_REG_ID                  0x000u
#define ATW_REG_CTRL                0x004u
#define ATW_REG_STATUS              0x008u
#define ATW_REG_COMMIT              0x00Cu
#define ATW_REG_COMMIT_STATUS       0x010u
#define ATW_REG_LAST_BAND           0x014u
#define ATW_REG_LAST_TIMESTAMP      0x018u
#define ATW_REG_IRQ_RAW             0x020u
#define ATW_REG_IRQ_ENABLE          0x024u
#define ATW_REG_IRQ_STATUS          0x028u
#define ATW_REG_READ_ERROR_ADDR_LO  0x030u
#define ATW_REG_READ_ERROR_ADDR_HI  0x034u
#define ATW_REG_READ_ERROR_INFO     0x038u
#define ATW_REG_WRITE_ERROR_ADDR_LO 0x03Cu
#define ATW_REG_WRITE_ERROR_ADDR_HI 0x040u
#define ATW_REG_WRITE_ERROR_INFO    0x044u
#define ATW_REG_ERROR_LOG_CLEAR     0x048u

/* Counters */
#define ATW_REG_BANDS_DONE          0x080u
#define ATW_REG_BANDS_STALE         0x084u
#define ATW_REG_BANDS_LATE          0x088u
#define ATW_REG_BANDS_DROPPED       0x08Cu
#define ATW_REG_READ_ERRORS         0x090u
#define ATW_REG_WRITE_ERRORS        0x094u
#define ATW_REG_POSES_ACCEPTED      0x098u
#define ATW_REG_POSES_DROPPED       0x09Cu
#define ATW_REG_COUNTER_CLEAR       0x0A0u
#define ATW_COUNTERS                8u

/* Shared configuration */
#define ATW_REG_OUT_SIZE            0x100u
#define ATW_REG_TIMING              0x104u
#define ATW_REG_STALE_LIMIT         0x108u

/* Eye configuration: base plus offset */
#define ATW_REG_EYE(eye)            (0x200u + 0x100u * (eye))
#define ATW_EYE_A(k)                (0x00u + 4u * (k))
#define ATW_EYE_B(k)                (0x24u + 4u * (k))
#define ATW_EYE_SRC_BASE_LO         0x48u
#define ATW_EYE_SRC_BASE_HI         0x4Cu
#define ATW_EYE_SRC_SIZE            0x50u
#define ATW_EYE_SRC_PITCH           0x54u
#define ATW_EYE_PLANE_BASE_LO       0x58u
#define ATW_EYE_PLANE_BASE_HI       0x5Cu
#define ATW_EYE_OUT_BASE_LO         0x60u
#define ATW_EYE_OUT_BASE_HI         0x64u
#define ATW_EYE_OUT_PITCH           0x68u

/* Reset values */
#define ATW_ID_VALUE                0x41545701u
#define ATW_RESET_VALUE             0x00000000u

/* CTRL */
#define ATW_CTRL_ENABLE_SHIFT       0
#define ATW_CTRL_ENABLE_MASK        0x1u
#define ATW_CTRL_ABORT_SHIFT        1
#define ATW_CTRL_ABORT_MASK         0x2u
#define ATW_CTRL_SOFT_RESET_SHIFT   2
#define ATW_CTRL_SOFT_RESET_MASK    0x4u

/* STATUS */
#define ATW_STATUS_STATE_SHIFT      0
#define ATW_STATUS_STATE_MASK       0x3u
#define ATW_STATUS_ABORT_DONE_SHIFT 2
#define ATW_STATUS_ABORT_DONE_MASK  0x4u
#define ATW_STATUS_ARMED_SHIFT      3
#define ATW_STATUS_ARMED_MASK       0x8u
#define ATW_STATUS_SET_DUE_SHIFT    4
#define ATW_STATUS_SET_DUE_MASK     0x10u
#define ATW_STATE_IDLE              0u
#define ATW_STATE_RUNNING           1u
#define ATW_STATE_ABORTING          2u
#define ATW_STATE_SOFT_RESET        3u

/* COMMIT */
#define ATW_COMMIT_GO_SHIFT         0
#define ATW_COMMIT_GO_MASK          0x1u

/* COMMIT_STATUS */
#define ATW_COMMIT_STATUS_RESULT_SHIFT   0
#define ATW_COMMIT_STATUS_RESULT_MASK    0x3u
#define ATW_COMMIT_STATUS_RULE_SHIFT     8
#define ATW_COMMIT_STATUS_RULE_MASK      0xFF00u
#define ATW_COMMIT_STATUS_RULE_EYE_SHIFT 16
#define ATW_COMMIT_STATUS_RULE_EYE_MASK  0x10000u
#define ATW_COMMIT_NONE             0u
#define ATW_COMMIT_PENDING          1u
#define ATW_COMMIT_APPLIED          2u
#define ATW_COMMIT_REJECTED         3u

/* LAST_BAND, READ_ERROR_INFO, WRITE_ERROR_INFO */
#define ATW_LAST_BAND_BAND_SHIFT    0
#define ATW_LAST_BAND_BAND_MASK     0x3Fu
#define ATW_LAST_BAND_STATUS_SHIFT  8
#define ATW_LAST_BAND_STATUS_MASK   0xF00u
#define ATW_LAST_BAND_VALID_SHIFT   31
#define ATW_LAST_BAND_VALID_MASK    0x80000000u
#define ATW_ERROR_INFO_BAND_SHIFT   0
#define ATW_ERROR_INFO_BAND_MASK    0x3Fu
#define ATW_ERROR_INFO_VALID_SHIFT  31
#define ATW_ERROR_INFO_VALID_MASK   0x80000000u

/* ERROR_LOG_CLEAR */
#define ATW_ERROR_LOG_CLEAR_READ_MASK  0x1u
#define ATW_ERROR_LOG_CLEAR_WRITE_MASK 0x2u

/* Band done status */
#define ATW_BAND_STALE_MASK         0x1u
#define ATW_BAND_LATE_MASK          0x2u
#define ATW_BAND_READ_ERROR_MASK    0x4u
#define ATW_BAND_WRITE_ERROR_MASK   0x8u

/* Interrupt sources */
#define ATW_IRQ_BAND_DONE           (1u << 0)
#define ATW_IRQ_COMMIT_APPLIED      (1u << 1)
#define ATW_IRQ_COMMIT_REJECTED     (1u << 2)
#define ATW_IRQ_ABORT_DONE          (1u << 3)
#define ATW_IRQ_SOFT_RESET_DONE     (1u << 4)
#define ATW_IRQ_STALE               (1u << 5)
#define ATW_IRQ_LATE                (1u << 6)
#define ATW_IRQ_OVERRUN             (1u << 7)
#define ATW_IRQ_READ_ERROR          (1u << 8)
#define ATW_IRQ_WRITE_ERROR         (1u << 9)
#define ATW_IRQ_POSE_ERROR          (1u << 10)
#define ATW_IRQ_ALL                 0x7FFu

/* OUT_SIZE and SRC_SIZE */
#define ATW_SIZE_WIDTH_SHIFT        0
#define ATW_SIZE_WIDTH_MASK         0xFFFu
#define ATW_SIZE_HEIGHT_SHIFT       16
#define ATW_SIZE_HEIGHT_MASK        0xFFF0000u

/* TIMING */
#define ATW_TIMING_ACTIVE_START_SHIFT 0
#define ATW_TIMING_ACTIVE_START_MASK  0xFFFu
#define ATW_TIMING_BAND_LEAD_SHIFT    16
#define ATW_TIMING_BAND_LEAD_MASK     0x3F0000u

/* Validation rules reported in COMMIT_STATUS.RULE */
#define ATW_RULE_OUT_WIDTH          1u
#define ATW_RULE_OUT_HEIGHT         2u
#define ATW_RULE_TIMING             3u
#define ATW_RULE_SRC_SIZE           4u
#define ATW_RULE_SRC_ALIGN          5u
#define ATW_RULE_SRC_EXTENT         6u
#define ATW_RULE_PLANE_ALIGN        7u
#define ATW_RULE_PLANE_EXTENT       8u
#define ATW_RULE_OUT_BUFFER         9u

#endif
