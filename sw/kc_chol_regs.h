#ifndef KC_CHOL_REGS_H
#define KC_CHOL_REGS_H

#include "kc_regs.h"

#define KC_ID_VALUE               0x4B430100u
#define KC_CONFIG_DOT_UNITS_SHIFT 8
#define KC_CONFIG_DOT_UNITS_MASK  0x0000FF00u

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
#define KC_REC_LFRAC_SHIFT        16
#define KC_REC_LFRAC_MASK         0x001F0000u

#define KC_REC_LFRAC_OF(w0)       (((w0) & KC_REC_LFRAC_MASK) >> KC_REC_LFRAC_SHIFT)

/* record word 1 */
#define KC_REC_XFRAC_SHIFT        16
#define KC_REC_XFRAC_MASK         0x00FF0000u
#define KC_REC_XFRAC_OF(w1)       ((int8_t)(((w1) & KC_REC_XFRAC_MASK) >> KC_REC_XFRAC_SHIFT))
#define KC_MAX_RHS                4u

#define KC_ST_NOT_PD              1u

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
