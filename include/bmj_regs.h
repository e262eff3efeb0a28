/* Bemidji-TOE registers, queue entries and codes, as seen by host software */
#ifndef BMJ_REGS_H
#define BMJ_REGS_H

#include <stdint.h>

/* Global registers */
#define BMJ_ID              0x0000u
#define BMJ_BUILD           0x0004u
#define BMJ_CTRL            0x0008u
#define BMJ_STATUS          0x000Cu
#define BMJ_MAC_LO          0x0010u
#define BMJ_MAC_HI          0x0014u
#define BMJ_IPV4            0x0018u
#define BMJ_IPV6(i)         (0x0020u + 4u * (i))
#define BMJ_RTO_MIN         0x0030u
#define BMJ_RTO_MAX         0x0034u
#define BMJ_DELACK          0x0038u
#define BMJ_PACE_LEAD       0x003Cu
#define BMJ_TIME_WAIT       0x0040u
#define BMJ_KEEPALIVE       0x0044u
#define BMJ_KEEPALIVE_INTVL 0x0058u
#define BMJ_RETRY           0x0048u
#define BMJ_RAW_QP          0x004Cu
#define BMJ_SYN_RTO         0x0050u
#define BMJ_ISN_KEY         0x0054u
#define BMJ_FREE_CONN       0x0060u
#define BMJ_LOOKUP_USED     0x0064u
#define BMJ_TIMER_USED      0x0068u
#define BMJ_SCHED_USED      0x006Cu
#define BMJ_BUSY            0x0070u
#define BMJ_STAT_LO(i)      (0x0080u + 8u * (i))
#define BMJ_STAT_HI(i)      (0x0084u + 8u * (i))

#define BMJ_ID_VALUE        0x424D4A31u
#define BMJ_CTRL_ENABLE     0x1u
#define BMJ_STATUS_INIT_DONE 0x1u

/* Queue-pair registers */
#define BMJ_QP_BASE(q)      (0x1000u + 0x40u * (q))
#define BMJ_SQ_BASE_LO      0x00u
#define BMJ_SQ_BASE_HI      0x04u
#define BMJ_SQ_SIZE         0x08u
#define BMJ_SQ_TAIL         0x0Cu
#define BMJ_SQ_HEAD         0x10u
#define BMJ_CQ_BASE_LO      0x14u
#define BMJ_CQ_BASE_HI      0x18u
#define BMJ_CQ_SIZE         0x1Cu
#define BMJ_CQ_HEAD         0x20u
#define BMJ_CQ_TAIL         0x24u
#define BMJ_IRQ_VECTOR      0x28u
#define BMJ_COAL_COUNT      0x2Cu
#define BMJ_COAL_TIME       0x30u
#define BMJ_IRQ_ARM         0x34u
#define BMJ_QP_STATUS       0x38u
#define BMJ_QP_STATUS_ERROR 0x1u

/* Global counters, read STAT_LO before STAT_HI */
#define BMJ_N_STATS 48u
#define BMJ_STAT_EXC(reason) (32u + (reason))

enum bmj_stat {
  BMJ_STAT_RX_FRAMES = 0,
  BMJ_STAT_RX_DROP_NO_SLOT = 1,
  BMJ_STAT_RX_DROP_ERR = 2,
  BMJ_STAT_RX_DROP_INIT = 3,
  BMJ_STAT_RX_CSUM_FAIL = 4,
  BMJ_STAT_RX_EXC = 5,
  BMJ_STAT_RX_EXC_DROP = 6,
  BMJ_STAT_RX_RST_SENT = 7,
  BMJ_STAT_TX_FRAMES = 8,
  BMJ_STAT_TX_DATA_SEGS = 9,
  BMJ_STAT_TX_PURE_ACKS = 10,
  BMJ_STAT_TX_RTX_SEGS = 11,
  BMJ_STAT_TX_RAW = 12,
  BMJ_STAT_RX_BYTES = 13,
  BMJ_STAT_TX_BYTES = 14,
  BMJ_STAT_RX_DROP_BACKLOG = 15,
  BMJ_STAT_TX_DROP_RST = 16,
  BMJ_STAT_CONN_OPENED = 17,
  BMJ_STAT_CONN_CLOSED = 18,
  BMJ_STAT_CONN_RESET = 19,
  BMJ_STAT_CONN_TIMEOUT = 20,
  BMJ_STAT_RTO = 21,
  BMJ_STAT_RTO_SPURIOUS = 22,
  BMJ_STAT_TIME_WAIT_REUSE = 23
};

/* Exception reason codes, value 1 of RAW_RECV */
enum bmj_exc_reason {
  BMJ_EXC_ARP = 1,
  BMJ_EXC_ICMP = 2,
  BMJ_EXC_NON_TCP = 3,
  BMJ_EXC_NOT_LOCAL = 4,
  BMJ_EXC_IP_FRAGMENT = 5,
  BMJ_EXC_IPV6_EXT = 6,
  BMJ_EXC_BAD_ETH = 7,
  BMJ_EXC_BAD_IP = 8,
  BMJ_EXC_BAD_IP_CSUM = 9,
  BMJ_EXC_BAD_TCP = 10,
  BMJ_EXC_OTHER_ETHERTYPE = 11
};

/* Submission opcodes */
enum bmj_opcode {
  BMJ_OP_LISTEN = 0x01,
  BMJ_OP_CONNECT = 0x02,
  BMJ_OP_OFFLOAD = 0x03,
  BMJ_OP_SEND = 0x04,
  BMJ_OP_POST_RECV = 0x05,
  BMJ_OP_CLOSE = 0x06,
  BMJ_OP_ABORT = 0x07,
  BMJ_OP_RAW_SEND = 0x08,
  BMJ_OP_RAW_POST_RECV = 0x09,
  BMJ_OP_UNLISTEN = 0x0A,
  BMJ_OP_CONN_STATS = 0x0B,
  BMJ_OP_SECOND_ENTRY = 0x83
};

/* Completion kinds and status codes */
enum bmj_cq_kind {
  BMJ_CQ_CMD = 1,
  BMJ_CQ_SEND = 2,
  BMJ_CQ_RECV = 3,
  BMJ_CQ_STATE = 4,
  BMJ_CQ_RAW_SEND = 5,
  BMJ_CQ_RAW_RECV = 6
};

enum bmj_status {
  BMJ_ST_OK = 0x00,
  BMJ_ST_UNKNOWN_CONN = 0x01,
  BMJ_ST_WRONG_STATE = 0x02,
  BMJ_ST_RING_FULL = 0x03,
  BMJ_ST_NO_CONTEXT = 0x04,
  BMJ_ST_TUPLE_IN_USE = 0x05,
  BMJ_ST_LISTEN_FULL = 0x06,
  BMJ_ST_ABORTED = 0x07,
  BMJ_ST_BAD_OPCODE = 0x08,
  BMJ_ST_DMA_ERROR = 0x09,
  BMJ_ST_RESET = 0x0A,
  BMJ_ST_TIMEOUT = 0x0B,
  BMJ_ST_BAD_PARAM = 0x0C,
  BMJ_ST_ADDR_IN_USE = 0x0D,
  BMJ_ST_NOT_LISTENING = 0x0E,
  BMJ_ST_LOOKUP_FULL = 0x0F
};

/* STATE completion values */
#define BMJ_STATE_PEER_CLOSED 1u
#define BMJ_STATE_CLOSED      2u
#define BMJ_STATE_ESTABLISHED 3u

/* Negotiated options, value 1 of STATE with value 0 = 3 */
#define BMJ_NEG_TS          0x04u
#define BMJ_NEG_SACK        0x08u
#define BMJ_NEG_ECN         0x10u
#define BMJ_NEG_SND_WSCALE(v) (((v) >> 8) & 0xFu)
#define BMJ_NEG_RCV_WSCALE(v) (((v) >> 12) & 0xFu)
#define BMJ_NEG_MSS(v)      ((v) >> 16)

/* Offload and connect flags, entry byte 16 */
#define BMJ_OFL_IPV6    0x01u
#define BMJ_OFL_VLAN    0x02u
#define BMJ_OFL_TS      0x04u
#define BMJ_OFL_SACK    0x08u
#define BMJ_OFL_ECN     0x10u
#define BMJ_OFL_DELACK  0x20u
#define BMJ_OFL_PACED   0x40u

struct bmj_sqe {
  uint8_t opcode;
  uint8_t flags;
  uint16_t reserved;
  uint32_t handle;
  uint64_t cookie;
  uint8_t fields[48];
};

struct bmj_cqe {
  uint8_t kind;
  uint8_t status;
  uint8_t opcode;
  uint8_t reserved0;
  uint32_t handle;
  uint64_t cookie;
  uint32_t value0;
  uint32_t value1;
  uint8_t reserved1[7];
  uint8_t phase;
};

/* CONN_STATS record, 64 bytes, little-endian */
struct bmj_conn_stats {
  uint64_t rx_segs;
  uint64_t rx_bytes;
  uint64_t tx_segs;
  uint64_t tx_bytes;
  uint32_t rtx_segs;
  uint32_t dup_acks;
  uint32_t srtt_us;
  uint32_t cwnd;
  uint8_t state;
  uint8_t reserved[15];
};

#define BMJ_CQE_PHASE 0x80u
#define BMJ_HANDLE(id, inc) (((uint32_t)(inc) << 16) | ((uint32_t)(id) & 0x1FFFu))

#endif
