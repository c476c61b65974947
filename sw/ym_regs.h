/* Yuma-LDPC register and memory layout */

#ifndef YM_REGS_H
#define YM_REGS_H

#include <stdint.h>

/* Register offsets */
#define YM_REG_ID               0x000u
#define YM_REG_VERSION          0x004u
#define YM_REG_BUILD            0x008u
#define YM_REG_CONTROL          0x010u
#define YM_REG_STATUS           0x014u
#define YM_REG_DESC_BASE_LO     0x020u
#define YM_REG_DESC_BASE_HI     0x024u
#define YM_REG_DESC_SIZE        0x028u
#define YM_REG_DESC_PROD        0x02Cu
#define YM_REG_DESC_CONS        0x030u
#define YM_REG_CMPL_BASE_LO     0x040u
#define YM_REG_CMPL_BASE_HI     0x044u
#define YM_REG_CMPL_SIZE        0x048u
#define YM_REG_CMPL_PROD        0x04Cu
#define YM_REG_CMPL_CONS        0x050u
#define YM_REG_IRQ_STATUS       0x060u
#define YM_REG_IRQ_ENABLE       0x064u
#define YM_REG_TIME             0x0B0u
#define YM_REG_BUDGET_RESERVE   0x0B4u
#define YM_REG_ITER_CYCLES(c)   (0x0C0u + 4u * (c))  /* c = 0 or 1, read-only */

/* Encode direction registers */
#define YM_REG_ENC_CONTROL      0x100u
#define YM_REG_ENC_DESC_BASE_LO 0x120u
#define YM_REG_ENC_DESC_BASE_HI 0x124u
#define YM_REG_ENC_DESC_SIZE    0x128u
#define YM_REG_ENC_DESC_PROD    0x12Cu
#define YM_REG_ENC_DESC_CONS    0x130u
#define YM_REG_ENC_CMPL_BASE_LO 0x140u
#define YM_REG_ENC_CMPL_BASE_HI 0x144u
#define YM_REG_ENC_CMPL_SIZE    0x148u
#define YM_REG_ENC_CMPL_PROD    0x14Cu
#define YM_REG_ENC_CMPL_CONS    0x150u

/* Per-cell HARQ windows, n = 0 to HARQ_CELLS - 1 */
#define YM_REG_HARQ_BASE_LO(n)  (0x200u + 16u * (n))
#define YM_REG_HARQ_BASE_HI(n)  (0x204u + 16u * (n))
#define YM_REG_HARQ_LIMIT_LO(n) (0x208u + 16u * (n))
#define YM_REG_HARQ_LIMIT_HI(n) (0x20Cu + 16u * (n))
#define YM_REG_HARQ_CTRL(n)     (0x300u + 4u * (n))
#define YM_HARQ_CELLS_MAX       16u

/* Counters, 32 bits, cleared by any write */
#define YM_REG_ERR_TAG          0x070u
#define YM_REG_ERR_DESC         0x074u
#define YM_REG_ERR_LENGTH       0x078u
#define YM_REG_ERR_HARQ         0x07Cu
#define YM_REG_ERR_WRITE        0x080u
#define YM_REG_ERR_HARQ_ACC     0x084u
#define YM_REG_PERF_BLOCKS      0x090u
#define YM_REG_PERF_ITERS       0x094u
#define YM_REG_PERF_BUSY        0x098u
#define YM_REG_PERF_CORE_BLOCKS(c)  (0x0A0u + 4u * (c))  /* c = 0 or 1 */
#define YM_PERF_CORES           2u
#define YM_REG_PERF_BUDGET_STOPS 0x0B8u
#define YM_REG_ERR_DEADLINE     0x0BCu
#define YM_REG_PERF_SOFT_BLOCKS 0x0C8u
#define YM_REG_ENC_ERR_DESC     0x174u
#define YM_REG_ENC_ERR_READ     0x178u
#define YM_REG_ENC_ERR_WRITE    0x180u
#define YM_REG_ENC_PERF_BLOCKS  0x190u

/* Constant register values */
#define YM_ID_VALUE             0x594D4C44u
#define YM_VERSION_VALUE        0x00010005u
#define YM_VERSION_MAJOR_SHIFT  16
#define YM_VERSION_MAJOR_MASK   0xFFFF0000u
#define YM_VERSION_MINOR_MASK   0x0000FFFFu

/* BUILD fields */
#define YM_BUILD_Z_MAX_SHIFT         0
#define YM_BUILD_Z_MAX_MASK          0x000003FFu
#define YM_BUILD_DUAL_ISSUE          (1u << 16)
#define YM_BUILD_HARQ_COMPAND        (1u << 17)
#define YM_BUILD_DEC_CORES_SHIFT     20
#define YM_BUILD_DEC_CORES_MASK      0x00300000u
#define YM_BUILD_HARQ_CELLS_SHIFT    24
#define YM_BUILD_HARQ_CELLS_MASK     0x0F000000u

/* CONTROL fields, decode direction */
#define YM_CONTROL_ENABLE            (1u << 0)
#define YM_CONTROL_SOFT_RESET        (1u << 1)

/* ENC_CONTROL fields, encode direction */
#define YM_ENC_CONTROL_ENABLE        (1u << 0)
#define YM_ENC_CONTROL_SOFT_RESET    (1u << 1)

/* STATUS fields */
#define YM_STATUS_BUSY               (1u << 0)
#define YM_STATUS_SRST               (1u << 1)
#define YM_STATUS_RING_HALTED        (1u << 2)
#define YM_STATUS_CMPL_WRITE_ERR     (1u << 3)
#define YM_STATUS_ENC_BUSY           (1u << 4)
#define YM_STATUS_ENC_SRST           (1u << 5)
#define YM_STATUS_ENC_RING_HALTED    (1u << 6)
#define YM_STATUS_ENC_CMPL_WRITE_ERR (1u << 7)

/* Ring fields */
#define YM_DESC_BASE_LO_MASK         0xFFFFFFC0u
#define YM_CMPL_BASE_LO_MASK         0xFFFFFF00u
#define YM_ENC_DESC_BASE_LO_MASK     0xFFFFFFC0u
#define YM_ENC_CMPL_BASE_LO_MASK     0xFFFFFFC0u
#define YM_RING_SIZE_MASK            0x0001FFFFu
#define YM_RING_SIZE_MIN             1u
#define YM_RING_SIZE_MAX             65536u
#define YM_RING_SIZE_RESET           1u
#define YM_RING_INDEX_MASK           0x0000FFFFu

/* HARQ window fields; a window covers bytes base * 4096 to limit * 4096 + 4095 */
#define YM_HARQ_PAGE_SHIFT           12
#define YM_HARQ_PAGE_HI_MASK         0x000FFFFFu  /* page bits 51:32 in BASE_HI and LIMIT_HI */
#define YM_HARQ_CTRL_ENABLE          (1u << 0)
#define YM_HARQ_CTRL_COUNT_SHIFT     8
#define YM_HARQ_CTRL_COUNT_MASK      0x0000FF00u  /* read-only, jobs in flight */

/*
 * A base or limit write is taken only while the cell is disabled and its
 * COUNT is 0. An enable is taken only when limit >= base and the window
 * overlaps no other window that is enabled or has a nonzero COUNT. A
 * refused write changes nothing and answers SLVERR, so check BRESP. To move
 * a window, disable it, wait for COUNT to read 0, write base and limit, and
 * enable it.
 */

/* Iteration budget fields */
#define YM_BUDGET_RESERVE_MASK       0x0000FFFFu
#define YM_ITER_CYCLES_MASK          0x0000FFFFu

/*
 * TIME counts cycles and wraps at 32 bits. A write loads the merged value,
 * and a soft reset keeps it. Compare times by their signed 32-bit
 * difference, as in YM_TIME_AFTER.
 */
#define YM_TIME_AFTER(a, b)          ((int32_t)((uint32_t)(a) - (uint32_t)(b)) > 0)

/*
 * A size write outside YM_RING_SIZE_MIN to YM_RING_SIZE_MAX, and a producer
 * or consumer index write not below the ring size, is ignored. Partial
 * writes merge the strobed bytes into the old value before these checks.
 * An index write of a direction is also ignored while its soft reset is in
 * progress, so write the indices only after the SOFT_RESET bit reads 0.
 */

/* Interrupt causes, same bits in IRQ_STATUS and IRQ_ENABLE */
#define YM_IRQ_CMPL                  (1u << 0)
#define YM_IRQ_TAG_DROP              (1u << 1)
#define YM_IRQ_RING_HALT             (1u << 2)
#define YM_IRQ_CMPL_WRITE_ERR        (1u << 3)
#define YM_IRQ_DEADLINE              (1u << 4)
#define YM_IRQ_ENC_CMPL              (1u << 5)
#define YM_IRQ_ENC_RING_HALT         (1u << 6)
#define YM_IRQ_ENC_CMPL_WRITE_ERR    (1u << 7)
#define YM_IRQ_HARQ_ACC              (1u << 8)
#define YM_IRQ_ALL                   0x000001FFu

/* Descriptor layout, byte offsets of little-endian fields */
#define YM_DESC_BYTES                64u
#define YM_DESC_TAG                  0u   /* 16 bits */
#define YM_DESC_FLAGS                2u   /* 8 bits */
#define YM_DESC_MOD                  3u   /* qm and nl */
#define YM_DESC_ITER                 4u   /* rv and pre_iter */
#define YM_DESC_MAX_ITER             5u
#define YM_DESC_MS_OFFSET            6u
#define YM_DESC_LLR_SCALE            7u
#define YM_DESC_TBS                  8u   /* 24 bits in a 32-bit word */
#define YM_DESC_G                    12u  /* 32 bits */
#define YM_DESC_TBS_LBRM             16u  /* 32 bits */
#define YM_DESC_DEADLINE             20u  /* 32 bits, absolute TIME */
#define YM_DESC_OUT_ADDR             24u  /* 64 bits */
#define YM_DESC_HARQ_ADDR            32u  /* 64 bits */
#define YM_DESC_COOKIE               40u  /* 64 bits */
#define YM_DESC_BUDGET               48u  /* budget_en and slot */
#define YM_DESC_MIN_ITER             49u
#define YM_DESC_SLOT_BLOCKS_AFTER    50u  /* 16 bits */
#define YM_DESC_SOFT                 52u  /* soft_en and soft_mode */
#define YM_DESC_HARQ_CELL            53u  /* bits 3:0 */
#define YM_DESC_SOFT_ADDR            56u  /* 64 bits */

/* Descriptor byte 2 flags */
#define YM_DESC_FLAG_BG2             (1u << 0)
#define YM_DESC_FLAG_NDI             (1u << 1)
#define YM_DESC_FLAG_HARQ_FLUSH      (1u << 2)
#define YM_DESC_FLAG_HARQ_EN         (1u << 3)
#define YM_DESC_FLAG_COMPAND         (1u << 4)
#define YM_DESC_FLAG_EARLY_TERM      (1u << 5)
#define YM_DESC_FLAG_OFFSET_MS       (1u << 6)
#define YM_DESC_FLAG_LBRM            (1u << 7)

/* Descriptor bytes 3 to 7 fields */
#define YM_DESC_QM_SHIFT             0
#define YM_DESC_QM_MASK              0x0Fu
#define YM_DESC_NL_SHIFT             4
#define YM_DESC_NL_MASK              0x70u
#define YM_DESC_RV_SHIFT             0
#define YM_DESC_RV_MASK              0x03u
#define YM_DESC_PRE_ITER_SHIFT       4
#define YM_DESC_PRE_ITER_MASK        0x30u
#define YM_DESC_MAX_ITER_MASK        0x3Fu
#define YM_DESC_MS_OFFSET_MASK       0x0Fu
#define YM_DESC_TBS_MASK             0x00FFFFFFu
#define YM_LLR_SCALE_ONE             32u

/* Descriptor bytes 48 to 51 fields */
#define YM_DESC_BUDGET_EN            (1u << 0)
#define YM_DESC_SLOT_SHIFT           4
#define YM_DESC_SLOT_MASK            0xF0u
#define YM_DESC_MIN_ITER_MASK        0x3Fu
#define YM_DESC_SLOT_BLOCKS_AFTER_MASK 0x0FFFu
#define YM_NUM_SLOTS                 16u

/* Descriptor byte 52 fields; soft_addr must be 64-byte aligned when soft_en is set */
#define YM_DESC_SOFT_EN              (1u << 0)
#define YM_DESC_SOFT_MODE_EXTRINSIC  (1u << 1)
#define YM_SOFT_ADDR_ALIGN           64u

/* Descriptor byte 53 fields; with harq_en, harq_addr is the offset in the cell's window */
#define YM_DESC_HARQ_CELL_MASK       0x0Fu

/* Completion entry layout */
#define YM_CMPL_BYTES                256u
#define YM_CMPL_TAG                  0u   /* 16 bits */
#define YM_CMPL_FLAGS                2u
#define YM_CMPL_NUM_CB               3u
#define YM_CMPL_ITER_SUM             4u   /* 16 bits */
#define YM_CMPL_FLAGS2               6u
#define YM_CMPL_COOKIE               8u   /* 64 bits */
#define YM_CMPL_END_TIME             16u  /* 32 bits, end time of the last block */
#define YM_CMPL_CB_STATUS            64u  /* one byte per code block */
#define YM_CMPL_BUDGET_STOP          224u /* bit r mod 8 of byte 224 + r / 8 */
#define YM_CMPL_MAX_CB               152u

/* Completion byte 2 flags */
#define YM_CMPL_FLAG_DESC_ERR        (1u << 0)
#define YM_CMPL_FLAG_LEN_ERR         (1u << 1)
#define YM_CMPL_FLAG_HARQ_ERR        (1u << 2)
#define YM_CMPL_FLAG_OUT_ERR         (1u << 3)
#define YM_CMPL_FLAG_TB_CRC_OK       (1u << 4)
#define YM_CMPL_FLAG_ALL_CB_OK       (1u << 5)
#define YM_CMPL_FLAG_DEADLINE_MISS   (1u << 6)
#define YM_CMPL_FLAG_SOFT_ERR        (1u << 7)

/* Completion byte 6 flags; a job with harq_acc_err was not run, and C is 0 */
#define YM_CMPL_FLAG2_HARQ_ACC_ERR   (1u << 0)

/* Per-block status byte */
#define YM_CB_STATUS_CRC_OK          (1u << 7)
#define YM_CB_STATUS_ITERS_MASK      0x7Fu

/* Encode descriptor layout, byte offsets of little-endian fields */
#define YM_ENC_DESC_BYTES            64u
#define YM_ENC_DESC_TAG              0u   /* 16 bits */
#define YM_ENC_DESC_FLAGS            2u   /* bg2 and lbrm, as YM_DESC_FLAG_* */
#define YM_ENC_DESC_MOD              3u   /* qm and nl, as in the decode descriptor */
#define YM_ENC_DESC_RV               4u   /* bits 1:0 */
#define YM_ENC_DESC_TBS              8u   /* 24 bits in a 32-bit word */
#define YM_ENC_DESC_G                12u  /* 32 bits, output bits */
#define YM_ENC_DESC_TBS_LBRM         16u  /* 32 bits */
#define YM_ENC_DESC_OUT_ADDR         24u  /* 64 bits, 64-byte aligned */
#define YM_ENC_DESC_TB_ADDR          32u  /* 64 bits, 64-byte aligned */
#define YM_ENC_DESC_COOKIE           40u  /* 64 bits */
#define YM_ENC_ADDR_ALIGN            64u

/* Encode completion entry layout, one 64-byte beat */
#define YM_ENC_CMPL_BYTES            64u
#define YM_ENC_CMPL_TAG              0u   /* 16 bits */
#define YM_ENC_CMPL_FLAGS            2u
#define YM_ENC_CMPL_NUM_CB           4u   /* 16 bits, 0 on desc_err */
#define YM_ENC_CMPL_COOKIE           8u   /* 64 bits */

/* Encode completion byte 2 flags */
#define YM_ENC_CMPL_FLAG_DESC_ERR    (1u << 0)
#define YM_ENC_CMPL_FLAG_READ_ERR    (1u << 1)
#define YM_ENC_CMPL_FLAG_OUT_ERR     (1u << 3)

/*
 * Encoded output: G bits from out_addr, the first bit in the most
 * significant bit of byte 0, padded with 0 to a whole byte.
 */
#define YM_ENC_OUT_BYTES(g)          (((g) + 7u) / 8u)
#define YM_ENC_OUT_BEATS(g)          (((g) + 511u) / 512u)

/* HARQ process header */
#define YM_HARQ_HDR_BYTES            2560u
#define YM_HARQ_HDR_FLAGS            0u
#define YM_HARQ_HDR_NUM_CB           1u
#define YM_HARQ_HDR_ZC               2u   /* 16 bits */
#define YM_HARQ_HDR_TBS              4u   /* 24 bits */
#define YM_HARQ_HDR_MAP              64u  /* map of block r at 64 + 16 r */
#define YM_HARQ_MAP_BYTES            16u

/* HARQ header byte 0 fields */
#define YM_HARQ_STATE_MASK           0x03u
#define YM_HARQ_STATE_EMPTY          0u
#define YM_HARQ_STATE_VALID          1u
#define YM_HARQ_STATE_UPDATING       2u
#define YM_HARQ_HDR_NDI              (1u << 2)
#define YM_HARQ_HDR_BG2              (1u << 3)
#define YM_HARQ_HDR_COMPAND          (1u << 4)
#define YM_HARQ_HDR_RESERVED_MASK    0xE0u  /* nonzero forces a flush */

/* HARQ soft data geometry */
#define YM_HARQ_BEAT_BYTES           64u
#define YM_HARQ_COLS_BG1             66u
#define YM_HARQ_COLS_BG2             50u
#define YM_HARQ_COL_BEATS(zc, compand) \
  ((compand) ? ((5u * (zc) + 511u) / 512u) : (((zc) + 63u) / 64u))
#define YM_HARQ_BLOCK_BYTES(zc, compand, bg2) \
  (((bg2) ? YM_HARQ_COLS_BG2 : YM_HARQ_COLS_BG1) * \
   YM_HARQ_COL_BEATS(zc, compand) * YM_HARQ_BEAT_BYTES)
#define YM_HARQ_COL_OFFSET(r, c, zc, compand, bg2) \
  (YM_HARQ_HDR_BYTES + (r) * YM_HARQ_BLOCK_BYTES(zc, compand, bg2) + \
   (c) * YM_HARQ_COL_BEATS(zc, compand) * YM_HARQ_BEAT_BYTES)
#define YM_HARQ_BUFFER_BYTES(num_cb, zc, compand, bg2) \
  (YM_HARQ_HDR_BYTES + (num_cb) * YM_HARQ_BLOCK_BYTES(zc, compand, bg2))

#endif /* YM_REGS_H */
