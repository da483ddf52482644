/* Abiul-MXU attention engine registers, done report codes and descriptor layout. */
#ifndef MXU_ATT_REGS_H
#define MXU_ATT_REGS_H

/* REGISTER OFFSETS, bytes */
#define MXU_ATT_REG_ID          0x00u
#define MXU_ATT_REG_CAPS        0x04u
#define MXU_ATT_REG_CTRL        0x08u
#define MXU_ATT_REG_STATUS      0x0Cu
#define MXU_ATT_REG_BUSY_CYCLES 0x10u
#define MXU_ATT_REG_KV_BYTES_LO 0x14u
#define MXU_ATT_REG_KV_BYTES_HI 0x18u
#define MXU_ATT_REG_CMD_OK      0x1Cu
#define MXU_ATT_REG_CMD_ERROR   0x20u
#define MXU_ATT_REG_CMD_FAULT   0x24u
#define MXU_ATT_REG_CMD_ABORTED 0x28u

/* ID (read-only) */
#define MXU_ATT_ID_VERSION_SHIFT 0u
#define MXU_ATT_ID_VERSION_MASK  0x000000FFu
#define MXU_ATT_ID_TAG_SHIFT     16u
#define MXU_ATT_ID_TAG_MASK      0xFFFF0000u
#define MXU_ATT_ID_VERSION       0x01u
#define MXU_ATT_ID_TAG           0x4154u
#define MXU_ATT_ID_RESET         0x41540001u

/* CAPS (read-only) */
#define MXU_ATT_CAPS_G_MAX_SHIFT 0u
#define MXU_ATT_CAPS_G_MAX_MASK  0x0000000Fu
#define MXU_ATT_CAPS_D64         (1u << 4)
#define MXU_ATT_CAPS_D128        (1u << 5)
#define MXU_ATT_CAPS_E4M3        (1u << 6)
#define MXU_ATT_CAPS_E5M2        (1u << 7)
#define MXU_ATT_CAPS_OUT_FP32    (1u << 8)
#define MXU_ATT_CAPS_OUT_BF16    (1u << 9)
#define MXU_ATT_CAPS_PAGES_SHIFT 10u
#define MXU_ATT_CAPS_PAGES_MASK  0x00007C00u
#define MXU_ATT_CAPS_QUEUE_SHIFT 16u
#define MXU_ATT_CAPS_QUEUE_MASK  0x000F0000u
#define MXU_ATT_CAPS_RESET       0x00047FF8u

/* CTRL */
#define MXU_ATT_CTRL_GATE_EN (1u << 0)
#define MXU_ATT_CTRL_RESET   0x00000000u

/* STATUS (read-only) */
#define MXU_ATT_STATUS_BUSY        (1u << 0)
#define MXU_ATT_STATUS_ABORTING    (1u << 1)
#define MXU_ATT_STATUS_QUEUE_SHIFT 2u
#define MXU_ATT_STATUS_QUEUE_MASK  0x0000001Cu
#define MXU_ATT_STATUS_RESET       0x00000000u

/* COUNTERS, 32 bits, wrap, a write of any value clears the written register */
#define MXU_ATT_COUNTER_RESET    0x00000000u
#define MXU_ATT_KV_BYTES_PER_ROW 64u

/* DONE REPORT STATUS */
#define MXU_ATT_STATUS_OK      0u
#define MXU_ATT_STATUS_ERROR   1u
#define MXU_ATT_STATUS_FAULT   2u
#define MXU_ATT_STATUS_ABORTED 3u

/* DONE REPORT ERROR CAUSES, the first failing rule in this order */
#define MXU_ATT_CAUSE_NONE        0u
#define MXU_ATT_CAUSE_DESC_ALIGN  1u
#define MXU_ATT_CAUSE_G           2u
#define MXU_ATT_CAUSE_D           3u
#define MXU_ATT_CAUSE_FORMAT      4u
#define MXU_ATT_CAUSE_PAGE        5u
#define MXU_ATT_CAUSE_SHIFT       6u
#define MXU_ATT_CAUSE_RANGE       7u
#define MXU_ATT_CAUSE_ALIGN       8u
#define MXU_ATT_CAUSE_STRIDE      9u
#define MXU_ATT_CAUSE_RESERVED    10u
#define MXU_ATT_CAUSE_SCORE_SCALE 11u
#define MXU_ATT_CAUSE_OUT_SCALE   12u

/* DONE REPORT FAULT STREAMS */
#define MXU_ATT_STREAM_DESC 0u
#define MXU_ATT_STREAM_Q    1u
#define MXU_ATT_STREAM_BT   2u
#define MXU_ATT_STREAM_K    3u
#define MXU_ATT_STREAM_V    4u
#define MXU_ATT_STREAM_O    5u

/* DONE REPORT FLAGS */
#define MXU_ATT_FLAG_INVALID  (1u << 0)
#define MXU_ATT_FLAG_RANGE    (1u << 1)
#define MXU_ATT_FLAG_OVERFLOW (1u << 2)

/* DESCRIPTOR, one 64-byte row, little-endian, byte offsets */
#define MXU_ATT_DESC_BYTES        64u
#define MXU_ATT_DESC_Q_ADDR       0u
#define MXU_ATT_DESC_O_ADDR       8u
#define MXU_ATT_DESC_BT_ADDR      16u
#define MXU_ATT_DESC_K_BASE       24u
#define MXU_ATT_DESC_V_BASE       32u
#define MXU_ATT_DESC_START        40u
#define MXU_ATT_DESC_END          44u
#define MXU_ATT_DESC_TOKEN_STRIDE 48u
#define MXU_ATT_DESC_SCORE_SCALE  52u
#define MXU_ATT_DESC_OUT_SCALE    56u
#define MXU_ATT_DESC_CONFIG       60u

/* DESCRIPTOR CONFIG WORD */
#define MXU_ATT_CFG_G_SHIFT          0u
#define MXU_ATT_CFG_G_MASK           0x0000000Fu
#define MXU_ATT_CFG_D_SHIFT          4u
#define MXU_ATT_CFG_D_MASK           0x00000030u
#define MXU_ATT_CFG_Q_FMT_SHIFT      6u
#define MXU_ATT_CFG_Q_FMT_MASK       0x000000C0u
#define MXU_ATT_CFG_K_FMT_SHIFT      8u
#define MXU_ATT_CFG_K_FMT_MASK       0x00000300u
#define MXU_ATT_CFG_V_FMT_SHIFT      10u
#define MXU_ATT_CFG_V_FMT_MASK       0x00000C00u
#define MXU_ATT_CFG_OUT_BF16         (1u << 12)
#define MXU_ATT_CFG_PAGE_CODE_SHIFT  13u
#define MXU_ATT_CFG_PAGE_CODE_MASK   0x0000E000u
#define MXU_ATT_CFG_PAGE_SHIFT_SHIFT 16u
#define MXU_ATT_CFG_PAGE_SHIFT_MASK  0x003F0000u
#define MXU_ATT_CFG_FENCE            (1u << 22)
#define MXU_ATT_CFG_RESERVED_MASK    0xFF800000u

/* DESCRIPTOR CONFIG CODES AND LIMITS */
#define MXU_ATT_G_MAX          8u
#define MXU_ATT_D_64           0u
#define MXU_ATT_D_128          1u
#define MXU_ATT_FMT_E4M3       0u
#define MXU_ATT_FMT_E5M2       1u
#define MXU_ATT_PAGE_CODE_MAX  4u /* 2^(4 + code) tokens a page */
#define MXU_ATT_PAGE_SHIFT_MIN 6u

#endif
