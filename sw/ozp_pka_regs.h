#ifndef OZP_PKA_REGS_H
#define OZP_PKA_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define OZP_REG_ID               0x000u
#define OZP_REG_CONFIG           0x004u
#define OZP_REG_CTRL             0x008u
#define OZP_REG_STATUS           0x00Cu
#define OZP_REG_INT_STATUS       0x010u
#define OZP_REG_INT_ENABLE       0x014u
#define OZP_REG_WD_ALLOW         0x018u
#define OZP_REG_VERSION          0x01Cu
#define OZP_REG_CYCLE_LO         0x020u
#define OZP_REG_CYCLE_HI         0x024u
#define OZP_REG_BUSY_LO          0x028u
#define OZP_REG_BUSY_HI          0x02Cu
#define OZP_REG_CNT_ECC_COR      0x030u
#define OZP_REG_CNT_ECC_UNC      0x034u
#define OZP_REG_CNT_RESIDUE      0x038u
#define OZP_REG_CNT_RANGE        0x03Cu
#define OZP_REG_CNT_VERIFY       0x040u
#define OZP_REG_CNT_WDOG         0x044u
#define OZP_REG_CNT_RETRY        0x048u

#define OZP_ID_VALUE             0x4F5A5031u
#define OZP_WD_ALLOW_RESET       256u
#define OZP_NUM_RINGS            8u
#define OZP_NUM_CONTEXTS         4u

/* CONFIG */
#define OZP_CONFIG_RINGS_SHIFT   0
#define OZP_CONFIG_RINGS_MASK    0x000000FFu
#define OZP_CONFIG_CTX_SHIFT     8
#define OZP_CONFIG_CTX_MASK      0x0000FF00u
#define OZP_CONFIG_PE_SHIFT      16
#define OZP_CONFIG_PE_MASK       0x00FF0000u

/* VERSION */
#define OZP_VERSION_PE_SHIFT     0
#define OZP_VERSION_PE_MASK      0x000000FFu
#define OZP_VERSION_CTX_SHIFT    8
#define OZP_VERSION_CTX_MASK     0x00000F00u
#define OZP_VERSION_RINGS_SHIFT  12
#define OZP_VERSION_RINGS_MASK   0x0000F000u
#define OZP_VERSION_MINOR_SHIFT  16
#define OZP_VERSION_MINOR_MASK   0x00FF0000u
#define OZP_VERSION_MAJOR_SHIFT  24
#define OZP_VERSION_MAJOR_MASK   0xFF000000u
#define OZP_RELEASE_MAJOR        1u
#define OZP_RELEASE_MINOR        0u

/* CTRL */
#define OZP_CTRL_ENABLE          0x00000001u

/* STATUS */
#define OZP_STATUS_IDLE          0x00000001u
#define OZP_STATUS_INIT_DONE     0x00000002u

/* INT_STATUS and INT_ENABLE */
#define OZP_INT_COMP_SHIFT       0
#define OZP_INT_COMP_MASK        0x000000FFu
#define OZP_INT_ERR_SHIFT        8
#define OZP_INT_ERR_MASK         0x0000FF00u
#define OZP_INT_FAULT            0x00010000u
#define OZP_INT_COMP(ring)       (1u << (OZP_INT_COMP_SHIFT + (ring)))
#define OZP_INT_ERR(ring)        (1u << (OZP_INT_ERR_SHIFT + (ring)))
#define OZP_INT_ENABLE_FAULT_IE  0x00010000u

/* RING REGISTERS */
#define OZP_RING_BASE            0x100u
#define OZP_RING_STRIDE          0x040u
#define OZP_RING_REG(ring, off)  (OZP_RING_BASE + OZP_RING_STRIDE * (ring) + (off))

#define OZP_RING_SQ_BASE_LO      0x00u
#define OZP_RING_SQ_BASE_HI      0x04u
#define OZP_RING_CQ_BASE_LO      0x08u
#define OZP_RING_CQ_BASE_HI      0x0Cu
#define OZP_RING_SIZE            0x10u
#define OZP_RING_CTRL            0x14u
#define OZP_RING_CMD             0x18u
#define OZP_RING_STATUS          0x1Cu
#define OZP_RING_SQ_TAIL         0x20u
#define OZP_RING_SQ_HEAD         0x24u
#define OZP_RING_CQ_HEAD         0x28u
#define OZP_RING_CQ_TAIL         0x2Cu

#define OZP_SQ_BASE_LO_MASK      0xFFFFFF80u
#define OZP_CQ_BASE_LO_MASK      0xFFFFFFF0u

/* Ring SIZE, entries are 1 << LOG2 */
#define OZP_SIZE_SQ_LOG2_SHIFT   0
#define OZP_SIZE_SQ_LOG2_MASK    0x0000000Fu
#define OZP_SIZE_CQ_LOG2_SHIFT   8
#define OZP_SIZE_CQ_LOG2_MASK    0x00000F00u
#define OZP_SIZE_LOG2_MIN        1u
#define OZP_SIZE_LOG2_MAX        12u
#define OZP_SIZE_RESET           0x00000101u

/* Ring CTRL */
#define OZP_RING_CTRL_ENABLE     0x00000001u
#define OZP_RING_CTRL_HIGH       0x00000002u
#define OZP_RING_CTRL_IE         0x00000004u

/* Ring CMD */
#define OZP_RING_CMD_ABORT       0x00000001u
#define OZP_RING_CMD_RESET       0x00000002u

/* Ring STATUS */
#define OZP_RING_STATUS_BUSY       0x00000001u
#define OZP_RING_STATUS_HALTED     0x00000002u
#define OZP_RING_STATUS_RESET_DONE 0x00000004u

/* Ring pointers */
#define OZP_RING_PTR_MASK        0x00000FFFu

/* OPCODES */
#define OZP_OP_MODEXP            0x01u
#define OZP_OP_CRT               0x02u
#define OZP_OP_MULTIEXP          0x03u
#define OZP_OP_MODMUL            0x04u

/* DESCRIPTOR FLAGS */
#define OZP_FLAG_FOLD            0x01u
#define OZP_FLAG_R2N             0x02u
#define OZP_FLAG_R2P             0x04u
#define OZP_FLAG_R2Q             0x08u
#define OZP_FLAG_RESERVED_MASK   0xF0u

#define OZP_WINDOW_MIN           1u
#define OZP_WINDOW_MAX           5u

/* STATUS CODES */
#define OZP_ST_OK                0u
#define OZP_ST_BAD_OPCODE        1u
#define OZP_ST_BAD_SIZE          2u
#define OZP_ST_EVEN_MODULUS      3u
#define OZP_ST_ZERO_EXPONENT     4u
#define OZP_ST_BASE_RANGE        5u
#define OZP_ST_FOLD_FORM         6u
#define OZP_ST_BUS_ERROR         7u
#define OZP_ST_FAULT_RESIDUE     8u
#define OZP_ST_FAULT_RANGE       9u
#define OZP_ST_FAULT_VERIFY      10u
#define OZP_ST_FAULT_ECC         11u
#define OZP_ST_FAULT_WATCHDOG    12u
#define OZP_ST_ABORTED           13u

/* DESCRIPTOR, byte offsets, fields little-endian */
#define OZP_DESC_BYTES           128u
#define OZP_DESC_OPCODE          0u
#define OZP_DESC_FLAGS           1u
#define OZP_DESC_WINDOW          2u
#define OZP_DESC_TAG             4u
#define OZP_DESC_N_WORDS         8u
#define OZP_DESC_P_WORDS         10u
#define OZP_DESC_Q_WORDS         12u
#define OZP_DESC_X_BITS          16u
#define OZP_DESC_Y_BITS          18u
#define OZP_DESC_E_BITS          20u
#define OZP_DESC_PTR_RESULT      24u
#define OZP_DESC_PTR_N           32u
#define OZP_DESC_PTR_A           40u
#define OZP_DESC_PTR_B           48u
#define OZP_DESC_PTR_X           56u
#define OZP_DESC_PTR_Y           64u
#define OZP_DESC_PTR_P           72u
#define OZP_DESC_PTR_Q           80u
#define OZP_DESC_PTR_QINV        88u
#define OZP_DESC_PTR_E           96u
#define OZP_DESC_PTR_R2N         104u
#define OZP_DESC_PTR_R2P         112u
#define OZP_DESC_PTR_R2Q         120u

/* COMPLETION RECORD, byte offsets, fields little-endian */
#define OZP_CPL_BYTES            16u
#define OZP_CPL_TAG              0u
#define OZP_CPL_INDEX            4u
#define OZP_CPL_STATUS           6u
#define OZP_CPL_FLAGS            7u
#define OZP_CPL_CYCLES           8u
#define OZP_CPL_FLAG_RETRIED     0x01u

/*
 * Every field sits at its natural alignment, so these structures have no
 * padding. They match memory only on a little-endian host.
 */
struct ozp_desc {
  uint8_t opcode;
  uint8_t flags;
  uint8_t window;
  uint8_t reserved0;
  uint32_t tag;
  uint16_t n_words;
  uint16_t p_words;
  uint16_t q_words;
  uint16_t reserved1;
  uint16_t x_bits;
  uint16_t y_bits;
  uint16_t e_bits;
  uint16_t reserved2;
  uint64_t ptr_result;
  uint64_t ptr_n;
  uint64_t ptr_a;
  uint64_t ptr_b;
  uint64_t ptr_x;
  uint64_t ptr_y;
  uint64_t ptr_p;
  uint64_t ptr_q;
  uint64_t ptr_qinv;
  uint64_t ptr_e;
  uint64_t ptr_r2n;
  uint64_t ptr_r2p;
  uint64_t ptr_r2q;
};

struct ozp_cpl {
  uint32_t tag;
  uint16_t index;
  uint8_t status;
  uint8_t flags;
  uint32_t cycles;
  uint32_t reserved;
};

/* Size checks, an array of negative length fails the build */
typedef char ozp_desc_size_check[(sizeof(struct ozp_desc) == OZP_DESC_BYTES) ? 1 : -1];
typedef char ozp_cpl_size_check[(sizeof(struct ozp_cpl) == OZP_CPL_BYTES) ? 1 : -1];

#endif /* OZP_PKA_REGS_H */
