#ifndef ULN_REGS_H
#define ULN_REGS_H

#include <stdint.h>

/* global registers */
#define ULN_REG_VERSION             0x0000u
#define ULN_REG_CAPABILITY          0x0004u
#define ULN_REG_CONTROL             0x0008u
#define ULN_REG_STATUS              0x000Cu
#define ULN_REG_GLOBAL_ERROR        0x0010u
#define ULN_REG_ARB_MODE            0x0014u
#define ULN_REG_ARB_WEIGHT_LO       0x0018u
#define ULN_REG_ARB_WEIGHT_HI       0x001Cu
#define ULN_REG_OFFSET_BG1          0x0020u
#define ULN_REG_OFFSET_BG2          0x0024u
#define ULN_REG_ABORT               0x0030u
#define ULN_REG_ABORT_STATUS        0x0034u
#define ULN_REG_IRQ_STATUS          0x0040u
#define ULN_REG_IRQ_ENABLE          0x0044u
#define ULN_REG_COAL_COUNT          0x0048u
#define ULN_REG_COAL_TIMER          0x004Cu
#define ULN_REG_IRQ_PENDING         0x0050u
#define ULN_REG_HARQ_BASE_LO        0x0060u
#define ULN_REG_HARQ_BASE_HI        0x0064u
#define ULN_REG_HARQ_STRIDE         0x0068u
#define ULN_REG_HARQ_INV_STATUS     0x006Cu
#define ULN_REG_HARQ_INV_CLEAR      0x0070u
#define ULN_REG_HARQ_FORMAT         0x0074u
#define ULN_REG_HARQ_INV_ENTRY(i)   (0x0080u + 4u * (i))
#define ULN_REG_PENDING_ABORT(i)    (0x00A0u + 4u * (i))

/* descriptor rings, one block of registers per queue */
#define ULN_NUM_QUEUES              8u
#define ULN_REG_RING(q)             (0x0100u + 0x20u * (q))
#define ULN_RING_BASE_LO            0x00u
#define ULN_RING_BASE_HI            0x04u
#define ULN_RING_SIZE               0x08u
#define ULN_RING_PROD               0x0Cu
#define ULN_RING_CONS               0x10u
#define ULN_RING_CTRL               0x14u
#define ULN_RING_STATUS             0x18u
#define ULN_RING_SEQ                0x1Cu

/* completion ring */
#define ULN_REG_CPL_BASE_LO         0x0200u
#define ULN_REG_CPL_BASE_HI         0x0204u
#define ULN_REG_CPL_SIZE            0x0208u
#define ULN_REG_CPL_PROD            0x020Cu
#define ULN_REG_CPL_CONS            0x0210u
#define ULN_REG_CPL_CTRL            0x0214u

#define ULN_VERSION_VALUE           0x00010000u

/* reset values other than zero */
#define ULN_STATUS_RESET            0x00000001u
#define ULN_ARB_WEIGHT_RESET        0x01010101u
#define ULN_OFFSET_BG1_RESET        0x00000302u
#define ULN_OFFSET_BG2_RESET        0x00000203u
#define ULN_COAL_COUNT_RESET        0x00000001u

/* address, size and index fields */
#define ULN_BASE_LO_MASK            0xFFFFFFC0u
#define ULN_CPL_BASE_LO_MASK        0xFFFFFFE0u
#define ULN_BASE_HI_MASK            0x0000FFFFu
#define ULN_HARQ_STRIDE_MASK        0xFFFFFFC0u
#define ULN_INDEX_MASK              0x0000FFFFu

/* CAPABILITY */
#define ULN_CAP_LANES_MASK          0x000003FFu
#define ULN_CAP_ENCODER             (1u << 12)
#define ULN_CAP_HARQ                (1u << 13)
#define ULN_CAP_RETRY               (1u << 14)
#define ULN_CAP_COMPAND             (1u << 15)
#define ULN_CAP_SLOTS_SHIFT         16
#define ULN_CAP_SLOTS_MASK          (0xFu << ULN_CAP_SLOTS_SHIFT)
#define ULN_CAP_CORES_SHIFT         20
#define ULN_CAP_CORES_MASK          (0xFu << ULN_CAP_CORES_SHIFT)

/* CONTROL */
#define ULN_CONTROL_ENABLE          (1u << 0)
#define ULN_CONTROL_QUIESCE         (1u << 1)

/* STATUS */
#define ULN_STATUS_IDLE             (1u << 0)
#define ULN_STATUS_QUIESCED         (1u << 1)

/* GLOBAL_ERROR, write one to clear */
#define ULN_GERR_CPL_WRITE          (1u << 0)
#define ULN_GERR_HARQ_INV_FULL      (1u << 1)
#define ULN_GERR_QUEUE_SHIFT        8
#define ULN_GERR_QUEUE_MASK         (0xFFu << ULN_GERR_QUEUE_SHIFT)

/* ARB_MODE and ARB_WEIGHT_LO and HI, one byte per queue */
#define ULN_ARB_STRICT_MASK         0xFFu
#define ULN_ARB_WEIGHT_MASK         0xFFu

/* OFFSET_BG1 and OFFSET_BG2 */
#define ULN_OFFSET_DEFAULT_SHIFT    0
#define ULN_OFFSET_RETRY_SHIFT      8
#define ULN_OFFSET_MASK             0x1Fu

/* ABORT, write only */
#define ULN_ABORT_QUEUE_SHIFT       0
#define ULN_ABORT_QUEUE_MASK        0x7u
#define ULN_ABORT_SEQ_SHIFT         16
#define ULN_ABORT_SEQ_MASK          0xFFFFu

/* ABORT_STATUS */
#define ULN_ABORT_OUTCOME_MASK      0x3u
#define ULN_ABORT_NONE              0u
#define ULN_ABORT_KILLED            1u
#define ULN_ABORT_PENDING           2u
#define ULN_ABORT_REFUSED           3u

/* IRQ_STATUS and IRQ_ENABLE */
#define ULN_IRQ_COMPLETION          (1u << 0)
#define ULN_IRQ_ERROR               (1u << 1)
#define ULN_IRQ_HARQ_INV_FULL       (1u << 2)

/* COAL_COUNT and IRQ_PENDING */
#define ULN_COAL_COUNT_MASK         0xFFFFu
#define ULN_IRQ_PENDING_MASK        0xFFFFu

/* HARQ_INV_STATUS, HARQ_INV_ENTRY and PENDING_ABORT */
#define ULN_HARQ_INV_COUNT_MASK     0xFu
#define ULN_HARQ_INV_FULL           (1u << 8)
#define ULN_HARQ_INV_ENTRIES        8u
#define ULN_ENTRY_VALID             (1u << 31)
#define ULN_HARQ_INV_PID_MASK       0xFFFFu
#define ULN_PENDING_ABORTS          4u
#define ULN_PENDING_QUEUE_SHIFT     0
#define ULN_PENDING_QUEUE_MASK      0x7u
#define ULN_PENDING_SEQ_SHIFT       16
#define ULN_PENDING_SEQ_MASK        0xFFFFu
#define ULN_PENDING_VALID           (1u << 15)

/* HARQ_FORMAT, soft-buffer format; a write of 3 is ignored */
#define ULN_HARQ_FORMAT_MASK        0x3u
#define ULN_HARQ_FORMAT_8BIT        0u
#define ULN_HARQ_FORMAT_6BIT        1u
#define ULN_HARQ_FORMAT_4BIT        2u

/* ring CTRL and STATUS */
#define ULN_RING_CTRL_ENABLE        (1u << 0)
#define ULN_RING_STATUS_FETCH_ERROR (1u << 0)

/* descriptor, 64 bytes */
#define ULN_DESC_BYTES              64u
#define ULN_OP_DECODE               1u
#define ULN_OP_ENCODE               2u

#define ULN_D0_OPCODE_SHIFT         0
#define ULN_D0_OPCODE_MASK          0xFu
#define ULN_D0_BG2                  (1u << 4)
#define ULN_D0_RV_SHIFT             6
#define ULN_D0_RV_MASK              0x3u
#define ULN_D0_QM_SHIFT             8
#define ULN_D0_QM_MASK              0xFu
#define ULN_D0_LAYERS_SHIFT         12
#define ULN_D0_LAYERS_MASK          0x3u
#define ULN_D0_EARLY_TERM           (1u << 16)
#define ULN_D0_RETRY                (1u << 17)
#define ULN_D0_CSI                  (1u << 18)
#define ULN_D0_HARQ                 (1u << 19)
#define ULN_D0_HARQ_FIRST           (1u << 20)
#define ULN_D0_REPORT               (1u << 21)
#define ULN_D0_OFFSET_OVERRIDE      (1u << 22)
#define ULN_D0_RETRY_OFFSET_OVERRIDE (1u << 23)
#define ULN_D0_LBRM                 (1u << 24)

#define ULN_D4_MAX_ITER_SHIFT       0
#define ULN_D4_MAX_ITER_MASK        0x3Fu
#define ULN_D4_OFFSET_SHIFT         8
#define ULN_D4_RETRY_OFFSET_SHIFT   16
#define ULN_D5_SCALE_SHIFT          0
#define ULN_D5_SCALE_MASK           0xFFFu
#define ULN_D5_HARQ_PID_SHIFT       16
#define ULN_D5_HARQ_PID_MASK        0xFFFFu

typedef struct {
  uint32_t control;      /* word 0 */
  uint32_t tag;          /* word 1 */
  uint32_t tbs;          /* word 2, A in bits */
  uint32_t g;            /* word 3, coded bits for the job */
  uint32_t iter_offset;  /* word 4 */
  uint32_t scale_pid;    /* word 5 */
  uint32_t tbs_lbrm;     /* word 6 */
  uint32_t reserved7;    /* word 7 */
  uint64_t in_addr;      /* LLRs for decode, payload for encode */
  uint64_t out_addr;     /* payload for decode, coded bits for encode */
  uint64_t csi_addr;
  uint64_t report_addr;
} uln_desc_t;

/* completion record, 32 bytes */
#define ULN_CPL_BYTES               32u
#define ULN_C1_QUEUE_SHIFT          0
#define ULN_C1_QUEUE_MASK           0x7u
#define ULN_C1_STATUS_SHIFT         8
#define ULN_C1_STATUS_MASK          0xFFu
#define ULN_C1_INDEX_SHIFT          16
#define ULN_C1_INDEX_MASK           0xFFFFu
#define ULN_C2_SEQ_SHIFT            0
#define ULN_C2_SEQ_MASK             0xFFFFu
#define ULN_C2_BLOCKS_SHIFT         16
#define ULN_C2_BLOCKS_MASK          0xFFu
#define ULN_C2_FAILED_SHIFT         24
#define ULN_C2_FAILED_MASK          0xFFu
#define ULN_C3_TB_CRC_OK            (1u << 0)
#define ULN_C3_HARQ_INVALID         (1u << 1)
#define ULN_C3_RETRY_USED           (1u << 2)
#define ULN_C3_ITER_MAX_SHIFT       8
#define ULN_C3_ITER_MAX_MASK        0xFFu

typedef struct {
  uint32_t tag;          /* word 0 */
  uint32_t queue_status; /* word 1 */
  uint32_t seq_blocks;   /* word 2 */
  uint32_t flags;        /* word 3 */
  uint32_t iter_total;   /* word 4 */
  uint32_t cycles;       /* word 5 */
  uint32_t reserved6;
  uint32_t reserved7;
} uln_cpl_t;

/* completion status codes */
#define ULN_ST_OK                   0x00u
#define ULN_ST_TB_CRC_FAIL          0x01u
#define ULN_ST_DESC_ERROR           0x10u
#define ULN_ST_UNSUPPORTED          0x11u
#define ULN_ST_BUS_ERROR            0x20u
#define ULN_ST_ABORTED              0x21u
#define ULN_ST_HARQ_INVALID         0x30u

/* per-block report word */
#define ULN_REPORT_BYTES            4u
#define ULN_R_ITER_MASK             0x3Fu
#define ULN_R_SYNDROME_OK           (1u << 8)
#define ULN_R_CRC_OK                (1u << 9)
#define ULN_R_RETRIED               (1u << 10)

#endif
