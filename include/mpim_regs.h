#ifndef MPIM_REGS_H
#define MPIM_REGS_H

#include <stdint.h>

/* apb register offsets */
#define MPIM_REG_ID                 0x000u
#define MPIM_REG_BUILD              0x004u
#define MPIM_REG_STATUS             0x008u
#define MPIM_REG_CONTROL            0x00Cu
#define MPIM_REG_CTX_ENABLE         0x010u
#define MPIM_REG_ENGINE_READ_TAGS   0x014u
#define MPIM_REG_RING_BASE          0x020u
#define MPIM_REG_RING_SIZE          0x024u
#define MPIM_REG_RING_PRODUCER      0x028u
#define MPIM_REG_RING_CONSUMER      0x02Cu
#define MPIM_REG_IRQ_STATUS         0x030u
#define MPIM_REG_IRQ_ENABLE         0x034u

#define MPIM_ID_VALUE               0x4D50494Du

/* build */
#define MPIM_BUILD_VERSION_MASK     0x000000FFu
#define MPIM_BUILD_FP_ENABLE        (1u << 8)
#define MPIM_BUILD_PORTS_SHIFT      16
#define MPIM_BUILD_PORTS_MASK       0x00FF0000u
#define MPIM_BUILD_DEPTH_SHIFT      24
#define MPIM_BUILD_DEPTH_MASK       0xFF000000u

/* status and control */
#define MPIM_STATUS_HALTED          (1u << 0)
#define MPIM_STATUS_BUSY            (1u << 1)
#define MPIM_STATUS_FREE_SHIFT      8
#define MPIM_STATUS_FREE_MASK       0x00003F00u
#define MPIM_CONTROL_HALT_CLEAR     (1u << 0)
#define MPIM_CONTROL_COUNTER_CLEAR  (1u << 1)

/* engine read tags per vault port, 1 to 32 */
#define MPIM_ENGINE_READ_TAGS_MASK  0x0000003Fu
#define MPIM_ENGINE_READ_TAGS_MAX   32u
#define MPIM_ENGINE_READ_TAGS_RESET 15u

/* ring */
#define MPIM_RING_SIZE_MASK         0x0000001Fu
#define MPIM_RING_SIZE_MAX          16u

/* interrupt causes, for IRQ_STATUS and IRQ_ENABLE */
#define MPIM_IRQ_COMPLETION         (1u << 0)
#define MPIM_IRQ_FAULT              (1u << 1)
#define MPIM_IRQ_WRITE_ERROR        (1u << 2)
#define MPIM_IRQ_REFUSED            (1u << 3)

/* 64-bit counters, low word first; reading the low word captures the high word */
#define MPIM_CNT_BUSY_CYCLES        0x040u
#define MPIM_CNT_LANES_ACTIVE       0x048u
#define MPIM_CNT_FETCH_TAG_STALL    0x050u
#define MPIM_CNT_FETCH_SLOT_STALL   0x058u
#define MPIM_CNT_LANES_OPERAND_WAIT 0x060u
#define MPIM_CNT_WB_STALL           0x068u
#define MPIM_CNT_RING_WAIT          0x070u
#define MPIM_CNT_HOST_HELD_CYCLES   0x078u
#define MPIM_CNT_COMMANDS_COMPLETED 0x080u
#define MPIM_CNT_FAULTS             0x088u
#define MPIM_CNT_CANCELLED          0x090u
#define MPIM_CNT_REFUSED            0x098u
#define MPIM_CNT_WRITE_ERRORS       0x0A0u
#define MPIM_CNT_HOST_HELD          0x0A8u

/* region table */
#define MPIM_REGIONS                64u
#define MPIM_REGION_BASE(n)         (0x400u + 16u * (n))
#define MPIM_REGION_LIMIT(n)        (0x404u + 16u * (n))
#define MPIM_REGION_CTRL(n)         (0x408u + 16u * (n))
#define MPIM_REGION_VALID           (1u << 0)
#define MPIM_REGION_READ            (1u << 1)
#define MPIM_REGION_WRITE           (1u << 2)
#define MPIM_REGION_CTX_SHIFT       16

/* opcodes */
#define MPIM_OP_COPY    0x01u
#define MPIM_OP_FILL    0x02u
#define MPIM_OP_ADD     0x10u
#define MPIM_OP_SUB     0x11u
#define MPIM_OP_MIN     0x12u
#define MPIM_OP_MAX     0x13u
#define MPIM_OP_AND     0x14u
#define MPIM_OP_OR      0x15u
#define MPIM_OP_XOR     0x16u
#define MPIM_OP_SLL     0x17u
#define MPIM_OP_SRL     0x18u
#define MPIM_OP_SRA     0x19u
#define MPIM_OP_CMPSEL  0x1Au
#define MPIM_OP_FADD    0x20u
#define MPIM_OP_FSUB    0x21u
#define MPIM_OP_FMUL    0x22u
#define MPIM_OP_FMA     0x23u

/* element types */
#define MPIM_TYPE_I32   0u
#define MPIM_TYPE_U32   1u
#define MPIM_TYPE_I64   2u
#define MPIM_TYPE_U64   3u
#define MPIM_TYPE_F32   4u
#define MPIM_TYPE_F64   5u

/* cmpsel conditions */
#define MPIM_COND_EQ    0u
#define MPIM_COND_NE    1u
#define MPIM_COND_LT    2u
#define MPIM_COND_LE    3u
#define MPIM_COND_GT    4u
#define MPIM_COND_GE    5u

/* record statuses */
#define MPIM_STATUS_OK                0x0u
#define MPIM_STATUS_WRITE_ERROR       0x1u
#define MPIM_STATUS_CANCELLED         0x2u
#define MPIM_STATUS_CONTEXT_DISABLED  0x3u
#define MPIM_STATUS_INVALID           0x8u
#define MPIM_STATUS_UNSUPPORTED       0x9u
#define MPIM_STATUS_REGION_FAULT      0xAu
#define MPIM_STATUS_READ_ERROR        0xBu

#define MPIM_OPERAND_A     0u
#define MPIM_OPERAND_B     1u
#define MPIM_OPERAND_DST   2u
#define MPIM_OPERAND_NONE  3u

#define MPIM_APERTURE_SIZE 4096u

/* 64-byte descriptor, written as one full-strobe beat to the aperture */
struct mpim_descriptor {
  uint8_t opcode;
  uint8_t type_cond_bscalar;  /* [3:0] type, [6:4] cond, [7] b_scalar */
  uint16_t ctx;               /* [3:0] context, rest reserved */
  uint16_t sw_tag;
  uint16_t reserved_6;
  uint32_t length;
  uint32_t reserved_12;
  uint64_t src_a;
  uint64_t src_b;
  uint64_t dst;
  uint64_t scalar;
  uint64_t reserved_48[2];
};

/* 32-byte completion record */
struct mpim_record {
  uint32_t seq;
  uint16_t sw_tag;
  uint8_t ctx_status;         /* [3:0] context, [7:4] status */
  uint8_t flags_operand;      /* [0] NX, [1] UF, [2] OF, [3] NV, [5:4] fault operand */
  uint64_t fault_addr;        /* bits [39:0] */
  uint64_t reserved_16[2];
};

#define MPIM_DESC_TYPE(t)      ((uint8_t)((t) & 0xFu))
#define MPIM_DESC_COND(c)      ((uint8_t)(((c) & 0x7u) << 4))
#define MPIM_DESC_BSCALAR      ((uint8_t)0x80u)

_Static_assert(sizeof(struct mpim_descriptor) == 64, "descriptor size");
_Static_assert(sizeof(struct mpim_record) == 32, "record size");

#endif
