# HOST WINDOW
WINDOW_MASK = (1 << 21) - 1
PAGE = 0x1000
PRIV_BASE = 0x100000
CTX_BASE = 0x100000
GLOBAL_BASE = 0x108000
TEARDOWN_BASE = 0x109000
ERRLOG_BASE = 0x10A000
COUNTER_BASE = 0x10B000

# User page
CHAN_STRIDE = 0x100
CH_PAYLOAD = 0x000
CH_COMMAND = 0x040
CH_DST_VA = 0x040
CH_LAUNCH = 0x048
CH_STATUS = 0x080
DB_LINE = 0x400
DB_TAIL = 0x400
DB_HEAD = 0x408
MBX_LINE = 0x440
MBX_HEAD = 0x440
MBX_TAIL = 0x448
CQ_LINE = 0x480
CQ_HEAD = 0x480
CQ_TAIL = 0x488

# Context line
CTX_CTRL = 0x00
CTX_DESC_BASE = 0x08
CTX_SIZES = 0x10
CTX_MBX_BASE = 0x18
CTX_CQ_BASE = 0x20

# Global registers: name -> (offset, width in bits, reset, writable)
GLOBALS = {
    "NODE_ID": (0x000, 16, 0, True),
    "INCARNATION": (0x008, 16, 0, True),
    "TIMEOUT": (0x010, 24, 16384, True),
    "BACKOFF_BASE": (0x018, 24, 4096, True),
    "BACKOFF_MAX": (0x020, 4, 4, True),
    "RETRY_LIMIT": (0x028, 4, 8, True),
    "LIFETIME": (0x030, 32, 1048576, True),
    "FABRIC_LAT": (0x038, 24, 4096, True),
    "RX_HOLD": (0x040, 24, 2048, True),
    "READ_TIMEOUT": (0x048, 32, 4194304, True),
    "PATH_FAIL_CNT": (0x050, 8, 4, True),
    "PATH_HOLDDOWN": (0x058, 24, 65536, True),
    "PATH_ENABLE": (0x060, 16, None, True),  # reset: every path of the build
    "PATH_STATUS": (0x068, 16, 0, False),
    "STATUS": (0x070, 2, 0, False),
    "BUILD": (0x078, 64, None, False),
    "TIME": (0x080, 32, 0, False),
    "DRAIN": (0x088, 24, 20480, True),
    "OP_DEADLINE": (0x090, 31, 33554432, True),
}
GLOBAL_BY_OFFSET = {spec[0]: name for name, spec in GLOBALS.items()}
GLOBAL_END = 0x098

TD_START = 0x109000
TD_STATUS = 0x109008
LOG_POP = 0x10A000
LOG_TAG = 0x10A008
LOG_OVERFLOW = 0x10A010
LOG_DEPTH = 32

COUNTERS = (
    "HOST_SLVERR PKT_LAUNCH PKT_BAD_CMD TX_PACKETS TX_FLITS RX_PACKETS RX_CRC_ERR RX_BAD_OPCODE "
    "RX_BAD_LEN RX_BAD_NODE RX_BAD_VI RX_BAD_FRAMING ACK_RX NACK_RX STALE_ANSWER RETRANSMIT TIMEOUT "
    "RETRY_EXHAUSTED MBX_EXPIRED WRITE_RX NACK_PROT_TX NACK_FAULT_TX MBX_RX MBX_DELIVERED MBX_DUP "
    "MBX_NACK_PROT MBX_NACK_FULL MBX_NACK_BUSY MBX_NACK_FAULT MBX_QUIET_DROP MBX_HOLD_DROP RX_HOLD_DROP "
    "PATH_FAILED RESP_NO_ACK_SLOT READ_STALE RDMA_DONE ECC_CORRECTED ECC_UNCORRECTED STALE_INCARNATION "
    "SERVED_BUSY ANSWER_DROPPED"
).split()
COUNTER_INDEX = {name: index for index, name in enumerate(COUNTERS)}


def counter_addr(name):
    return COUNTER_BASE + 8 * COUNTER_INDEX[name]


def global_addr(name):
    return GLOBAL_BASE + GLOBALS[name][0]


def user_addr(vi, offset):
    return vi * PAGE + offset


def chan_addr(vi, chan, offset):
    return vi * PAGE + chan * CHAN_STRIDE + offset


def ctx_addr(vi, offset=0):
    return CTX_BASE + vi * 0x40 + offset


# Channel states and status codes
IDLE, ONGOING, ACKED, NACKED, TIMEOUT = range(5)
STATE_NAMES = ("IDLE", "ONGOING", "ACKED", "NACKED", "TIMEOUT")
ST_OK, ST_PROT, ST_FAULT, ST_SRC_FAULT, ST_TIMEOUT, ST_FULL, ST_BUSY, ST_BAD_DESC = range(8)
ST_ECC = 9
NACK_TO_STATUS = {1: ST_PROT, 2: ST_FAULT, 3: ST_FULL, 4: ST_BUSY}

# SLVERR reasons
R_PRIV_AREA = 1
R_USER_PAGE = 2
R_NO_REGISTER = 3
R_READ_ONLY = 4
R_ONGOING = 5
R_CTX_ENABLED = 6
R_TEARDOWN = 7
R_LAUNCH_STROBE = 8
R_RING_RANGE = 9

# Error log record types
LOG_HOST_SLVERR = 1

# Fault codes on BUSER and RUSER
MF_NONE, MF_PAGE, MF_PERM, MF_OTHER = range(4)


def launch_word(dst_node, dst_vi, size, mailbox):
    return (dst_node & 0xFFFF) | (dst_vi & 0xFF) << 16 | (size & 0x7F) << 24 | (int(bool(mailbox)) << 31)
