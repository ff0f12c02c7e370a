#ifndef KC_QR_REGS_H
#define KC_QR_REGS_H

#include "kc_regs.h"

#define KC_QR_ID_VALUE            0x4B510100u
#define KC_QR_CONFIG_LANES_SHIFT  8
#define KC_QR_CONFIG_LANES_MASK   0x0000FF00u

/* descriptor word 0 */
#define KC_QR_DESC_OPCODE_SHIFT   0
#define KC_QR_DESC_OPCODE_MASK    0x0000000Fu
#define KC_QR_DESC_ROWS_SHIFT     8
#define KC_QR_DESC_ROWS_MASK      0x00007F00u
#define KC_QR_DESC_COLS_SHIFT     16
#define KC_QR_DESC_COLS_MASK      0x000F0000u

#define KC_QR_OP_FACTOR           0u
#define KC_QR_OP_SOLVE            1u
#define KC_QR_MAX_ROWS            64u
#define KC_QR_MAX_COLS            8u

#define KC_QR_DESC_WORD0(op, m, n)                                         \
  ((((uint32_t)(op) << KC_QR_DESC_OPCODE_SHIFT) & KC_QR_DESC_OPCODE_MASK) | \
   (((uint32_t)(m) << KC_QR_DESC_ROWS_SHIFT) & KC_QR_DESC_ROWS_MASK) |      \
   (((uint32_t)(n) << KC_QR_DESC_COLS_SHIFT) & KC_QR_DESC_COLS_MASK))

/* descriptor words 1 to 4, words 5 to 7 are ignored */
#define KC_QR_DESC_USER_TAG_MASK  0x0000FFFFu
#define KC_QR_DESC_W_CTRL         0
#define KC_QR_DESC_W_USER_TAG     1
#define KC_QR_DESC_W_A_ADDR       2
#define KC_QR_DESC_W_R_ADDR       3
#define KC_QR_DESC_W_X_ADDR       4

/* record word 0 */
#define KC_QR_REC_R_EXP_SHIFT     16
#define KC_QR_REC_R_EXP_MASK      0x00FF0000u
#define KC_QR_REC_X_EXP_SHIFT     24
#define KC_QR_REC_X_EXP_MASK      0xFF000000u
#define KC_QR_REC_R_EXP_OF(w0)    ((int8_t)(((w0) & KC_QR_REC_R_EXP_MASK) >> KC_QR_REC_R_EXP_SHIFT))
#define KC_QR_REC_X_EXP_OF(w0)    ((int8_t)(((w0) & KC_QR_REC_X_EXP_MASK) >> KC_QR_REC_X_EXP_SHIFT))

/* record word 1 */
#define KC_QR_REC_RESIDUAL_SHIFT  16
#define KC_QR_REC_RESIDUAL_MASK   0xFFFF0000u
#define KC_QR_REC_RESIDUAL_OF(w1) ((int16_t)(((w1) & KC_QR_REC_RESIDUAL_MASK) >> KC_QR_REC_RESIDUAL_SHIFT))

#define KC_QR_ST_RANK_DEF         1u

/* memory layout, one 32-byte beat per row of [A | b] and of R */
#define KC_QR_ROW_BYTES           32u
#define KC_QR_B_ELEMENT           15u
#define KC_QR_Z_ELEMENT           15u

#endif
