#ifndef KC_CHOL_REGS_H
#define KC_CHOL_REGS_H

#include <stdint.h>

/* global registers */
#define KC_ID                     0x000u
#define KC_INSTANCE               0x004u
#define KC_CONFIG                 0x008u
#define KC_IRQ_SUMMARY            0x00Cu

#define KC_ID_VALUE               0x4B430100u
#define KC_ID_MINOR_SHIFT         0
#define KC_ID_MINOR_MASK          0x000000FFu
#define KC_ID_MAJOR_SHIFT         8
#define KC_ID_MAJOR_MASK          0x0000FF00u
#define KC_ID_BLOCK_SHIFT         16
#define KC_ID_BLOCK_MASK          0xFFFF0000u

#define KC_INSTANCE_ID_SHIFT      0
#define KC_INSTANCE_ID_MASK       0x000000FFu

#define KC_CONFIG_SLOTS_SHIFT     0
#define KC_CONFIG_SLOTS_MASK      0x000000FFu
#define KC_CONFIG_DOT_UNITS_SHIFT 8
#define KC_CONFIG_DOT_UNITS_MASK  0x0000FF00u
#define KC_CONFIG_TAGS_SHIFT      16
#define KC_CONFIG_TAGS_MASK       0x00FF0000u
#define KC_CONFIG_CLIENTS_SHIFT   24
#define KC_CONFIG_CLIENTS_MASK    0xFF000000u

#define KC_IRQ_SUMMARY_MASK       0x0000000Fu

/* client register blocks */
#define KC_NUM_CLIENTS            4u
#define KC_CLIENT_BASE            0x100u
#define KC_CLIENT_STRIDE          0x040u
#define KC_CLIENT_REG(c, off)     (KC_CLIENT_BASE + KC_CLIENT_STRIDE * (c) + (off))

#define KC_CTRL                   0x00u
#define KC_STATUS                 0x04u
#define KC_RING_BASE              0x08u
#define KC_RING_SIZE              0x0Cu
#define KC_HEAD                   0x10u
#define KC_TAIL                   0x14u
#define KC_WIN_BASE               0x18u
#define KC_WIN_LIMIT              0x1Cu
#define KC_WEIGHT                 0x20u
#define KC_EPSILON                0x24u
#define KC_IRQ_STATUS             0x28u
#define KC_IRQ_ENABLE             0x2Cu
#define KC_FAIL_INDEX             0x30u

/* CTRL */
#define KC_CTRL_ENABLE            0x00000001u

/* STATUS */
#define KC_STATUS_ENABLED         0x00000001u
#define KC_STATUS_DRAINED         0x00000002u
#define KC_STATUS_HALTED          0x00000004u
#define KC_STATUS_HALT_CAUSE_SHIFT 4
#define KC_STATUS_HALT_CAUSE_MASK 0x00000030u

#define KC_HALT_NONE              0u
#define KC_HALT_FETCH_ERR         1u
#define KC_HALT_RECORD_ERR        2u
#define KC_HALT_RING_WINDOW       3u

/* ring and window */
#define KC_ADDR_ALIGN_MASK        0xFFFFFFE0u
#define KC_RING_SIZE_MASK         0x00001FFFu
#define KC_RING_SIZE_MIN          2u
#define KC_RING_SIZE_MAX          4096u
#define KC_RING_INDEX_MASK        0x00000FFFu
#define KC_ENTRY_BYTES            32u

/* WEIGHT and EPSILON */
#define KC_WEIGHT_MASK            0x0000000Fu
#define KC_WEIGHT_MIN             1u
#define KC_WEIGHT_MAX             15u
#define KC_EPSILON_MASK           0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define KC_IRQ_DONE               0x00000001u
#define KC_IRQ_ERROR              0x00000002u
#define KC_IRQ_DRAINED            0x00000004u
#define KC_IRQ_MASK               0x00000007u

/* descriptor word 0 */
#define KC_DESC_OPCODE_SHIFT      0
#define KC_DESC_OPCODE_MASK       0x0000000Fu
#define KC_DESC_ORDER_SHIFT       8
#define KC_DESC_ORDER_MASK        0x00001F00u
#define KC_DESC_AFRAC_SHIFT       16
#define KC_DESC_AFRAC_MASK        0x000F0000u
#define KC_DESC_NRHS_SHIFT        20
#define KC_DESC_NRHS_MASK         0x00700000u
#define KC_DESC_BFRAC_SHIFT       24
#define KC_DESC_BFRAC_MASK        0x0F000000u

#define KC_OP_FACTOR              0u
#define KC_OP_SOLVE               1u

#define KC_DESC_WORD0(op, n, afrac, nrhs, bfrac)                             \
  ((((uint32_t)(op) << KC_DESC_OPCODE_SHIFT) & KC_DESC_OPCODE_MASK) |       \
   (((uint32_t)(n) << KC_DESC_ORDER_SHIFT) & KC_DESC_ORDER_MASK) |          \
   (((uint32_t)(afrac) << KC_DESC_AFRAC_SHIFT) & KC_DESC_AFRAC_MASK) |      \
   (((uint32_t)(nrhs) << KC_DESC_NRHS_SHIFT) & KC_DESC_NRHS_MASK) |         \
   (((uint32_t)(bfrac) << KC_DESC_BFRAC_SHIFT) & KC_DESC_BFRAC_MASK))

/* descriptor words 1 to 4, words 5 to 7 are ignored */
#define KC_DESC_USER_TAG_MASK     0x0000FFFFu
#define KC_DESC_W_CTRL            0
#define KC_DESC_W_USER_TAG        1
#define KC_DESC_W_A_ADDR          2
#define KC_DESC_W_L_ADDR          3
#define KC_DESC_W_B_ADDR          4
#define KC_DESC_WORDS             8

/* record word 0 */
#define KC_REC_PHASE              0x00000001u
#define KC_REC_STATUS_SHIFT       4
#define KC_REC_STATUS_MASK        0x00000070u
#define KC_REC_SAT                0x00000080u
#define KC_REC_FAIL_COL_SHIFT     8
#define KC_REC_FAIL_COL_MASK      0x00000F00u
#define KC_REC_LFRAC_SHIFT        16
#define KC_REC_LFRAC_MASK         0x001F0000u

#define KC_REC_PHASE_OF(w0)       ((w0) & KC_REC_PHASE)
#define KC_REC_STATUS_OF(w0)      (((w0) & KC_REC_STATUS_MASK) >> KC_REC_STATUS_SHIFT)
#define KC_REC_SAT_OF(w0)         (((w0) & KC_REC_SAT) != 0u)
#define KC_REC_FAIL_COL_OF(w0)    (((w0) & KC_REC_FAIL_COL_MASK) >> KC_REC_FAIL_COL_SHIFT)
#define KC_REC_LFRAC_OF(w0)       (((w0) & KC_REC_LFRAC_MASK) >> KC_REC_LFRAC_SHIFT)

/* record word 1 */
#define KC_REC_USER_TAG_MASK      0x0000FFFFu
#define KC_REC_USER_TAG_OF(w1)    ((w1) & KC_REC_USER_TAG_MASK)
#define KC_REC_XFRAC_SHIFT        16
#define KC_REC_XFRAC_MASK         0x00FF0000u
#define KC_REC_XFRAC_OF(w1)       ((int8_t)(((w1) & KC_REC_XFRAC_MASK) >> KC_REC_XFRAC_SHIFT))
#define KC_MAX_RHS                4u

#define KC_ST_DONE                0u
#define KC_ST_NOT_PD              1u
#define KC_ST_READ_ERR            2u
#define KC_ST_WRITE_ERR           3u
#define KC_ST_WINDOW_ERR          4u
#define KC_ST_BAD_DESC            5u

/* memory layout, R is n(n+1) rounded up to 32 bytes */
#define KC_A_BYTES(n)             ((uint32_t)(n) * ((uint32_t)(n) + 1u))
#define KC_RECIP_OFFSET(n)        ((KC_A_BYTES(n) + 31u) & ~31u)
#define KC_L_BYTES(n)             (KC_RECIP_OFFSET(n) + 4u * (uint32_t)(n))

/* reciprocal word */
#define KC_RECIP_VALUE_MASK       0x0003FFFFu
#define KC_RECIP_EXP_SHIFT        24
#define KC_RECIP_EXP_MASK         0xFF000000u
#define KC_RECIP_EXP_OF(w)        ((int8_t)(((w) & KC_RECIP_EXP_MASK) >> KC_RECIP_EXP_SHIFT))

#endif
