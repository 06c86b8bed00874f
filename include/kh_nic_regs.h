#ifndef KH_NIC_REGS_H
#define KH_NIC_REGS_H

/* Host window */
#define KH_WINDOW_SIZE            0x200000u
#define KH_USER_PAGE(vi)          ((unsigned)(vi) * 0x1000u)
#define KH_PRIV_BASE              0x100000u
#define KH_CTX_LINE(vi)           (0x100000u + (unsigned)(vi) * 0x40u)
#define KH_GLOBAL_BASE            0x108000u
#define KH_TEARDOWN_BASE          0x109000u
#define KH_ERRLOG_BASE            0x10A000u
#define KH_COUNTER_BASE           0x10B000u

/* Builds */
#define KH_LARGE_NUM_VI           256u
#define KH_LARGE_NUM_TRACK        1024u
#define KH_LARGE_NUM_PATH         16u
#define KH_LARGE_NUM_DEDUP        4096u
#define KH_SMALL_NUM_VI           32u
#define KH_SMALL_NUM_TRACK        128u
#define KH_SMALL_NUM_PATH         4u
#define KH_SMALL_NUM_DEDUP        512u

/* User page, offsets within the page */
#define KH_NUM_CHAN               4u
#define KH_CH_PAYLOAD(c)          (0x000u + (unsigned)(c) * 0x100u)
#define KH_CH_DST_VA(c)           (0x040u + (unsigned)(c) * 0x100u)
#define KH_CH_LAUNCH(c)           (0x048u + (unsigned)(c) * 0x100u)
#define KH_CH_STATUS(c)           (0x080u + (unsigned)(c) * 0x100u)
#define KH_DB_TAIL                0x400u
#define KH_DB_HEAD                0x408u
#define KH_MBX_HEAD               0x440u
#define KH_MBX_TAIL               0x448u
#define KH_CQ_HEAD                0x480u
#define KH_CQ_TAIL                0x488u

/* CH_DST_VA */
#define KH_CH_DST_VA_MASK         0x0000FFFFFFFFFFFFull

/* CH_LAUNCH */
#define KH_CH_LAUNCH_NODE_SHIFT   0
#define KH_CH_LAUNCH_NODE_MASK    0x0000FFFFu
#define KH_CH_LAUNCH_VI_SHIFT     16
#define KH_CH_LAUNCH_VI_MASK      0x00FF0000u
#define KH_CH_LAUNCH_SIZE_SHIFT   24
#define KH_CH_LAUNCH_SIZE_MASK    0x7F000000u
#define KH_CH_LAUNCH_MBX          0x80000000u
#define KH_CH_LAUNCH_VALUE(node, vi, size, mbx) \
  (((unsigned)(node) & 0xFFFFu) | (((unsigned)(vi) & 0xFFu) << 16) | \
   (((unsigned)(size) & 0x7Fu) << 24) | ((mbx) ? KH_CH_LAUNCH_MBX : 0u))

/* CH_STATUS */
#define KH_CH_STATUS_STATE_MASK   0x00000007u
#define KH_CH_STATUS_CODE_SHIFT   8
#define KH_CH_STATUS_CODE_MASK    0x0000FF00u
#define KH_CH_STATUS_COUNT_SHIFT  16
#define KH_CH_STATUS_COUNT_MASK   0xFFFF0000u

/* Channel states */
#define KH_CH_IDLE                0u
#define KH_CH_ONGOING             1u
#define KH_CH_ACKED               2u
#define KH_CH_NACKED              3u
#define KH_CH_TIMEOUT             4u

/* Context line, offsets within the line */
#define KH_CTX_CTRL               0x00u
#define KH_CTX_DESC_BASE          0x08u
#define KH_CTX_SIZES              0x10u
#define KH_CTX_MBX_BASE           0x18u
#define KH_CTX_CQ_BASE            0x20u
#define KH_CTX_ENABLE             0x1ull
#define KH_CTX_PDID_SHIFT         16
#define KH_CTX_PDID_MASK          0x00000000FFFF0000ull
#define KH_CTX_ASID_SHIFT         32
#define KH_CTX_ASID_MASK          0x0000FFFF00000000ull
#define KH_CTX_DESC_BASE_MASK     0x0000FFFFFFFFFFC0ull
#define KH_CTX_MBX_BASE_MASK      0x0000FFFFFFFFFFC0ull
#define KH_CTX_CQ_BASE_MASK       0x0000FFFFFFFFFFE0ull
#define KH_CTX_DESC_LOG2_SHIFT    0
#define KH_CTX_MBX_LOG2_SHIFT     8
#define KH_CTX_CQ_LOG2_SHIFT      16
#define KH_CTX_LOG2_MASK          0x1Fu
#define KH_CTX_LOG2_MAX           16u

/* Global registers, offsets from KH_GLOBAL_BASE */
#define KH_NODE_ID                0x000u
#define KH_INCARNATION            0x008u
#define KH_TIMEOUT                0x010u
#define KH_BACKOFF_BASE           0x018u
#define KH_BACKOFF_MAX            0x020u
#define KH_RETRY_LIMIT            0x028u
#define KH_LIFETIME               0x030u
#define KH_FABRIC_LAT             0x038u
#define KH_RX_HOLD                0x040u
#define KH_READ_TIMEOUT           0x048u
#define KH_PATH_FAIL_CNT          0x050u
#define KH_PATH_HOLDDOWN          0x058u
#define KH_PATH_ENABLE            0x060u
#define KH_PATH_STATUS            0x068u
#define KH_STATUS                 0x070u
#define KH_BUILD                  0x078u
#define KH_TIME                   0x080u
#define KH_DRAIN                  0x088u
#define KH_OP_DEADLINE            0x090u

/* Global register reset values */
#define KH_TIMEOUT_RESET          16384u
#define KH_BACKOFF_BASE_RESET     4096u
#define KH_BACKOFF_MAX_RESET      4u
#define KH_RETRY_LIMIT_RESET      8u
#define KH_LIFETIME_RESET         1048576u
#define KH_FABRIC_LAT_RESET       4096u
#define KH_RX_HOLD_RESET          2048u
#define KH_READ_TIMEOUT_RESET     4194304u
#define KH_PATH_FAIL_CNT_RESET    4u
#define KH_PATH_HOLDDOWN_RESET    65536u
#define KH_DRAIN_RESET            20480u
#define KH_OP_DEADLINE_RESET      33554432u

/* STATUS and BUILD */
#define KH_STATUS_MBX_QUIET       0x1u
#define KH_STATUS_TD_BUSY         0x2u
#define KH_BUILD_NUM_VI(b)        ((unsigned)((b) & 0xFFFFu))
#define KH_BUILD_NUM_TRACK(b)     ((unsigned)(((b) >> 16) & 0xFFFFu))
#define KH_BUILD_NUM_PATH(b)      ((unsigned)(((b) >> 32) & 0xFFu))
#define KH_BUILD_NUM_DEDUP(b)     ((unsigned)(((b) >> 40) & 0xFFFFu))

/* Teardown, offsets from KH_TEARDOWN_BASE */
#define KH_TD_START               0x000u
#define KH_TD_STATUS              0x008u
#define KH_TD_STATUS_BUSY         0x1u
#define KH_TD_STATUS_DONE         0x2u
#define KH_TD_STATUS_ECC          0x4u
#define KH_TD_STATUS_VI_SHIFT     8
#define KH_TD_STATUS_VI_MASK      0xFF00u

/* Error log, offsets from KH_ERRLOG_BASE */
#define KH_LOG_POP                0x000u
#define KH_LOG_TAG                0x008u
#define KH_LOG_OVERFLOW           0x010u
#define KH_LOG_DEPTH              32u
#define KH_LOG_VALID              (1ull << 63)
#define KH_LOG_CODE(r)            ((unsigned)(((r) >> 48) & 0xFFu))
#define KH_LOG_NODE(r)            ((unsigned)(((r) >> 32) & 0xFFFFu))
#define KH_LOG_VI(r)              ((unsigned)(((r) >> 24) & 0xFFu))
#define KH_LOG_TYPE(r)            ((unsigned)((r) & 0xFFu))

/* Error log record types */
#define KH_LOG_HOST_SLVERR        1u
#define KH_LOG_RX_DROP            2u
#define KH_LOG_NACK_SENT          3u
#define KH_LOG_PKT_FAILED         4u
#define KH_LOG_MBX_FAULT          5u
#define KH_LOG_ECC_UNCORR         6u
#define KH_LOG_PATH_FAILED        7u
#define KH_LOG_MSG_FAILED         8u

/* Refusal reasons, the code of a HOST_SLVERR record */
#define KH_RSN_PRIV_AREA          1u
#define KH_RSN_VI_DISABLED        2u
#define KH_RSN_NO_REGISTER        3u
#define KH_RSN_READ_ONLY          4u
#define KH_RSN_CHANNEL_ONGOING    5u
#define KH_RSN_CONTEXT_LOCKED     6u
#define KH_RSN_TEARDOWN_REFUSED   7u
#define KH_RSN_LAUNCH_STROBES     8u
#define KH_RSN_RING_RANGE         9u

/* Event counters */
#define KH_COUNTER(n)             (0x10B000u + (unsigned)(n) * 8u)
#define KH_CTR_HOST_SLVERR        0u
#define KH_CTR_PKT_LAUNCH         1u
#define KH_CTR_PKT_BAD_CMD        2u
#define KH_CTR_TX_PACKETS         3u
#define KH_CTR_TX_FLITS           4u
#define KH_CTR_RX_PACKETS         5u
#define KH_CTR_RX_CRC_ERR         6u
#define KH_CTR_RX_BAD_OPCODE      7u
#define KH_CTR_RX_BAD_LEN         8u
#define KH_CTR_RX_BAD_NODE        9u
#define KH_CTR_RX_BAD_VI          10u
#define KH_CTR_RX_BAD_FRAMING     11u
#define KH_CTR_ACK_RX             12u
#define KH_CTR_NACK_RX            13u
#define KH_CTR_STALE_ANSWER       14u
#define KH_CTR_RETRANSMIT         15u
#define KH_CTR_TIMEOUT            16u
#define KH_CTR_RETRY_EXHAUSTED    17u
#define KH_CTR_MBX_EXPIRED        18u
#define KH_CTR_WRITE_RX           19u
#define KH_CTR_NACK_PROT_TX       20u
#define KH_CTR_NACK_FAULT_TX      21u
#define KH_CTR_MBX_RX             22u
#define KH_CTR_MBX_DELIVERED      23u
#define KH_CTR_MBX_DUP            24u
#define KH_CTR_MBX_NACK_PROT      25u
#define KH_CTR_MBX_NACK_FULL      26u
#define KH_CTR_MBX_NACK_BUSY      27u
#define KH_CTR_MBX_NACK_FAULT     28u
#define KH_CTR_MBX_QUIET_DROP     29u
#define KH_CTR_MBX_HOLD_DROP      30u
#define KH_CTR_RX_HOLD_DROP       31u
#define KH_CTR_PATH_FAILED        32u
#define KH_CTR_RESP_NO_ACK_SLOT   33u
#define KH_CTR_READ_STALE         34u
#define KH_CTR_RDMA_DONE          35u
#define KH_CTR_ECC_CORRECTED      36u
#define KH_CTR_ECC_UNCORRECTED    37u
#define KH_CTR_STALE_INCARNATION  38u
#define KH_CTR_SERVED_BUSY        39u
#define KH_CTR_ANSWER_DROPPED     40u
#define KH_NUM_COUNTERS           41u

/* Status codes (channel code field, CQ record) */
#define KH_ST_OK                  0u
#define KH_ST_PROT                1u
#define KH_ST_FAULT               2u
#define KH_ST_SRC_FAULT           3u
#define KH_ST_TIMEOUT             4u
#define KH_ST_FULL                5u
#define KH_ST_BUSY                6u
#define KH_ST_BAD_DESC            7u
#define KH_ST_FLUSHED             8u
#define KH_ST_ECC                 9u
#define KH_ST_STALE               10u

/* NACK codes */
#define KH_NACK_PROT              1u
#define KH_NACK_FAULT             2u
#define KH_NACK_FULL              3u
#define KH_NACK_BUSY              4u
#define KH_NACK_STALE             5u

/* Packet opcodes */
#define KH_OP_WRITE               1u
#define KH_OP_MBX                 2u
#define KH_OP_READ_REQ            3u
#define KH_OP_READ_RESP           4u
#define KH_OP_READ_ERR            5u
#define KH_OP_ACK                 6u
#define KH_OP_NACK                7u

/* RDMA descriptor, byte offsets within the 64-byte descriptor */
#define KH_DESC_BYTES             64u
#define KH_DESC_OPCODE            0u
#define KH_DESC_LENGTH            4u
#define KH_DESC_LOCAL_VA          8u
#define KH_DESC_REMOTE_VA         16u
#define KH_DESC_REMOTE_NODE       24u
#define KH_DESC_REMOTE_VI         26u
#define KH_DESC_COOKIE            32u
#define KH_DESC_WRITE             1u
#define KH_DESC_READ              2u

/* CQ record, byte offsets within the 32-byte record */
#define KH_CQ_REC_BYTES           32u
#define KH_CQ_REC_COOKIE          0u
#define KH_CQ_REC_DESC_INDEX      8u
#define KH_CQ_REC_OPCODE          12u
#define KH_CQ_REC_STATUS          13u
#define KH_CQ_REC_PHASE           14u
#define KH_CQ_REC_LENGTH          16u

/* Mailbox slot */
#define KH_MBX_SLOT_BYTES         64u

#endif
