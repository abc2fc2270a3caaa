/* Kladno-LDPC register map, descriptors and completion records */

#ifndef KL_REGS_H
#define KL_REGS_H

#include <stdint.h>

/* Global registers */
#define KL_ID                   0x000u
#define KL_BUILD                0x004u
#define KL_CTRL                 0x008u
#define KL_STATUS               0x00Cu
#define KL_IRQ_STATUS           0x010u
#define KL_IRQ_ENABLE           0x014u
#define KL_PROFILE_STATUS       0x018u
#define KL_BUILD_GF             0x01Cu
#define KL_CN_ACTIVE            0x020u
#define KL_VN_ACTIVE            0x024u
#define KL_SYN_ACTIVE           0x028u
#define KL_TABLE_LOADS          0x02Cu
#define KL_COUNTER_CLEAR        0x030u
#define KL_TABLE_WAIT           0x034u

#define KL_ID_VALUE             0x4B4C4450u

/* BUILD */
#define KL_BUILD_EDGES_SHIFT    0
#define KL_BUILD_EDGES_MASK     0x0000FFFFu
#define KL_BUILD_LANES_SHIFT    16
#define KL_BUILD_LANES_MASK     0x00FF0000u
#define KL_BUILD_MSG_W_SHIFT    24
#define KL_BUILD_MSG_W_MASK     0x0F000000u
#define KL_BUILD_VERSION_SHIFT  28
#define KL_BUILD_VERSION_MASK   0xF0000000u

/* BUILD_GF */
#define KL_BUILD_GF_M_MAX_SHIFT 0
#define KL_BUILD_GF_M_MAX_MASK  0x0000000Fu

/* CTRL */
#define KL_CTRL_HALT            (1u << 0)

/* STATUS */
#define KL_STATUS_IDLE          (1u << 0)
#define KL_STATUS_BUSY          (1u << 1)
#define KL_STATUS_QUIET         (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define KL_IRQ_RING_DONE(r)     (1u << (r))
#define KL_IRQ_RING_DONE_MASK   0x0000000Fu
#define KL_IRQ_RING_ERROR(r)    (1u << (4 + (r)))
#define KL_IRQ_RING_ERROR_MASK  0x000000F0u
#define KL_IRQ_IDLE             (1u << 8)
#define KL_IRQ_ALL              0x000001FFu

/* PROFILE_STATUS, one byte per slot */
#define KL_PROFILE_SHIFT(s)         (8 * (s))
#define KL_PROFILE_VALID            (1u << 0)
#define KL_PROFILE_LOAD_PENDING     (1u << 1)
#define KL_PROFILE_HELD_JOB         (1u << 2)
#define KL_PROFILE_GENERATION_SHIFT 4
#define KL_PROFILE_GENERATION_MASK  0xF0u
#define KL_PROFILE_FIELD(value, s)  (((value) >> KL_PROFILE_SHIFT(s)) & 0xFFu)

/* COUNTER_CLEAR */
#define KL_COUNTER_CLEAR_ALL    (1u << 0)

/* Ring registers, at KL_RING_BASE(r) plus the offsets below */
#define KL_RINGS                4
#define KL_RING_BASE(r)         (0x100u + 0x40u * (r))
#define KL_RING_CTRL            0x00u
#define KL_RING_STATUS          0x04u
#define KL_DESC_BASE            0x08u
#define KL_DESC_SIZE            0x0Cu
#define KL_DESC_PROD            0x10u
#define KL_DESC_CONS            0x14u
#define KL_CPL_BASE             0x18u
#define KL_CPL_SIZE             0x1Cu
#define KL_CPL_PROD             0x20u
#define KL_CPL_CONS             0x24u
#define KL_DROP_COUNT           0x28u
#define KL_DROP_COOKIE          0x2Cu
#define KL_RING_REG(r, offset)  (KL_RING_BASE(r) + (offset))

/* RING_CTRL */
#define KL_RING_CTRL_ENABLE     (1u << 0)
#define KL_RING_CTRL_ABORT      (1u << 1)

/* RING_STATUS */
#define KL_RING_STATUS_HALTED          (1u << 0)
#define KL_RING_STATUS_ABORTING        (1u << 1)
#define KL_RING_STATUS_CAUSE_SHIFT     8
#define KL_RING_STATUS_CAUSE_MASK      0x0000FF00u
#define KL_RING_STATUS_IN_FLIGHT_SHIFT 16
#define KL_RING_STATUS_IN_FLIGHT_MASK  0x00FF0000u

/* Base registers hold bits 31:4, the low four bits are ignored */
#define KL_BASE_MASK            0xFFFFFFF0u
#define KL_INDEX_MASK           0x0000FFFFu
#define KL_RING_SIZE_MIN        2u
#define KL_RING_SIZE_MAX        4096u

/* Status codes */
#define KL_ST_OK                0u
#define KL_ST_NOT_CONVERGED     1u
#define KL_ST_CRC_FAIL          2u
#define KL_ST_DESC_INVALID      3u
#define KL_ST_PROFILE_INVALID   4u
#define KL_ST_PROFILE_REFUSED   5u
#define KL_ST_DMA_READ_ERR      6u
#define KL_ST_DMA_WRITE_ERR     7u
#define KL_ST_DESC_FETCH_ERR    8u
#define KL_ST_ABORTED           9u

/* Opcodes */
#define KL_OP_DECODE            1u
#define KL_OP_ENCODE            2u
#define KL_OP_LOAD_PROFILE      3u

/* Descriptor, 32 bytes, little-endian words */
#define KL_DESC_BYTES           32u

#define KL_DESC_W0_OPCODE_SHIFT   0
#define KL_DESC_W0_OPCODE_MASK    0x000000FFu
#define KL_DESC_W0_SLOT_SHIFT     8
#define KL_DESC_W0_SLOT_MASK      0x00000300u
#define KL_DESC_W0_HARQ_IN        (1u << 16)
#define KL_DESC_W0_HARQ_OUT       (1u << 17)
#define KL_DESC_W0_MAX_ITER_SHIFT 24
#define KL_DESC_W0_MAX_ITER_MASK  0x3F000000u
#define KL_DESC_W2_E_SHIFT        0
#define KL_DESC_W2_E_MASK         0x0000FFFFu
#define KL_DESC_W2_K0_SHIFT       16
#define KL_DESC_W2_K0_MASK        0xFFFF0000u
#define KL_DESC_W3_S_SHIFT        0
#define KL_DESC_W3_S_MASK         0x0000FFFFu
#define KL_DESC_W3_P_SHIFT        16
#define KL_DESC_W3_P_MASK         0xFFFF0000u

#define KL_MAX_ITER_MIN         1u
#define KL_MAX_ITER_MAX         32u
#define KL_E_MAX                8192u

struct kl_desc {
  uint32_t control; /* OPCODE, SLOT, HARQ_IN, HARQ_OUT, MAX_ITER */
  uint32_t cookie;
  uint32_t e_k0;    /* E, K0 */
  uint32_t s_p;     /* S, P */
  uint32_t src;
  uint32_t dst;
  uint32_t harq;
  uint32_t reserved;
};

/* Completion record, 16 bytes, little-endian words */
#define KL_CPL_BYTES            16u

#define KL_CPL_W1_STATUS_SHIFT      0
#define KL_CPL_W1_STATUS_MASK       0x000000FFu
#define KL_CPL_W1_ITERATIONS_SHIFT  8
#define KL_CPL_W1_ITERATIONS_MASK   0x0000FF00u
#define KL_CPL_W1_OPCODE_SHIFT      16
#define KL_CPL_W1_OPCODE_MASK       0x00FF0000u
#define KL_CPL_W2_SYNDROME_SHIFT    0
#define KL_CPL_W2_SYNDROME_MASK     0x0000FFFFu
#define KL_CPL_W2_DESC_INDEX_SHIFT  16
#define KL_CPL_W2_DESC_INDEX_MASK   0xFFFF0000u
#define KL_CPL_W3_CRC_SHIFT         0
#define KL_CPL_W3_CRC_MASK          0x00FFFFFFu
#define KL_CPL_W3_CRC_CHECKED       (1u << 24)
#define KL_CPL_W3_CRC_OK            (1u << 25)

struct kl_cpl {
  uint32_t cookie;
  uint32_t status;   /* STATUS, ITERATIONS, OPCODE */
  uint32_t syndrome; /* SYNDROME_WEIGHT, DESC_INDEX */
  uint32_t crc;      /* CRC, CRC_CHECKED, CRC_OK */
};

/* Field access */
#define KL_GET(value, field)    (((value) & field##_MASK) >> field##_SHIFT)
#define KL_SET(field, value)    (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

#endif /* KL_REGS_H */
