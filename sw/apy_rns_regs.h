/* Apiary-RNS registers, descriptors, tables and completion records */
#ifndef APY_RNS_REGS_H
#define APY_RNS_REGS_H

#include <assert.h>
#include <stddef.h>
#include <stdint.h>

/* The rings and their registers are the engine's, so one driver serves both blocks */
#include "apy_regs.h"

/* Identification */
#define APY_RNS_ID_VALUE 0x41505253u
#define APY_RNS_VERSION_MAJOR 1u
#define APY_RNS_VERSION_MINOR 0u

/* CONFIG */
#define APY_RNS_CONFIG_MACS_SHIFT 0u
#define APY_RNS_CONFIG_MACS_MASK 0x0000003Fu

/* Limits */
#define APY_RNS_TILE_WORDS 64u
#define APY_RNS_MAX_TILES 1024u
#define APY_RNS_MAX_SOURCES 32u
#define APY_RNS_MAX_TARGETS 64u
#define APY_RNS_MAX_DIGITS 16u
#define APY_RNS_MAX_LIMBS 64u
#define APY_RNS_MAX_TABLE_ROWS 304u
#define APY_RNS_ADDR_ALIGN 256u

/* Operations */
enum apy_rns_op {
  APY_RNS_OP_BCONV = 1,
  APY_RNS_OP_KSIP = 2,
  APY_RNS_OP_LINCOMB = 3
};

/* Status codes beside the engine's */
#define APY_RNS_STATUS_TABLE_ERROR 5u

/* Operand group: limb m of polynomial j at base + j * poly_stride + m * limb_stride */
struct apy_rns_group {
  uint64_t base;
  uint32_t limb_stride;
  uint32_t poly_stride;
};

#define APY_RNS_GROUP_IN 0u
#define APY_RNS_GROUP_KEY 1u
#define APY_RNS_GROUP_OUT 2u

/* Descriptor, one submission queue entry, little-endian */
struct apy_rns_desc {
  uint32_t job_tag;
  uint32_t control;
  uint64_t table_addr;
  struct apy_rns_group group[3];
};

static_assert(sizeof(struct apy_rns_desc) == 64, "descriptor is 64 bytes");
static_assert(offsetof(struct apy_rns_desc, table_addr) == 8, "table address is word 2");
static_assert(offsetof(struct apy_rns_desc, group) == 16, "group 0 is word 4");

#define APY_RNS_DESC_OP_SHIFT 0u
#define APY_RNS_DESC_OP_MASK 0x0000000Fu
#define APY_RNS_DESC_FENCE (1u << 4)
#define APY_RNS_DESC_TILES_SHIFT 5u
#define APY_RNS_DESC_TILES_MASK 0x0000FFE0u
#define APY_RNS_DESC_TERMS_SHIFT 16u
#define APY_RNS_DESC_TERMS_MASK 0x003F0000u
#define APY_RNS_DESC_LIMBS_SHIFT 22u
#define APY_RNS_DESC_LIMBS_MASK 0x1FC00000u

/* Control word of a job of n coefficients; terms is S, D or the operand count, limbs T or E */
#define APY_RNS_CONTROL(op, fence, n, terms, limbs)                                       \
  (((uint32_t)(op) & APY_RNS_DESC_OP_MASK) | ((fence) ? APY_RNS_DESC_FENCE : 0u) |        \
   (((uint32_t)(n) / APY_RNS_TILE_WORDS << APY_RNS_DESC_TILES_SHIFT) & APY_RNS_DESC_TILES_MASK) | \
   (((uint32_t)(terms) << APY_RNS_DESC_TERMS_SHIFT) & APY_RNS_DESC_TERMS_MASK) |          \
   (((uint32_t)(limbs) << APY_RNS_DESC_LIMBS_SHIFT) & APY_RNS_DESC_LIMBS_MASK))

/* Table record, two to a 32-byte row */
struct apy_rns_record {
  uint32_t modulus;
  uint32_t modulus_inv; /* -modulus^-1 mod 2^32 */
  uint32_t constant[2];
};

static_assert(sizeof(struct apy_rns_record) == 16, "a record is 16 bytes");

#define APY_RNS_ROW_BYTES 32u
#define APY_RNS_RECORD_ROWS(records) (((uint32_t)(records) + 1u) / 2u)
#define APY_RNS_MATRIX_ROWS_PER_TARGET(sources) (((uint32_t)(sources) + 7u) / 8u)

/* Rows of a table: BCONV has S + T records and the matrix, KSIP and LINCOMB E records */
#define APY_RNS_BCONV_TABLE_ROWS(s, t) \
  (APY_RNS_RECORD_ROWS((s) + (t)) + (uint32_t)(t) * APY_RNS_MATRIX_ROWS_PER_TARGET(s))
#define APY_RNS_LIMB_TABLE_ROWS(e) APY_RNS_RECORD_ROWS(e)

/* Byte offset of w'_ij, source i and target j, in a BCONV table */
#define APY_RNS_BCONV_MATRIX_OFFSET(s, t, i, j)                                    \
  ((APY_RNS_RECORD_ROWS((s) + (t)) + (uint32_t)(j) * APY_RNS_MATRIX_ROWS_PER_TARGET(s)) * \
       APY_RNS_ROW_BYTES +                                                          \
   4u * (uint32_t)(i))

/* Completion record: the engine's struct apy_compl, with instruction, core and
   fault fields zero */

#endif
