/* =============================================================================
 * ew_regs.h
 * Englewood-PAE registers, descriptor and completion record
 * ============================================================================= */

#ifndef EW_REGS_H
#define EW_REGS_H

/* ============================================================================
 * Register offsets on the CSR port
 * ============================================================================ */

#define EW_REG_ID             0x000u
#define EW_REG_VERSION        0x004u
#define EW_REG_BUILD          0x008u
#define EW_REG_CTRL           0x010u
#define EW_REG_STATUS         0x014u
#define EW_REG_RESUME         0x018u
#define EW_REG_NRING_BASE_LO  0x020u
#define EW_REG_NRING_BASE_HI  0x024u
#define EW_REG_NRING_SIZE     0x028u
#define EW_REG_NRING_HEAD     0x02Cu
#define EW_REG_NRING_TAIL     0x030u
#define EW_REG_HRING_BASE_LO  0x040u
#define EW_REG_HRING_BASE_HI  0x044u
#define EW_REG_HRING_SIZE     0x048u
#define EW_REG_HRING_HEAD     0x04Cu
#define EW_REG_HRING_TAIL     0x050u
#define EW_REG_CRING_BASE_LO  0x060u
#define EW_REG_CRING_BASE_HI  0x064u
#define EW_REG_CRING_SIZE     0x068u
#define EW_REG_CRING_HEAD     0x06Cu
#define EW_REG_CRING_TAIL     0x070u
#define EW_REG_IRQ_STATUS     0x080u
#define EW_REG_IRQ_ENABLE     0x084u
#define EW_REG_ERR_CODE       0x090u
#define EW_REG_ERR_ADDR_LO    0x094u
#define EW_REG_ERR_ADDR_HI    0x098u
#define EW_REG_PART_DEFAULT   0x0A0u
#define EW_REG_STARVE_LIMIT   0x0A4u
#define EW_REG_STARVE_PAGES   0x0A8u
#define EW_REG_STAT_DONE      0x0C0u
#define EW_REG_STAT_ERR       0x0C4u
#define EW_REG_STAT_SAT       0x0C8u
#define EW_REG_STAT_CTRL      0x0D0u

/* Statistics copies, 64-bit counters as LO then HI (HI = LO + 4) */
#define EW_REG_STAT_CPL_NORMAL      0x100u
#define EW_REG_STAT_CPL_HIGH        0x108u
#define EW_REG_STAT_ERR_INVALID     0x110u
#define EW_REG_STAT_ERR_PAGEFAULT   0x118u
#define EW_REG_STAT_ERR_RDERR       0x120u
#define EW_REG_STAT_ERR_WRERR       0x128u
#define EW_REG_STAT_PREEMPT         0x130u
#define EW_REG_STAT_RESUME          0x138u
#define EW_REG_STAT_RD0_KV_BURSTS   0x140u
#define EW_REG_STAT_RD1_KV_BURSTS   0x148u
#define EW_REG_STAT_RD0_BYTES       0x150u
#define EW_REG_STAT_RD1_BYTES       0x158u
#define EW_REG_STAT_WR_BYTES        0x160u
#define EW_REG_STAT_SAT_ELEMS       0x168u
#define EW_REG_STAT_BUSY            0x170u
#define EW_REG_STAT_STALL_TRACKER   0x178u
#define EW_REG_STAT_STALL_STAGING   0x180u
#define EW_REG_STAT_STALL_OUTPUT    0x188u
#define EW_REG_STAT_HIGH_LAT_MAX    0x190u  /* 32 bits, no HI word */
#define EW_STAT_LO                  0x0u
#define EW_STAT_HI                  0x4u
#define EW_STAT_COUNTERS            18u

/* Ring offsets from a ring's BASE_LO register */
#define EW_RING_BASE_LO       0x00u
#define EW_RING_BASE_HI       0x04u
#define EW_RING_SIZE          0x08u
#define EW_RING_HEAD          0x0Cu
#define EW_RING_TAIL          0x10u

/* ============================================================================
 * Register values and fields
 * ============================================================================ */

#define EW_ID_VALUE           0x45575041u
#define EW_VERSION_VALUE      0x00010001u
#define EW_VERSION_MAJOR(v)   (((v) >> 16) & 0xFFFFu)
#define EW_VERSION_MINOR(v)   ((v) & 0xFFFFu)

#define EW_BUILD_FP8          (1u << 0)
#define EW_BUILD_APPEND       (1u << 1)
#define EW_BUILD_TREE         (1u << 2)

#define EW_CTRL_ENABLE        (1u << 0)

#define EW_STATUS_BUSY        (1u << 0)
#define EW_STATUS_NRING_HALT  (1u << 1)
#define EW_STATUS_HRING_HALT  (1u << 2)

#define EW_RESUME_NRING       (1u << 1)
#define EW_RESUME_HRING       (1u << 2)

/* Command rings hold 128-byte descriptors, the completion ring 32-byte records */
#define EW_RING_ALIGN         128u
#define EW_CRING_ALIGN        32u
#define EW_RING_BASE_LO_MASK  0xFFFFFF80u
#define EW_CRING_BASE_LO_MASK 0xFFFFFFE0u
#define EW_BASE_HI_MASK       0x0000FFFFu
#define EW_RING_SIZE_MIN      1u
#define EW_RING_SIZE_MAX      16u
#define EW_RING_INDEX_MASK    0x0000FFFFu

#define EW_IRQ_CPL            (1u << 0)
#define EW_IRQ_HALT           (1u << 1)
#define EW_IRQ_CPL_ERR        (1u << 2)
#define EW_IRQ_MASK           0x7u

#define EW_ERR_CODE_MASK      0x0000000Fu
#define EW_ERR_CODE_SHIFT     0
#define EW_ERR_RESP_MASK      0x00000300u
#define EW_ERR_RESP_SHIFT     8
#define EW_ERR_NONE           0u
#define EW_ERR_NRING_READ     1u
#define EW_ERR_HRING_READ     2u
#define EW_ERR_RECORD_WRITE   3u

#define EW_RESP_OKAY          0u
#define EW_RESP_SLVERR        2u
#define EW_RESP_DECERR        3u

#define EW_PART_DEFAULT_RESET 64u
#define EW_PART_DEFAULT_MASK  0x0000FFFFu
#define EW_STARVE_LIMIT_RESET 10000u
#define EW_STARVE_PAGES_RESET 16u
#define EW_STARVE_PAGES_MASK  0x0000FFFFu

#define EW_STAT_CTRL_SNAPSHOT (1u << 0)
#define EW_STAT_CTRL_CLEAR    (1u << 1)
#define EW_STAT32_MAX         0xFFFFFFFFu

/* ============================================================================
 * Descriptor (32 little-endian words)
 * ============================================================================ */

#define EW_DESC_BYTES         128u
#define EW_DESC_WORDS         32u

#define EW_DW_HDR             0
#define EW_DW_SHAPE           1
#define EW_DW_LEN             2
#define EW_DW_PAGES           3
#define EW_DW_INLINE          4   /* 4 words */
#define EW_DW_BT              8   /* 64-bit addresses, low word first */
#define EW_DW_KBASE           10
#define EW_DW_VBASE           12
#define EW_DW_SBASE           14
#define EW_DW_QADDR           16
#define EW_DW_OADDR           18
#define EW_DW_LSEADDR         20
#define EW_DW_APPADDR         22
#define EW_DW_SCALE           24
#define EW_DW_WINDOW          25
#define EW_DW_TREE            26  /* 2 words, byte i is row i */
#define EW_DW_KINV0           28
#define EW_DW_VINV0           29
#define EW_DW_KINV1           30
#define EW_DW_VINV1           31

/* Header word */
#define EW_HDR_TAG_SHIFT      0
#define EW_HDR_TAG_MASK       0x0000FFFFu
#define EW_HDR_FLAGS_SHIFT    16
#define EW_HDR_FLAGS_MASK     0x00FF0000u
#define EW_HDR_OPCODE_SHIFT   24
#define EW_HDR_OPCODE_MASK    0xFF000000u

#define EW_OP_ATTEND          0x01u

/* Flags, as bit positions within the flags byte */
#define EW_FL_FP8             (1u << 0)
#define EW_FL_MASK_SHIFT      1
#define EW_FL_MASK_MASK       (3u << 1)
#define EW_FL_WINDOW          (1u << 3)
#define EW_FL_APPEND          (1u << 4)

#define EW_MASK_NONE          0u
#define EW_MASK_CAUSAL        1u
#define EW_MASK_TREE          2u

/* Shape word */
#define EW_SHAPE_G_SHIFT            0
#define EW_SHAPE_G_MASK             0x0000000Fu
#define EW_SHAPE_T_SHIFT            4
#define EW_SHAPE_T_MASK             0x000000F0u
#define EW_SHAPE_DCODE_SHIFT        8
#define EW_SHAPE_DCODE_MASK         0x00000300u
#define EW_SHAPE_PAGE_SHIFT_SHIFT   16
#define EW_SHAPE_PAGE_SHIFT_MASK    0x003F0000u
#define EW_SHAPE_SCALE_SHIFT_SHIFT  24
#define EW_SHAPE_SCALE_SHIFT_MASK   0x3F000000u

/* Pages word */
#define EW_PAGES_FIRST_SHIFT  0
#define EW_PAGES_FIRST_MASK   0x0000FFFFu
#define EW_PAGES_PART_SHIFT   16
#define EW_PAGES_PART_MASK    0xFFFF0000u

/* Limits and alignments */
#define EW_PAGE_TOKENS        16u
#define EW_LEN_MAX            131072u
#define EW_ADDR_BITS          48
#define EW_BT_ALIGN           64u
#define EW_KV_ALIGN           256u
#define EW_SCALE_ALIGN        8u
#define EW_Q_ALIGN            256u
#define EW_O_ALIGN            256u
#define EW_LSE_ALIGN          64u
#define EW_APP_ALIGN          64u

/* Validation rules, as bits of the detail word of an invalid command */
#define EW_RULE_OPCODE        (1u << 0)
#define EW_RULE_DCODE         (1u << 1)
#define EW_RULE_GROUPS        (1u << 2)
#define EW_RULE_TOKENS        (1u << 3)
#define EW_RULE_LEN           (1u << 4)
#define EW_RULE_MASK          (1u << 5)
#define EW_RULE_OPTION        (1u << 6)
#define EW_RULE_WINDOW        (1u << 7)
#define EW_RULE_FIRST_PAGE    (1u << 8)
#define EW_RULE_ALIGN         (1u << 9)
#define EW_RULE_ADDR_HIGH     (1u << 10)

/* ============================================================================
 * Completion record (8 little-endian words)
 * ============================================================================ */

#define EW_REC_BYTES          32u
#define EW_REC_WORDS          8u

#define EW_RW_HDR             0
#define EW_RW_DETAIL          1
#define EW_RW_SAT_COUNT       2

#define EW_REC_TAG_SHIFT      0
#define EW_REC_TAG_MASK       0x0000FFFFu
#define EW_REC_STATUS_SHIFT   16
#define EW_REC_STATUS_MASK    0x00FF0000u
#define EW_REC_FLAGS_SHIFT    24
#define EW_REC_FLAGS_MASK     0xFF000000u

#define EW_REC_FL_NONFINITE   (1u << 0)
#define EW_REC_FL_SATURATED   (1u << 1)

/* Status codes */
#define EW_ST_OK              0u
#define EW_ST_INVALID         1u
#define EW_ST_PAGEFAULT       2u
#define EW_ST_RDERR           3u
#define EW_ST_WRERR           4u

#endif /* EW_REGS_H */
