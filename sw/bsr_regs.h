/* Bassano-RDMA register and host structure definitions */

#ifndef BSR_REGS_H
#define BSR_REGS_H

#include <stdint.h>

/* Identification */
#define BSR_ID_VALUE 0x42535201u
#define BSR_VERSION 0x00010000u
#define BSR_BUILD_200G 200u
#define BSR_BUILD_400G 400u

/* Register offsets on the register port */
#define BSR_REG_ID 0x0000u
#define BSR_REG_VERSION 0x0004u
#define BSR_REG_BUILD 0x0008u
#define BSR_REG_CONTROL 0x000Cu
#define BSR_REG_STATUS 0x0010u
#define BSR_REG_CTX_BASE_LO 0x0020u
#define BSR_REG_CTX_BASE_HI 0x0024u
#define BSR_REG_RESP_BASE_LO 0x0028u
#define BSR_REG_RESP_BASE_HI 0x002Cu
#define BSR_REG_REC_CAP 0x0030u
#define BSR_REG_QUANTUM 0x0034u
#define BSR_REG_ACK_COALESCE 0x0038u
#define BSR_REG_ENTROPY_SEED 0x003Cu
#define BSR_REG_CMD_QPN 0x0080u
#define BSR_REG_CMD_ARG 0x0084u
#define BSR_REG_CMD_OP 0x0088u
#define BSR_REG_CMD_STATUS 0x008Cu
#define BSR_REG_DB_SQ 0x0100u
#define BSR_REG_DB_RQ 0x0104u
#define BSR_REG_DB_SRQ 0x0108u
#define BSR_REG_DB_CQ 0x010Cu
#define BSR_REG_DB_EQ 0x0110u
#define BSR_REG_TBL_SELECT 0x0200u
#define BSR_REG_TBL_INDEX 0x0204u
#define BSR_REG_TBL_COMMIT 0x0208u
#define BSR_REG_TBL_STATUS 0x020Cu
#define BSR_REG_TBL_DATA(n) (0x0220u + 4u * (n))
#define BSR_REG_CC_PARAM(n) (0x0300u + 4u * (n))
#define BSR_REG_STAT(n) (0x0400u + 4u * (n))
#define BSR_REG_FWRX_BASE_LO 0x0600u
#define BSR_REG_FWRX_BASE_HI 0x0604u
#define BSR_REG_FWRX_LOG 0x0608u
#define BSR_REG_FWRX_PROD 0x060Cu
#define BSR_REG_FWRX_CONS 0x0610u
#define BSR_REG_FWTX_BASE_LO 0x0620u
#define BSR_REG_FWTX_BASE_HI 0x0624u
#define BSR_REG_FWTX_LOG 0x0628u
#define BSR_REG_FWTX_PROD 0x062Cu
#define BSR_REG_FWTX_CONS 0x0630u
#define BSR_REG_MSIX_BASE 0x1000u
#define BSR_REG_MSIX(vector, word) (BSR_REG_MSIX_BASE + 16u * (vector) + 4u * (word))
#define BSR_REG_MSIX_PBA_LO 0x1400u
#define BSR_REG_MSIX_PBA_HI 0x1404u

#define BSR_CC_PARAMS 16u
#define BSR_TBL_WORDS 8u

/* Reset values */
#define BSR_REC_CAP_RESET 64u
#define BSR_QUANTUM_RESET 16384u
#define BSR_ACK_COALESCE_RESET 4u

/* Control, status and command status bits */
#define BSR_CTRL_ENABLE (1u << 0)
#define BSR_STATUS_ENABLE (1u << 0)
#define BSR_STATUS_CMD_BUSY (1u << 1)
#define BSR_STATUS_TBL_BUSY (1u << 2)
#define BSR_CMD_STATUS_BUSY (1u << 0)
#define BSR_CMD_STATUS_DONE (1u << 1)
#define BSR_CMD_STATUS_ERROR (1u << 2)
#define BSR_TBL_STATUS_BUSY (1u << 0)

/* QP commands, written to BSR_REG_CMD_OP */
#define BSR_CMD_NOP 0u
#define BSR_CMD_LOAD 1u
#define BSR_CMD_INVALIDATE 2u
#define BSR_CMD_MODIFY 3u
#define BSR_CMD_ERROR 4u
#define BSR_CMD_INVALIDATE_KEY 5u

/* Doorbell words */
#define BSR_DB_ARM_NONE 0u
#define BSR_DB_ARM_NEXT 1u
#define BSR_DB_ARM_SOLICITED 2u
#define BSR_DB_SQ_WORD(qpn, producer) \
  (((uint32_t)(producer) << 16) | ((uint32_t)(qpn) & 0xFFFFu))
#define BSR_DB_RQ_WORD(qpn, producer) \
  (((uint32_t)(producer) << 16) | ((uint32_t)(qpn) & 0xFFFFu))
#define BSR_DB_SRQ_WORD(srqn, producer) \
  (((uint32_t)(producer) << 16) | ((uint32_t)(srqn) & 0x3FFu))
#define BSR_DB_CQ_WORD(cqn, consumer, arm) \
  (((uint32_t)(consumer) << 16) | (((uint32_t)(arm) & 3u) << 14) | ((uint32_t)(cqn) & 0xFFFu))
#define BSR_DB_EQ_WORD(eqn, consumer, arm) \
  (((uint32_t)(consumer) << 16) | (((uint32_t)(arm) & 3u) << 14) | ((uint32_t)(eqn) & 0x3Fu))

/* Indirect tables, written to BSR_REG_TBL_SELECT */
#define BSR_TBL_MR 0u
#define BSR_TBL_CQ 1u
#define BSR_TBL_EQ 2u
#define BSR_TBL_SRQ 3u
#define BSR_TBL_MSIX 4u

/* Table sizes */
#define BSR_NUM_QP 65536u
#define BSR_NUM_MR 4096u
#define BSR_NUM_CQ 4096u
#define BSR_NUM_EQ 64u
#define BSR_NUM_SRQ 1024u
#define BSR_NUM_VEC 64u

/*
 * Table word fields as the lowest bit and the width within the 256-bit word.
 * Bit b of the word is bit b % 32 of BSR_REG_TBL_DATA(b / 32).
 */
#define BSR_MRE_VA_LSB 0u
#define BSR_MRE_VA_BITS 64u
#define BSR_MRE_LEN_LSB 64u
#define BSR_MRE_LEN_BITS 64u
#define BSR_MRE_BASE_LSB 128u
#define BSR_MRE_BASE_BITS 64u
#define BSR_MRE_PD_LSB 192u
#define BSR_MRE_PD_BITS 24u
#define BSR_MRE_TAG_LSB 216u
#define BSR_MRE_TAG_BITS 8u
#define BSR_MRE_ACCESS_LSB 224u
#define BSR_MRE_ACCESS_BITS 4u
#define BSR_MRE_VALID_LSB 228u
#define BSR_MRE_PAGED_LSB 229u
#define BSR_MRE_PAGE_SHIFT_LSB 232u
#define BSR_MRE_PAGE_SHIFT_BITS 5u

#define BSR_CQE_T_BASE_LSB 0u
#define BSR_CQE_T_BASE_BITS 64u
#define BSR_CQE_T_LOG_LSB 64u
#define BSR_CQE_T_LOG_BITS 5u
#define BSR_CQE_T_EQN_LSB 72u
#define BSR_CQE_T_EQN_BITS 6u
#define BSR_CQE_T_VALID_LSB 80u
#define BSR_CQE_T_EQ_EN_LSB 81u

#define BSR_EQE_T_BASE_LSB 0u
#define BSR_EQE_T_BASE_BITS 64u
#define BSR_EQE_T_LOG_LSB 64u
#define BSR_EQE_T_LOG_BITS 5u
#define BSR_EQE_T_VEC_LSB 72u
#define BSR_EQE_T_VEC_BITS 6u
#define BSR_EQE_T_VALID_LSB 80u
#define BSR_EQE_T_MSIX_EN_LSB 81u

#define BSR_SRQE_T_BASE_LSB 0u
#define BSR_SRQE_T_BASE_BITS 64u
#define BSR_SRQE_T_LOG_LSB 64u
#define BSR_SRQE_T_LOG_BITS 5u
#define BSR_SRQE_T_PD_LSB 80u
#define BSR_SRQE_T_PD_BITS 24u
#define BSR_SRQE_T_LIMIT_LSB 112u
#define BSR_SRQE_T_LIMIT_BITS 16u
#define BSR_SRQE_T_VALID_LSB 128u

#define BSR_MSIX_ADDR_LSB 0u
#define BSR_MSIX_ADDR_BITS 64u
#define BSR_MSIX_DATA_LSB 64u
#define BSR_MSIX_DATA_BITS 32u
#define BSR_MSIX_MASK_LSB 96u

/* MSI-X vector words at BSR_REG_MSIX(vector, word) */
#define BSR_MSIX_WORD_ADDR_LO 0u
#define BSR_MSIX_WORD_ADDR_HI 1u
#define BSR_MSIX_WORD_DATA 2u
#define BSR_MSIX_WORD_CTRL 3u
#define BSR_MSIX_CTRL_MASK (1u << 0)

/* Pending bit of a vector in BSR_REG_MSIX_PBA_LO or _HI */
#define BSR_MSIX_PBA_REG(vector) (BSR_REG_MSIX_PBA_LO + 4u * ((vector) >> 5))
#define BSR_MSIX_PBA_BIT(vector) (1u << ((vector) & 31u))

/* Place a field into a table word */
static inline void bsr_tbl_set(uint32_t word[BSR_TBL_WORDS], unsigned lsb, unsigned bits,
                               uint64_t value)
{
  unsigned i;
  for (i = 0; i < bits; i++) {
    unsigned b = lsb + i;
    uint32_t mask = 1u << (b % 32u);
    if ((value >> i) & 1u)
      word[b / 32u] |= mask;
    else
      word[b / 32u] &= ~mask;
  }
}

/* Memory access rights */
#define BSR_ACC_LOCAL_WRITE (1u << 0)
#define BSR_ACC_REMOTE_READ (1u << 1)
#define BSR_ACC_REMOTE_WRITE (1u << 2)
#define BSR_ACC_REMOTE_ATOMIC (1u << 3)

/* Key layout: zero, table index and tag */
#define BSR_KEY(index, tag) ((((uint32_t)(index) & 0xFFFu) << 8) | ((uint32_t)(tag) & 0xFFu))

/* QP states */
#define BSR_QPS_RESET 0u
#define BSR_QPS_INIT 1u
#define BSR_QPS_RTR 2u
#define BSR_QPS_RTS 3u
#define BSR_QPS_SQD 4u
#define BSR_QPS_SQE 5u
#define BSR_QPS_ERR 6u

/* Path MTU codes */
#define BSR_PMTU_256 1u
#define BSR_PMTU_512 2u
#define BSR_PMTU_1024 3u
#define BSR_PMTU_2048 4u
#define BSR_PMTU_4096 5u

/*
 * QP context, 256 bytes at the context base plus QPN times 256.
 * Byte k of a structure holds its bits 8k+7:8k, and multi-byte fields are
 * little-endian.
 */
#define BSR_CTX_BYTES 256u
#define BSR_CTX_DMAC 0u
#define BSR_CTX_SMAC 6u
#define BSR_CTX_VLAN 12u
#define BSR_CTX_NETFLAGS 14u
#define BSR_CTX_TCLASS 15u
#define BSR_CTX_HOPLIMIT 16u
#define BSR_CTX_FLOWLABEL 17u
#define BSR_CTX_UDP_SPORT 20u
#define BSR_CTX_SIP 24u
#define BSR_CTX_DIP 40u
#define BSR_CTX_REMOTE_QPN 56u
#define BSR_CTX_PMTU 59u
#define BSR_CTX_PD 60u
#define BSR_CTX_ACCESS 63u
#define BSR_CTX_SQ_BASE 64u
#define BSR_CTX_SQ_LOG 72u
#define BSR_CTX_RQ_LOG 73u
#define BSR_CTX_SRQN 74u
#define BSR_CTX_QPFLAGS 76u
#define BSR_CTX_RETRY 77u
#define BSR_CTX_MIN_RNR 78u
#define BSR_CTX_ACK_TIMEOUT 79u
#define BSR_CTX_RQ_BASE 80u
#define BSR_CTX_SEND_CQN 88u
#define BSR_CTX_RECV_CQN 90u
#define BSR_CTX_MAX_ORD 92u
#define BSR_CTX_MAX_IRD 93u
#define BSR_CTX_WEIGHT 94u
#define BSR_CTX_STATE 96u
#define BSR_CTX_COMP_SLICE 100u
#define BSR_CTX_COMP_PSN 100u
#define BSR_CTX_TX_SLICE 128u
#define BSR_CTX_TX_PSN 128u
#define BSR_CTX_RX_SLICE 160u
#define BSR_CTX_RX_EPSN 160u
#define BSR_CTX_RSP_SLICE 208u
#define BSR_CTX_CC_SLICE 232u

/* Sub-byte context fields: byte offset, shift and width */
#define BSR_CTX_FLOWLABEL_BITS 20u
#define BSR_CTX_REMOTE_QPN_BITS 24u
#define BSR_CTX_PMTU_BITS 3u
#define BSR_CTX_PD_BITS 24u
#define BSR_CTX_ACCESS_BITS 4u
#define BSR_CTX_SQ_LOG_BITS 5u
#define BSR_CTX_RQ_LOG_BITS 5u
#define BSR_CTX_SRQN_BITS 10u
#define BSR_CTX_RETRY_CNT_SHIFT 0u
#define BSR_CTX_RETRY_CNT_BITS 3u
#define BSR_CTX_RNR_RETRY_SHIFT 3u
#define BSR_CTX_RNR_RETRY_BITS 3u
#define BSR_CTX_MIN_RNR_BITS 5u
#define BSR_CTX_ACK_TIMEOUT_BITS 5u
#define BSR_CTX_CQN_BITS 12u
#define BSR_CTX_MAX_ORD_BITS 5u
#define BSR_CTX_MAX_IRD_BITS 5u
#define BSR_CTX_STATE_BITS 3u
#define BSR_NETF_VLAN (1u << 0)
#define BSR_NETF_IPV6 (1u << 1)
#define BSR_QPF_SRQ (1u << 0)

/* Send queue WQE, 64 bytes */
struct bsr_sq_wqe {
  uint8_t opcode;
  uint8_t flags;
  uint16_t reserved0;
  uint32_t imm;
  uint64_t wr_id;
  uint64_t laddr;
  uint32_t lkey;
  uint32_t len;
  uint64_t raddr;
  uint32_t rkey;
  uint32_t reserved1;
  uint64_t swap;
  uint64_t cmp;
};

#define BSR_WQE_SEND 0u
#define BSR_WQE_SEND_IMM 1u
#define BSR_WQE_WRITE 2u
#define BSR_WQE_WRITE_IMM 3u
#define BSR_WQE_READ 4u
#define BSR_WQE_CMP_SWAP 5u
#define BSR_WQE_FETCH_ADD 6u

#define BSR_WQE_FLAG_SIGNALED (1u << 0)
#define BSR_WQE_FLAG_SOLICITED (1u << 1)
#define BSR_WQE_FLAG_FENCE (1u << 2)

/* Receive queue WQE, 32 bytes */
struct bsr_rq_wqe {
  uint64_t wr_id;
  uint64_t laddr;
  uint32_t lkey;
  uint32_t len;
  uint64_t reserved;
};

/* Completion queue entry, 32 bytes; owner is bit 0 of the last byte */
struct bsr_cqe {
  uint64_t wr_id;
  uint32_t byte_len;
  uint32_t imm;
  uint32_t qpn;
  uint8_t opcode;
  uint8_t status;
  uint8_t flags;
  uint8_t reserved0;
  uint16_t wqe_idx;
  uint8_t reserved1[5];
  uint8_t owner;
};

#define BSR_CQE_QPN_MASK 0xFFFFFFu
#define BSR_CQE_OWNER_BIT (1u << 0)

#define BSR_CQE_OP_SEND 0u
#define BSR_CQE_OP_WRITE 1u
#define BSR_CQE_OP_READ 2u
#define BSR_CQE_OP_CMP_SWAP 3u
#define BSR_CQE_OP_FETCH_ADD 4u
#define BSR_CQE_OP_RECV 128u
#define BSR_CQE_OP_RECV_WRITE_IMM 129u

#define BSR_CQE_FLAG_IMM (1u << 0)
#define BSR_CQE_FLAG_SOLICITED (1u << 1)

#define BSR_ST_SUCCESS 0u
#define BSR_ST_LOC_LEN_ERR 1u
#define BSR_ST_LOC_QP_OP_ERR 2u
#define BSR_ST_LOC_PROT_ERR 4u
#define BSR_ST_WR_FLUSH_ERR 5u
#define BSR_ST_BAD_RESP_ERR 7u
#define BSR_ST_LOC_ACCESS_ERR 8u
#define BSR_ST_REM_INV_REQ_ERR 9u
#define BSR_ST_REM_ACCESS_ERR 10u
#define BSR_ST_REM_OP_ERR 11u
#define BSR_ST_RETRY_EXC_ERR 12u
#define BSR_ST_RNR_RETRY_EXC_ERR 13u
#define BSR_ST_FATAL_ERR 19u
#define BSR_ST_GENERAL_ERR 21u

/* Event queue entry, 16 bytes; owner is bit 0 of the last byte */
struct bsr_eqe {
  uint8_t type;
  uint8_t reserved0[3];
  uint32_t source;
  uint8_t reserved1[7];
  uint8_t owner;
};

#define BSR_EQE_SOURCE_MASK 0xFFFFFFu
#define BSR_EQE_OWNER_BIT (1u << 0)

#define BSR_EQE_COMPLETION 0u
#define BSR_EQE_QP_FATAL 1u
#define BSR_EQE_CQ_ERROR 2u
#define BSR_EQE_SRQ_LAST_WQE 3u
#define BSR_EQE_SRQ_LIMIT 4u
#define BSR_EQE_CTX_ERROR 5u

/* Response ring: 16 entries of 64 bytes in a 2 KB area per QP */
#define BSR_RESP_ENTRY_BYTES 64u
#define BSR_RESP_RING_ENTRIES 16u
#define BSR_RESP_AREA_BYTES 2048u

/* Statistics counter indices */
#define BSR_STAT_NUM 34u
#define BSR_STAT_RX_FRAMES 0u
#define BSR_STAT_RX_BAD_FCS 1u
#define BSR_STAT_RX_BAD_ICRC 2u
#define BSR_STAT_RX_NO_ROOM 3u
#define BSR_STAT_RX_FW 4u
#define BSR_STAT_RX_RUNT 5u
#define BSR_STAT_TX_FRAMES 6u
#define BSR_STAT_TX_REQ 7u
#define BSR_STAT_TX_RSP 8u
#define BSR_STAT_TX_FW 9u
#define BSR_STAT_RX_REQ 10u
#define BSR_STAT_RX_RSP 11u
#define BSR_STAT_RX_DUP 12u
#define BSR_STAT_RX_OOS 13u
#define BSR_STAT_NAK_SEQ_TX 14u
#define BSR_STAT_RNR_TX 15u
#define BSR_STAT_NAK_ERR_TX 16u
#define BSR_STAT_NAK_RX 17u
#define BSR_STAT_RNR_RX 18u
#define BSR_STAT_RETRANSMIT 19u
#define BSR_STAT_TIMEOUT 20u
#define BSR_STAT_CQE 21u
#define BSR_STAT_EQE 22u
#define BSR_STAT_MSIX 23u
#define BSR_STAT_CTX_MISS 24u
#define BSR_STAT_CTX_EVICT 25u
#define BSR_STAT_CNP_TX 26u
#define BSR_STAT_CNP_RX 27u
#define BSR_STAT_DMA_ERR 28u
#define BSR_STAT_QP_ERR 29u
#define BSR_STAT_RX_DROP_QP 30u
#define BSR_STAT_WAIT_REFUSED 31u
#define BSR_STAT_RX_CE 32u
#define BSR_STAT_CE_DROP 33u

/* Congestion parameter words (CC_PARAM n) and control bits */
#define BSR_CC_CTRL 0u
#define BSR_CC_INTERVAL 1u
#define BSR_CC_LINE_RATE 2u
#define BSR_CC_MIN_RATE 3u
#define BSR_CC_GAIN 4u
#define BSR_CC_ALPHA_LOG 5u
#define BSR_CC_PERIOD_LOG 6u
#define BSR_CC_BYTE_LOG 7u
#define BSR_CC_AI 8u
#define BSR_CC_HAI 9u
#define BSR_CC_FAST_STEPS 10u
#define BSR_CC_BUCKET 11u
#define BSR_CC_CTRL_RP_EN (1u << 0)
#define BSR_CC_CTRL_NP_EN (1u << 1)

/* Rates are bytes per tick in 16.8 fixed point, one tick is 1.024 us */
#define BSR_CC_LINE_RATE_200G 0x00640000u
#define BSR_CC_LINE_RATE_400G 0x00C80000u
#define BSR_CC_PACE_MAX_TICKS 32767u

_Static_assert(sizeof(struct bsr_sq_wqe) == 64, "SQ WQE is 64 bytes");
_Static_assert(sizeof(struct bsr_rq_wqe) == 32, "RQ WQE is 32 bytes");
_Static_assert(sizeof(struct bsr_cqe) == 32, "CQE is 32 bytes");
_Static_assert(sizeof(struct bsr_eqe) == 16, "EQE is 16 bytes");

#endif
