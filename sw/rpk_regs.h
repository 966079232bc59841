#ifndef RPK_REGS_H
#define RPK_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define RPK_ID                      0x000u
#define RPK_CAPS                    0x004u
#define RPK_STATUS                  0x008u
#define RPK_IRQ_SUMMARY             0x00Cu
#define RPK_ENTROPY_TIMEOUT         0x010u

#define RPK_ID_VALUE                0x52504B01u

#define RPK_CAPS_RINGS_SHIFT        0u
#define RPK_CAPS_RINGS_MASK         0x0000000Fu
#define RPK_CAPS_SLOTS_SHIFT        4u
#define RPK_CAPS_SLOTS_MASK         0x000000F0u
#define RPK_CAPS_MAX_BITS_SHIFT     8u
#define RPK_CAPS_MAX_BITS_MASK      0x001FFF00u

#define RPK_STATUS_SWEEP            0x00000001u
#define RPK_STATUS_BUSY             0x00000002u
#define RPK_STATUS_RING_SHIFT       2u
#define RPK_STATUS_RING_MASK        0x0000000Cu

#define RPK_ENTROPY_TIMEOUT_FOREVER 0u

/* RING REGISTERS */
#define RPK_NUM_RINGS               4u
#define RPK_RING_BASE(r)            (0x100u + 0x40u * (uint32_t)(r))

#define RPK_RING_DESC_BASE_LO       0x00u
#define RPK_RING_DESC_BASE_HI       0x04u
#define RPK_RING_CPL_BASE_LO        0x08u
#define RPK_RING_CPL_BASE_HI        0x0Cu
#define RPK_RING_SIZE               0x10u
#define RPK_RING_CTRL               0x14u
#define RPK_RING_PROD               0x18u
#define RPK_RING_CONS               0x1Cu
#define RPK_RING_IRQ_STATUS         0x20u
#define RPK_RING_IRQ_ENABLE         0x24u
#define RPK_RING_ABORT              0x28u
#define RPK_RING_STATUS             0x2Cu

#define RPK_RING_REG(r, off)        (RPK_RING_BASE(r) + (off))

#define RPK_DESC_BASE_LO_MASK       0xFFFFFFC0u
#define RPK_CPL_BASE_LO_MASK        0xFFFFFFF0u
#define RPK_BASE_HI_MASK            0x000000FFu

#define RPK_SIZE_MASK               0x0000000Fu
#define RPK_SIZE_MIN                2u
#define RPK_SIZE_MAX                10u
#define RPK_SIZE_RESET              2u

#define RPK_CTRL_ENABLE             0x00000001u
#define RPK_CTRL_SECURE             0x00000002u

#define RPK_INDEX_MASK              0x000003FFu

#define RPK_IRQ_DONE                0x00000001u
#define RPK_IRQ_ERROR               0x00000002u

#define RPK_ABORT_GO                0x00000001u

#define RPK_RING_STATUS_ACTIVE      0x00000001u
#define RPK_RING_STATUS_HALTED      0x00000002u
#define RPK_RING_STATUS_PHASE       0x00000004u

/* OPCODES */
#define RPK_OP_MODMUL               0x01u
#define RPK_OP_MODEXP_PUB           0x02u
#define RPK_OP_MODEXP_SEC           0x03u
#define RPK_OP_RSA_CRT_PRIV         0x04u
#define RPK_OP_MODINV               0x05u
#define RPK_OP_KEY_LOAD             0x06u
#define RPK_OP_ZEROIZE              0x07u

/* FLAGS */
#define RPK_FLAG_BLIND              0x01u
#define RPK_FLAG_VERIFY             0x02u
#define RPK_FLAG_SLOT_EXP           0x04u
#define RPK_FLAG_ALL                0x08u
#define RPK_FLAG_KEY_EXP            0x10u
#define RPK_FLAG_PRIME              0x20u
#define RPK_FLAGS_RESERVED          0xC0u

/* STATUS CODES */
#define RPK_ST_OK                   0x00u
#define RPK_ST_BAD_OPCODE           0x01u
#define RPK_ST_BAD_SIZE             0x02u
#define RPK_ST_BAD_ADDRESS          0x03u
#define RPK_ST_PRIVILEGE            0x04u
#define RPK_ST_SLOT_EMPTY           0x05u
#define RPK_ST_SLOT_MISMATCH        0x06u
#define RPK_ST_BAD_FLAGS            0x07u
#define RPK_ST_UNSUPPORTED          0x08u
#define RPK_ST_EVEN_MODULUS         0x10u
#define RPK_ST_MODULUS_LENGTH       0x11u
#define RPK_ST_OPERAND_RANGE        0x12u
#define RPK_ST_NOT_INVERTIBLE       0x13u
#define RPK_ST_VERIFY_FAULT         0x14u
#define RPK_ST_KEY_FORMAT           0x15u
#define RPK_ST_ENTROPY_TIMEOUT      0x16u
#define RPK_ST_BUS_ERROR            0x20u
#define RPK_ST_ABORTED              0x21u

/* KEY SLOTS */
#define RPK_NUM_SLOTS               8u
#define RPK_RSA_MIN_BITS            128u

/* Slot header word, written by KEY_LOAD. Software never reads it. */
#define RPK_SLOT_KIND_SHIFT         0u
#define RPK_SLOT_KIND_MASK          0x0000000000000003ull
#define RPK_SLOT_KIND_RSA           1u
#define RPK_SLOT_KIND_EXP           2u
#define RPK_SLOT_PRIME              0x0000000000000100ull
#define RPK_SLOT_WORDS_SHIFT        16u
#define RPK_SLOT_WORDS_MASK         0x00000000007F0000ull
#define RPK_SLOT_EBITS_SHIFT        32u
#define RPK_SLOT_EBITS_MASK         0x0000007F00000000ull

/* AXI RESPONSES IN A RECORD */
#define RPK_RESP_SLVERR             2u
#define RPK_RESP_DECERR             3u

/* LIMITS */
#define RPK_MIN_BITS                2u
#define RPK_MAX_BITS                4096u
#define RPK_MAX_EBITS               4096u
#define RPK_ADDR_BITS               40u
#define RPK_DESC_BYTES              64u
#define RPK_RECORD_BYTES            16u

/* DESCRIPTOR WORD 0 */
#define RPK_DESC_OPCODE_SHIFT       0u
#define RPK_DESC_OPCODE_MASK        0x00000000000000FFull
#define RPK_DESC_FLAGS_SHIFT        8u
#define RPK_DESC_FLAGS_MASK         0x000000000000FF00ull
#define RPK_DESC_SLOT_SHIFT         16u
#define RPK_DESC_SLOT_MASK          0x0000000000070000ull
#define RPK_DESC_BITS_SHIFT         32u
#define RPK_DESC_BITS_MASK          0x00001FFF00000000ull
#define RPK_DESC_EBITS_SHIFT        48u
#define RPK_DESC_EBITS_MASK         0x1FFF000000000000ull

/* DESCRIPTOR WORD 1 */
#define RPK_DESC_LEN_A_SHIFT        0u
#define RPK_DESC_LEN_B_SHIFT        16u
#define RPK_DESC_LEN_N_SHIFT        32u
#define RPK_DESC_LEN_OUT_SHIFT      48u
#define RPK_DESC_LEN_MASK           0xFFFFull

/* RECORD WORD 0 */
#define RPK_REC_STATUS_SHIFT        0u
#define RPK_REC_STATUS_MASK         0x00000000000000FFull
#define RPK_REC_PHASE               0x0000000000000100ull
#define RPK_REC_BUS_WRITE           0x0000000000000200ull
#define RPK_REC_BUS_RESP_SHIFT      10u
#define RPK_REC_BUS_RESP_MASK       0x0000000000000C00ull
#define RPK_REC_INDEX_SHIFT         16u
#define RPK_REC_INDEX_MASK          0x0000000003FF0000ull
#define RPK_REC_CYCLES_SHIFT        32u
#define RPK_REC_CYCLES_MASK         0xFFFFFFFF00000000ull

/* RECORD WORD 1 */
#define RPK_REC_PRODUCTS0_SHIFT     0u
#define RPK_REC_PRODUCTS1_SHIFT     32u
#define RPK_REC_PRODUCTS_MASK       0xFFFFFFFFull

/*
 * These layouts match the descriptor and record in memory on a little-endian
 * processor. Every field is naturally aligned, so neither struct has padding.
 */
typedef struct {
    uint8_t  opcode;
    uint8_t  flags;
    uint8_t  slot;        /* bits 2:0 */
    uint8_t  reserved0;
    uint16_t bits;        /* bits 12:0 */
    uint16_t ebits;       /* bits 12:0 */
    uint16_t len_a;
    uint16_t len_b;
    uint16_t len_n;
    uint16_t len_out;
    uint64_t addr_a;
    uint64_t addr_b;
    uint64_t addr_n;
    uint64_t addr_out;
    uint64_t reserved6;
    uint64_t reserved7;
} rpk_desc_t;

typedef struct {
    uint8_t  status;
    uint8_t  info;        /* [0] phase, [1] bus_write, [3:2] bus_resp */
    uint16_t index;       /* bits 9:0 */
    uint32_t cycles;
    uint32_t products0;
    uint32_t products1;
} rpk_record_t;

#define RPK_REC_INFO_PHASE          0x01u
#define RPK_REC_INFO_BUS_WRITE      0x02u
#define RPK_REC_INFO_BUS_RESP_SHIFT 2u
#define RPK_REC_INFO_BUS_RESP_MASK  0x0Cu

typedef char rpk_desc_size_check[(sizeof(rpk_desc_t) == RPK_DESC_BYTES) ? 1 : -1];
typedef char rpk_record_size_check[(sizeof(rpk_record_t) == RPK_RECORD_BYTES) ? 1 : -1];

#endif /* RPK_REGS_H */
