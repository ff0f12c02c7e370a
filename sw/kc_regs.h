#ifndef KC_REGS_H
#define KC_REGS_H

#include <stdint.h>

/* global registers */
#define KC_ID                     0x000u
#define KC_INSTANCE               0x004u
#define KC_CONFIG                 0x008u
#define KC_IRQ_SUMMARY            0x00Cu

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

/* record word 0 */
#define KC_REC_PHASE              0x00000001u
#define KC_REC_STATUS_SHIFT       4
#define KC_REC_STATUS_MASK        0x00000070u
#define KC_REC_SAT                0x00000080u
#define KC_REC_FAIL_COL_SHIFT     8
#define KC_REC_FAIL_COL_MASK      0x00000F00u
#define KC_REC_PHASE_OF(w0)       ((w0) & KC_REC_PHASE)
#define KC_REC_STATUS_OF(w0)      (((w0) & KC_REC_STATUS_MASK) >> KC_REC_STATUS_SHIFT)
#define KC_REC_SAT_OF(w0)         (((w0) & KC_REC_SAT) != 0u)
#define KC_REC_FAIL_COL_OF(w0)    (((w0) & KC_REC_FAIL_COL_MASK) >> KC_REC_FAIL_COL_SHIFT)

/* record word 1 */
#define KC_REC_USER_TAG_MASK      0x0000FFFFu
#define KC_REC_USER_TAG_OF(w1)    ((w1) & KC_REC_USER_TAG_MASK)

/* record status */
#define KC_ST_DONE                0u
#define KC_ST_READ_ERR            2u
#define KC_ST_WRITE_ERR           3u
#define KC_ST_WINDOW_ERR          4u
#define KC_ST_BAD_DESC            5u

#endif
