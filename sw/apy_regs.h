/* Apiary-NTT registers, descriptors and completion records */
#ifndef APY_REGS_H
#define APY_REGS_H

#include <assert.h>
#include <stddef.h>
#include <stdint.h>

/* Identification */
#define APY_ID_VALUE 0x41504E54u
#define APY_VERSION_MAJOR 1u
#define APY_VERSION_MINOR 0u
#define APY_VERSION ((APY_VERSION_MAJOR << 4) | APY_VERSION_MINOR)

/* Fixed sizes */
#define APY_RINGS 8u
#define APY_MAX_CORES 16u
#define APY_MIN_LOG2N 6u
#define APY_MAX_LOG2N 12u
#define APY_PROG_MAX 256u
#define APY_KEY_LINES 4096u
#define APY_KEY_LINE_BYTES 64u
#define APY_SEED_ENTRIES 64u
#define APY_MIN_RING_SIZE 1u
#define APY_MAX_RING_SIZE 12u

/* Global registers */
#define APY_REG_ID 0x000u
#define APY_REG_CONFIG 0x004u
#define APY_REG_STATUS 0x008u
#define APY_REG_ERROR 0x00Cu
#define APY_REG_IRQ_STATUS 0x010u
#define APY_REG_IRQ_ENABLE 0x014u
#define APY_REG_RELEASE 0x018u
#define APY_REG_CORE_STATE(c) (0x300u + 4u * (uint32_t)(c))

/* Ring registers */
#define APY_RING_BASE(r) (0x100u + 0x40u * (uint32_t)(r))
#define APY_RING_SQ_BASE_LO 0x00u
#define APY_RING_SQ_BASE_HI 0x04u
#define APY_RING_CQ_BASE_LO 0x08u
#define APY_RING_CQ_BASE_HI 0x0Cu
#define APY_RING_SIZE 0x10u
#define APY_RING_CONTEXT 0x14u
#define APY_RING_CONTROL 0x18u
#define APY_RING_STATUS 0x1Cu
#define APY_RING_SQ_TAIL 0x20u
#define APY_RING_SQ_HEAD 0x24u
#define APY_RING_CQ_TAIL 0x28u
#define APY_RING_CQ_HEAD 0x2Cu
#define APY_RING_REG(r, reg) (APY_RING_BASE(r) + (reg))

/* CONFIG */
#define APY_CONFIG_CORES_SHIFT 0u
#define APY_CONFIG_CORES_MASK 0x0000001Fu
#define APY_CONFIG_LANES_SHIFT 8u
#define APY_CONFIG_LANES_MASK 0x00000F00u
#define APY_CONFIG_RINGS_SHIFT 16u
#define APY_CONFIG_RINGS_MASK 0x000F0000u
#define APY_CONFIG_VERSION_SHIFT 24u
#define APY_CONFIG_VERSION_MASK 0xFF000000u

/* STATUS */
#define APY_STATUS_RESET_SWEEP_BUSY (1u << 0)
#define APY_STATUS_RELEASE_BUSY (1u << 1)

/* ERROR, write one to clear */
#define APY_ERROR_RELEASE_REFUSED (1u << 0)

/* IRQ_STATUS and IRQ_ENABLE */
#define APY_IRQ_COMPLETION(r) (1u << (r))
#define APY_IRQ_RING_ERROR(r) (1u << (8u + (r)))
#define APY_IRQ_COMPLETION_MASK 0x000000FFu
#define APY_IRQ_RING_ERROR_MASK 0x0000FF00u

/* RELEASE */
#define APY_RELEASE_CTX_MASK 0x000000FFu

/* CORE_STATE */
#define APY_CORE_CURRENT_VALID (1u << 0)
#define APY_CORE_CURRENT_RING_SHIFT 1u
#define APY_CORE_CURRENT_RING_MASK 0x0000000Eu
#define APY_CORE_PENDING_VALID (1u << 4)
#define APY_CORE_PENDING_RING_SHIFT 5u
#define APY_CORE_PENDING_RING_MASK 0x000000E0u
#define APY_CORE_CURRENT_CTX_SHIFT 8u
#define APY_CORE_CURRENT_CTX_MASK 0x0000FF00u
#define APY_CORE_PENDING_CTX_SHIFT 16u
#define APY_CORE_PENDING_CTX_MASK 0x00FF0000u

/* Ring set-up fields */
#define APY_RING_SQ_BASE_LO_MASK 0xFFFFFFC0u
#define APY_RING_CQ_BASE_LO_MASK 0xFFFFFFE0u
#define APY_RING_SIZE_MASK 0x0000000Fu
#define APY_RING_CONTEXT_MASK 0x000000FFu
#define APY_RING_COUNT_MASK 0x0000FFFFu

/* Ring CONTROL */
#define APY_RING_CONTROL_ENABLE (1u << 0)
#define APY_RING_CONTROL_ABORT (1u << 1)

/* Ring STATUS, CONFIG_ERROR is write one to clear */
#define APY_RING_STATUS_ENABLED (1u << 0)
#define APY_RING_STATUS_IDLE (1u << 1)
#define APY_RING_STATUS_ERROR (1u << 2)
#define APY_RING_STATUS_CONFIG_ERROR (1u << 3)
#define APY_RING_STATUS_ABORTING (1u << 4)

/* Descriptor, one submission queue entry, little-endian */
struct apy_desc {
  uint32_t job_tag;
  uint32_t shape;
  uint64_t prog_addr;
  uint32_t q;
  uint32_t qinv;
  uint32_t scale;
  uint32_t reserved;
  uint64_t seed_addr;
  uint64_t buf_addr[3];
};

static_assert(sizeof(struct apy_desc) == 64, "descriptor is 64 bytes");
static_assert(offsetof(struct apy_desc, prog_addr) == 8, "program address is word 2");
static_assert(offsetof(struct apy_desc, q) == 16, "q is word 4");
static_assert(offsetof(struct apy_desc, seed_addr) == 32, "seed address is word 8");
static_assert(offsetof(struct apy_desc, buf_addr) == 40, "buffer 0 is word 10");

#define APY_DESC_LOG2N_SHIFT 0u
#define APY_DESC_LOG2N_MASK 0x0000000Fu
#define APY_DESC_LAYERS_SHIFT 8u
#define APY_DESC_LAYERS_MASK 0x00000F00u
#define APY_DESC_PROG_LEN_SHIFT 16u
#define APY_DESC_PROG_LEN_MASK 0x01FF0000u
#define APY_DESC_ADDR_ALIGN 32u

/* Completion record, one completion queue entry */
struct apy_compl {
  uint32_t job_tag;
  uint32_t info;
  uint32_t fault_count;
  uint32_t fault_line;
  uint32_t cycles;
  uint32_t reserved[3];
};

static_assert(sizeof(struct apy_compl) == 32, "completion record is 32 bytes");
static_assert(offsetof(struct apy_compl, cycles) == 16, "cycle count is word 4");

#define APY_COMPL_STATUS_SHIFT 0u
#define APY_COMPL_STATUS_MASK 0x000000FFu
#define APY_COMPL_INSTR_SHIFT 8u
#define APY_COMPL_INSTR_MASK 0x0000FF00u
#define APY_COMPL_CORE_SHIFT 16u
#define APY_COMPL_CORE_MASK 0x00FF0000u
#define APY_COMPL_PHASE (1u << 31)
#define APY_COMPL_FAULT_COUNT_MASK 0x0000FFFFu
#define APY_COMPL_FAULT_LINE_MASK 0x00000FFFu
#define APY_COMPL_FAULT_LINE_VALID (1u << 31)

/* Phase bit of the record written for completion count i */
#define APY_COMPL_PHASE_OF(i, size) ((((uint32_t)(i) >> (size)) & 1u) ? 0u : APY_COMPL_PHASE)

/* Twiddle seeds at the descriptor's seed address */
struct apy_seeds {
  uint32_t a[APY_SEED_ENTRIES];
  uint32_t b[APY_SEED_ENTRIES];
};

static_assert(sizeof(struct apy_seeds) == 512, "seed tables are 512 bytes");

/* Instruction word */
typedef uint64_t apy_instr_t;

#define APY_INSTR_OPCODE_SHIFT 0u
#define APY_INSTR_OPCODE_MASK 0x00000000000000FFull
#define APY_INSTR_D_SHIFT 8u
#define APY_INSTR_D_MASK 0x0000000000000300ull
#define APY_INSTR_A_SHIFT 10u
#define APY_INSTR_A_MASK 0x0000000000000C00ull
#define APY_INSTR_B_SHIFT 12u
#define APY_INSTR_B_MASK 0x0000000000003000ull
#define APY_INSTR_BUFFER_SHIFT 14u
#define APY_INSTR_BUFFER_MASK 0x000000000000C000ull
#define APY_INSTR_LINE_SHIFT 16u
#define APY_INSTR_LINE_MASK 0x000000000FFF0000ull
#define APY_INSTR_OFFSET_SHIFT 32u
#define APY_INSTR_OFFSET_MASK 0xFFFFFFFF00000000ull

#define APY_INSTR(op, d, a, b, buffer, line, offset)                        \
  ((apy_instr_t)(op) | ((apy_instr_t)(d) << APY_INSTR_D_SHIFT) |             \
   ((apy_instr_t)(a) << APY_INSTR_A_SHIFT) |                                 \
   ((apy_instr_t)(b) << APY_INSTR_B_SHIFT) |                                 \
   ((apy_instr_t)(buffer) << APY_INSTR_BUFFER_SHIFT) |                       \
   (((apy_instr_t)(line) << APY_INSTR_LINE_SHIFT) & APY_INSTR_LINE_MASK) |   \
   ((apy_instr_t)(uint32_t)(offset) << APY_INSTR_OFFSET_SHIFT))

enum apy_opcode {
  APY_OP_NTT = 0x01,
  APY_OP_INTT = 0x02,
  APY_OP_PMUL = 0x03,
  APY_OP_PADD = 0x04,
  APY_OP_PSUB = 0x05,
  APY_OP_BASEMUL = 0x06,
  APY_OP_HLOAD = 0x10,
  APY_OP_HSTORE = 0x11,
  APY_OP_KLOAD = 0x12,
  APY_OP_KSTORE = 0x13,
  APY_OP_KEYLOAD = 0x14,
  APY_OP_KEYSTORE = 0x15
};

enum apy_status {
  APY_STATUS_OK = 0,
  APY_STATUS_ILLEGAL = 1,
  APY_STATUS_DESC_ERROR = 2,
  APY_STATUS_BUS_ERROR = 3,
  APY_STATUS_ABORTED = 4
};

/* Alignment of host addresses used by instructions */
#define APY_HOST_ALIGN 32u
#define APY_KEY_HOST_ALIGN 64u

#endif
