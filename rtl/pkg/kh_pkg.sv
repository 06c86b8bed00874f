// Shared widths, packet format, register map and inter-unit types.
package kh_pkg;

  // FIXED WIDTHS
  localparam int unsigned NODE_W = 16;
  localparam int unsigned VI_W = 8;
  localparam int unsigned PDID_W = 16;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned VA_W = 48;
  localparam int unsigned INC_W = 16;  // incarnation
  localparam int unsigned PATH_W = 4;
  localparam int unsigned CHAN_W = 2;
  localparam int unsigned NUM_CHAN = 4;  // packetizer channels per VI
  localparam int unsigned LEN_W = 32;
  localparam int unsigned TIME_W = 32;  // free-running cycle counter
  localparam int unsigned REQ_TIME_W = 25;  // request time of a copy, compared modulo 2^25
  localparam int unsigned DEADLINE_W = 31;  // OP_DEADLINE, below half the TIME period
  localparam int unsigned TICK_SHIFT = 8;  // deadlines are kept in units of 256 cycles
  localparam int unsigned TICK_W = TIME_W - TICK_SHIFT;

  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned MAX_PAYLOAD_FLITS = 16;
  localparam int unsigned MAX_PKT_FLITS = MAX_PAYLOAD_FLITS + 1;
  localparam int unsigned FLIT_CNT_W = 5;
  localparam int unsigned PKT_BYTES = 1024;  // RDMA packet payload
  localparam int unsigned MBX_BYTES = 64;

  // Tag {attempt, generation, index}
  localparam int unsigned TAG_INDEX_W = 12;
  localparam int unsigned TAG_GEN_W = 16;
  localparam int unsigned TAG_ATTEMPT_W = 4;

  // Fabric
  localparam int unsigned NUM_VC = 2;
  localparam int unsigned RX_CREDITS = 64;  // flits per VC
  localparam int unsigned CREDIT_W = 7;

  // Memory master
  localparam int unsigned MEM_ID_W = 5;
  localparam int unsigned MEM_ADDR_W = VA_W;
  localparam int unsigned MEM_MAX_RD = 32;
  localparam int unsigned MEM_MAX_WR = 32;
  localparam int unsigned MEM_CLIENT_TAG_W = 8;

  // Host slave
  localparam int unsigned HOST_ADDR_W = 32;
  localparam int unsigned HOST_ID_W = 8;

  // BUILD DEFAULTS (large build; the small build overrides at the top level)
  localparam int unsigned LARGE_NUM_VI = 256;
  localparam int unsigned LARGE_NUM_TRACK = 1024;
  localparam int unsigned LARGE_NUM_PATH = 16;
  localparam int unsigned LARGE_NUM_DEDUP = 4096;
  localparam int unsigned LARGE_NUM_MSG = 128;
  localparam int unsigned LARGE_NUM_RCHUNK = 64;
  localparam int unsigned LARGE_NUM_SERVED = 64;

  localparam int unsigned SMALL_NUM_VI = 32;
  localparam int unsigned SMALL_NUM_TRACK = 128;
  localparam int unsigned SMALL_NUM_PATH = 4;
  localparam int unsigned SMALL_NUM_DEDUP = 512;
  localparam int unsigned SMALL_NUM_MSG = 32;
  localparam int unsigned SMALL_NUM_RCHUNK = 16;
  localparam int unsigned SMALL_NUM_SERVED = 16;

  localparam int unsigned DEDUP_WAYS = 4;

  // OPCODES
  typedef enum logic [7:0] {
    OP_NONE      = 8'd0,
    OP_WRITE     = 8'd1,
    OP_MBX       = 8'd2,
    OP_READ_REQ  = 8'd3,
    OP_READ_RESP = 8'd4,
    OP_READ_ERR  = 8'd5,
    OP_ACK       = 8'd6,
    OP_NACK      = 8'd7
  } kh_opcode_e;

  // Read data and answers travel on VC1, requests on VC0. Written without inside, because the
  // netlist benches compile this package in Icarus, which does not support it.
  function automatic logic opcode_vc(kh_opcode_e opcode);
    return opcode == OP_READ_RESP || opcode == OP_READ_ERR || opcode == OP_ACK || opcode == OP_NACK;
  endfunction

  typedef enum logic [7:0] {
    NACK_NONE  = 8'd0,
    NACK_PROT  = 8'd1,
    NACK_FAULT = 8'd2,
    NACK_FULL  = 8'd3,
    NACK_BUSY  = 8'd4,
    NACK_STALE = 8'd5
  } kh_nack_e;

  // Completion and channel status codes
  typedef enum logic [7:0] {
    ST_OK        = 8'd0,
    ST_PROT      = 8'd1,
    ST_FAULT     = 8'd2,
    ST_SRC_FAULT = 8'd3,
    ST_TIMEOUT   = 8'd4,
    ST_FULL      = 8'd5,
    ST_BUSY      = 8'd6,
    ST_BAD_DESC  = 8'd7,
    ST_FLUSHED   = 8'd8,
    ST_ECC       = 8'd9,
    ST_STALE     = 8'd10
  } kh_status_e;

  typedef enum logic [2:0] {
    CH_IDLE    = 3'd0,
    CH_ONGOING = 3'd1,
    CH_ACKED   = 3'd2,
    CH_NACKED  = 3'd3,
    CH_TIMEOUT = 3'd4
  } kh_chan_state_e;

  // Memory fault code on RUSER and BUSER
  typedef enum logic [1:0] {
    MFLT_NONE  = 2'd0,
    MFLT_PAGE  = 2'd1,
    MFLT_PERM  = 2'd2,
    MFLT_OTHER = 2'd3
  } kh_mem_fault_e;

  typedef enum logic [7:0] {
    DESC_WRITE = 8'd1,
    DESC_READ  = 8'd2
  } kh_desc_op_e;

  // TAG
  typedef struct packed {
    logic [TAG_ATTEMPT_W-1:0] attempt;
    logic [TAG_GEN_W-1:0]     gen;
    logic [TAG_INDEX_W-1:0]   index;
  } kh_tag_t;

  // HEAD FLIT
  // Declared from byte 63 down to byte 0, so byte N of the flit sits in
  // bits [8N+7:8N] of the 512-bit word.
  typedef struct packed {
    logic [31:0]       crc;       // bytes 60..63
    logic [127:0]      reserved;  // bytes 44..59
    logic [31:0]       read_tag;  // bytes 40..43
    logic [INC_W-1:0]  peer_inc;  // bytes 38..39
    logic [INC_W-1:0]  inc;       // bytes 36..37
    logic [LEN_W-1:0]  len;       // bytes 32..35
    logic [63:0]       aux_va;    // bytes 24..31
    logic [63:0]       va;        // bytes 16..23
    kh_tag_t           tag;       // bytes 12..15
    logic [7:0]        flags;     // byte 11
    logic [7:0]        path;      // byte 10
    logic [PDID_W-1:0] pdid;      // bytes 8..9
    logic [VI_W-1:0]   src_vi;    // byte 7
    logic [VI_W-1:0]   dst_vi;    // byte 6
    logic [NODE_W-1:0] src_node;  // bytes 4..5
    logic [NODE_W-1:0] dst_node;  // bytes 2..3
    kh_nack_e          nack;      // byte 1
    kh_opcode_e        opcode;    // byte 0
  } kh_head_t;

  // Read tag {chunk generation, chunk index}
  localparam int unsigned RTAG_INDEX_W = 8;
  localparam int unsigned RTAG_GEN_W = 24;
  // Low chunk generation bits kept beside the index in a READ_REQ's owner number
  localparam int unsigned OWN_CHUNK_GEN_W = 24 - RTAG_INDEX_W;

  // Flit on the fabric port
  typedef struct packed {
    logic              head;
    logic              tail;
    logic [DATA_W-1:0] data;
  } kh_flit_t;

  function automatic logic [FLIT_CNT_W-1:0] payload_flits(input logic [5:0] va_low,
                                                          input logic [LEN_W-1:0] len);
    logic [LEN_W:0] span;
    span = {1'b0, len} + {{(LEN_W - 5) {1'b0}}, va_low} + (LEN_W + 1)'(BEAT_BYTES - 1);
    return (len == '0) ? '0 : FLIT_CNT_W'(span >> 6);
  endfunction

  // HOST WINDOW
  // User pages at 0x000000 + VI * 4 KiB, privileged area at 0x100000.
  localparam logic [HOST_ADDR_W-1:0] PRIV_BASE = 32'h0010_0000;
  localparam logic [HOST_ADDR_W-1:0] CTX_BASE = 32'h0010_0000;  // VI * 64
  localparam logic [HOST_ADDR_W-1:0] GLOBAL_BASE = 32'h0010_8000;
  localparam logic [HOST_ADDR_W-1:0] TEARDOWN_BASE = 32'h0010_9000;
  localparam logic [HOST_ADDR_W-1:0] ERRLOG_BASE = 32'h0010_A000;
  localparam logic [HOST_ADDR_W-1:0] COUNTER_BASE = 32'h0010_B000;
  localparam int unsigned WINDOW_W = 21;  // 2 MiB window, upper bits ignored

  // User page line offsets (64-byte lines)
  localparam logic [11:0] UPG_CHAN_STRIDE = 12'h100;
  localparam logic [11:0] UPG_PAYLOAD = 12'h000;
  localparam logic [11:0] UPG_COMMAND = 12'h040;
  localparam logic [11:0] UPG_STATUS = 12'h080;
  localparam logic [11:0] UPG_DOORBELL = 12'h400;
  localparam logic [11:0] UPG_MBX = 12'h440;
  localparam logic [11:0] UPG_CQ = 12'h480;

  // Global register word index (64-bit words from GLOBAL_BASE)
  typedef enum logic [5:0] {
    G_NODE_ID       = 6'd0,
    G_INCARNATION   = 6'd1,
    G_TIMEOUT       = 6'd2,
    G_BACKOFF_BASE  = 6'd3,
    G_BACKOFF_MAX   = 6'd4,
    G_RETRY_LIMIT   = 6'd5,
    G_LIFETIME      = 6'd6,
    G_FABRIC_LAT    = 6'd7,
    G_RX_HOLD       = 6'd8,
    G_READ_TIMEOUT  = 6'd9,
    G_PATH_FAIL_CNT = 6'd10,
    G_PATH_HOLDDOWN = 6'd11,
    G_PATH_ENABLE   = 6'd12,
    G_PATH_STATUS   = 6'd13,
    G_STATUS        = 6'd14,
    G_BUILD         = 6'd15,
    G_TIME          = 6'd16,
    G_DRAIN         = 6'd17,
    G_OP_DEADLINE   = 6'd18
  } kh_global_e;

  localparam int unsigned NUM_GLOBAL_WORDS = 19;

  // COUNTERS
  // Each counter has exactly one unit that drives its increment.
  typedef enum logic [5:0] {
    CTR_HOST_SLVERR       = 6'd0,   // kh_host_if
    CTR_PKT_LAUNCH        = 6'd1,   // kh_pkt
    CTR_PKT_BAD_CMD       = 6'd2,   // kh_pkt
    CTR_TX_PACKETS        = 6'd3,   // kh_net
    CTR_TX_FLITS          = 6'd4,   // kh_net
    CTR_RX_PACKETS        = 6'd5,   // kh_fmt
    CTR_RX_CRC_ERR        = 6'd6,   // kh_fmt
    CTR_RX_BAD_OPCODE     = 6'd7,   // kh_fmt
    CTR_RX_BAD_LEN        = 6'd8,   // kh_fmt
    CTR_RX_BAD_NODE       = 6'd9,   // kh_fmt
    CTR_RX_BAD_VI         = 6'd10,  // kh_fmt
    CTR_RX_BAD_FRAMING    = 6'd11,  // kh_fmt
    CTR_ACK_RX            = 6'd12,  // kh_rel
    CTR_NACK_RX           = 6'd13,  // kh_rel
    CTR_STALE_ANSWER      = 6'd14,  // kh_rel
    CTR_RETRANSMIT        = 6'd15,  // kh_rel
    CTR_TIMEOUT           = 6'd16,  // kh_rel
    CTR_RETRY_EXHAUSTED   = 6'd17,  // kh_rel
    CTR_MBX_EXPIRED       = 6'd18,  // kh_net
    CTR_WRITE_RX          = 6'd19,  // kh_rx
    CTR_NACK_PROT_TX      = 6'd20,  // kh_rx
    CTR_NACK_FAULT_TX     = 6'd21,  // kh_rx
    CTR_MBX_RX            = 6'd22,  // kh_mbx
    CTR_MBX_DELIVERED     = 6'd23,  // kh_mbx
    CTR_MBX_DUP           = 6'd24,  // kh_mbx
    CTR_MBX_NACK_PROT     = 6'd25,  // kh_mbx
    CTR_MBX_NACK_FULL     = 6'd26,  // kh_mbx
    CTR_MBX_NACK_BUSY     = 6'd27,  // kh_mbx
    CTR_MBX_NACK_FAULT    = 6'd28,  // kh_mbx
    CTR_MBX_QUIET_DROP    = 6'd29,  // kh_mbx
    CTR_MBX_HOLD_DROP     = 6'd30,  // kh_mbx
    CTR_RX_HOLD_DROP      = 6'd31,  // kh_rx
    CTR_PATH_FAILED       = 6'd32,  // kh_net
    CTR_RESP_NO_ACK_SLOT  = 6'd33,  // kh_rx
    CTR_READ_STALE        = 6'd34,  // kh_rx
    CTR_RDMA_DONE         = 6'd35,  // kh_cq
    CTR_ECC_CORRECTED     = 6'd36,  // kh_err
    CTR_ECC_UNCORRECTED   = 6'd37,  // kh_err
    CTR_STALE_INCARNATION = 6'd38,  // kh_rel
    CTR_SERVED_BUSY       = 6'd39,  // kh_rx
    CTR_ANSWER_DROPPED    = 6'd40   // kh_rel
  } kh_counter_e;

  localparam int unsigned NUM_COUNTERS = 41;
  localparam int unsigned COUNTER_W = 32;

  typedef logic [NUM_COUNTERS-1:0] kh_ctr_vec_t;

  // ERROR LOG
  typedef enum logic [7:0] {
    LOG_HOST_SLVERR = 8'd1,
    LOG_RX_DROP     = 8'd2,
    LOG_NACK_SENT   = 8'd3,
    LOG_PKT_FAILED  = 8'd4,
    LOG_MBX_FAULT   = 8'd5,
    LOG_ECC_UNCORR  = 8'd6,
    LOG_PATH_FAILED = 8'd7,
    LOG_MSG_FAILED  = 8'd8
  } kh_log_type_e;

  typedef struct packed {
    kh_log_type_e      kind;
    logic [VI_W-1:0]   vi;
    logic [NODE_W-1:0] node;
    logic [31:0]       tag;
    logic [7:0]        code;
  } kh_log_rec_t;

  // REGISTER BUS
  typedef enum logic [3:0] {
    RB_NONE     = 4'd0,
    RB_PAYLOAD  = 4'd1,
    RB_COMMAND  = 4'd2,
    RB_STATUS   = 4'd3,
    RB_DOORBELL = 4'd4,
    RB_MBX      = 4'd5,
    RB_CQ       = 4'd6,
    RB_CONTEXT  = 4'd7,
    RB_GLOBAL   = 4'd8,
    RB_TEARDOWN = 4'd9,
    RB_ERRLOG   = 4'd10,
    RB_COUNTER  = 4'd11
  } kh_rb_region_e;

  // One decoded 64-byte line access per cycle, broadcast to every unit.
  typedef struct packed {
    logic              valid;
    logic              write;
    logic              priv;
    kh_rb_region_e     region;
    logic [VI_W-1:0]   vi;
    logic [CHAN_W-1:0] chan;
    logic [5:0]        line;    // line within a privileged 4 KiB block
    logic [DATA_W-1:0] wdata;
    logic [STRB_W-1:0] wstrb;
  } kh_rb_req_t;

  // Every unit answers two cycles after the request, with zeros where it
  // does not own the region.
  typedef struct packed {
    logic              err;
    logic [DATA_W-1:0] rdata;
  } kh_rb_rsp_t;

  localparam int unsigned RB_LATENCY = 2;

  // PER-VI CONTEXT (privileged context line)
  typedef struct packed {
    logic [4:0]        cq_log2;
    logic [VA_W-1:0]   cq_base;
    logic [4:0]        mbx_log2;
    logic [VA_W-1:0]   mbx_base;
    logic [4:0]        desc_log2;
    logic [VA_W-1:0]   desc_base;
    logic [ASID_W-1:0] asid;
    logic [PDID_W-1:0] pdid;
    logic              enable;
  } kh_vi_ctx_t;

  // GLOBAL CONFIGURATION (held by kh_host_if, broadcast as flops)
  typedef struct packed {
    logic [DEADLINE_W-1:0] op_deadline;       // on top, so the older fields keep their bits
    logic [NODE_W-1:0]     node_id;
    logic [INC_W-1:0]      incarnation;
    logic [23:0]           timeout;
    logic [23:0]           backoff_base;
    logic [3:0]            backoff_max;
    logic [3:0]            retry_limit;
    logic [TIME_W-1:0]     lifetime;
    logic [23:0]           fabric_lat;
    logic [23:0]           rx_hold;
    logic [TIME_W-1:0]     read_timeout;
    logic [7:0]            path_fail_cnt;
    logic [23:0]           path_holddown;
    logic [15:0]           path_enable;
    logic [23:0]           drain;
    logic                  lifetime_written;  // G_LIFETIME written since reset
  } kh_cfg_t;

  // TEARDOWN
  // ecc marks a teardown started by an uncorrectable error in a context word
  // of the VI, whose operations then end with ST_ECC where they report.
  typedef struct packed {
    logic            ecc;
    logic            valid;
    logic [VI_W-1:0] vi;
  } kh_teardown_t;

  // ECC REPORTS (every unit with protected RAMs to kh_err)
  localparam int unsigned ECC_CNT_W = 3;
  localparam int unsigned ECC_INDEX_W = 16;

  // One report per unit and cycle. Counts cover every protected read of the
  // cycle, and ram and index name one uncorrectable read among them.
  typedef struct packed {
    logic [ECC_CNT_W-1:0]   corrected;    // single-bit errors corrected
    logic [ECC_CNT_W-1:0]   uncorrected;  // double-bit errors detected
    logic [7:0]             ram;          // ECC_RAM_* of the logged error
    logic [ECC_INDEX_W-1:0] index;        // its word index
    logic                   disable_vi;   // index is a VI whose context word was hit
  } kh_ecc_rpt_t;

  // Report sources, in the order of kh_err's i_ecc
  localparam int unsigned ECC_SRC_HOST = 0;
  localparam int unsigned ECC_SRC_PKT = 1;
  localparam int unsigned ECC_SRC_REL = 2;
  localparam int unsigned ECC_SRC_RX = 3;
  localparam int unsigned ECC_SRC_TX = 4;
  localparam int unsigned ECC_SRC_MBX = 5;
  localparam int unsigned ECC_SRC_CQ = 6;
  localparam int unsigned NUM_ECC_SRC = 7;

  // RAM identifiers in the error log, eight per unit. A unit may give the
  // unused codes of its own range to further RAMs in its unit package.
  localparam logic [7:0] ECC_RAM_HOST_CTX = 8'h01;  // privileged context lines
  localparam logic [7:0] ECC_RAM_PKT_CTX = 8'h08;  // PDID copy
  localparam logic [7:0] ECC_RAM_REL_TRACK = 8'h10;  // tracking table
  localparam logic [7:0] ECC_RAM_REL_DEPART = 8'h11;  // departure times
  localparam logic [7:0] ECC_RAM_REL_FREE = 8'h12;  // free list with generations
  localparam logic [7:0] ECC_RAM_REL_NEXT = 8'h13;  // timer next pointers
  localparam logic [7:0] ECC_RAM_REL_MSG = 8'h14;  // message records
  localparam logic [7:0] ECC_RAM_REL_VI = 8'h15;  // per-VI live counts
  localparam logic [7:0] ECC_RAM_RX_CTX = 8'h18;  // PDID and ASID copy
  localparam logic [7:0] ECC_RAM_RX_RTAB = 8'h19;  // read chunk table
  localparam logic [7:0] ECC_RAM_TX_CTX = 8'h20;  // descriptor ring context and pointers
  localparam logic [7:0] ECC_RAM_TX_MSG = 8'h21;  // message table
  localparam logic [7:0] ECC_RAM_TX_JOB = 8'h22;  // served read jobs
  localparam logic [7:0] ECC_RAM_TX_DEAD = 8'h23;  // message and job deadlines
  localparam logic [7:0] ECC_RAM_MBX_CTX = 8'h28;  // mailbox context copy
  localparam logic [7:0] ECC_RAM_MBX_PTR = 8'h29;  // mailbox ring pointers
  localparam logic [7:0] ECC_RAM_MBX_WAY0 = 8'h2A;  // dedup ways 0 to 3 follow
  localparam logic [7:0] ECC_RAM_CQ_CTX = 8'h30;  // CQ context and ring pointers

  // TRACKING ENTRY OWNER
  typedef enum logic [1:0] {
    OWN_PKT    = 2'd0,  // packetizer channel {vi, chan}
    OWN_MSG    = 2'd1,  // RDMA write packet {message, packet number}
    OWN_SERVED = 2'd2,  // served read packet {job, packet number}
    OWN_CHUNK  = 2'd3   // READ_REQ of a local read chunk
  } kh_owner_kind_e;

  typedef struct packed {
    kh_owner_kind_e kind;
    logic [7:0]     slot;    // {vi} for packets of a channel, message, job or chunk index
    logic [23:0]    number;  // channel for kh_pkt, {chunk gen, index} for a READ_REQ, packet number
  } kh_owner_t;

  // TX PACKET DESCRIPTOR (kh_pkt, kh_tx into kh_fmt)
  // Payload beats follow on the source's data channel, already placed at
  // destination alignment.
  typedef struct packed {
    kh_status_e            err_code;     // READ_ERR status, in the head's nack byte
    kh_opcode_e            opcode;
    logic [NODE_W-1:0]     dst_node;
    logic [VI_W-1:0]       dst_vi;
    logic [VI_W-1:0]       src_vi;
    logic [PDID_W-1:0]     pdid;
    kh_tag_t               tag;
    logic [VA_W-1:0]       va;
    logic [VA_W-1:0]       aux_va;
    logic [LEN_W-1:0]      len;
    logic [31:0]           read_tag;
    logic [INC_W-1:0]      peer_inc;
    kh_owner_t             owner;
    logic [15:0]           msg_gen;      // message generation, checked at allocation
    logic                  retransmit;   // attempt > 0, entry already allocated
    logic                  avoid_valid;
    logic [PATH_W-1:0]     avoid_path;   // path of the failed attempt
    logic [TIME_W-1:0]     first_time;   // first departure, for the mailbox retry stop
    logic [REQ_TIME_W-1:0] req_time;     // resend: cycle its launcher took the request
  } kh_tx_desc_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
  } kh_beat_t;

  // ANSWER REQUEST (kh_rx, kh_mbx into kh_fmt)
  typedef struct packed {
    logic              nack;
    kh_nack_e          code;
    logic [NODE_W-1:0] dst_node;  // requester
    logic [VI_W-1:0]   dst_vi;
    logic [VI_W-1:0]   src_vi;
    logic [PATH_W-1:0] path;      // path of the answered packet
    kh_tag_t           tag;       // echoed
    logic [INC_W-1:0]  inc;       // echoed
  } kh_answer_t;

  // LAUNCH EVENT (kh_fmt into kh_rel, no backpressure)
  // An entry is written here before its head flit can leave kh_net.
  typedef struct packed {
    kh_tag_t           tag;
    logic              first;       // blind-write allocation
    logic [PATH_W-1:0] path;
    kh_owner_t         owner;
    logic [15:0]       msg_gen;
    logic              mbx;
    logic [VI_W-1:0]   vi;
    logic [TIME_W-1:0] time_stamp;
  } kh_launch_t;

  // FREE TAG OFFER (kh_rel to a launcher)
  typedef struct packed {
    logic [TAG_INDEX_W-1:0] index;
    logic [TAG_GEN_W-1:0]   gen;
  } kh_tag_offer_t;

  // ANSWER RECEIVED (kh_fmt RX into kh_rel, only after a good CRC)
  typedef struct packed {
    logic              nack;
    kh_nack_e          code;
    kh_tag_t           tag;
    logic [INC_W-1:0]  inc;
    logic [PATH_W-1:0] path;
    logic [NODE_W-1:0] src_node;
  } kh_answer_rx_t;

  // RESEND REQUEST (kh_rel to kh_pkt or kh_tx)
  typedef struct packed {
    kh_owner_t         owner;
    kh_tag_t           tag;         // attempt already advanced
    logic [PATH_W-1:0] avoid_path;
    logic [TIME_W-1:0] first_time;
  } kh_resend_t;

  // LAUNCHER CANCEL (kh_pkt or kh_tx to kh_rel: resend dropped before departure)
  typedef struct packed {
    logic    page_fault;  // source read page-faulted, send again after backoff
    kh_tag_t tag;
  } kh_cancel_t;

  // CHANNEL COMPLETION (kh_rel to kh_pkt)
  typedef struct packed {
    logic [VI_W-1:0]   vi;
    logic [CHAN_W-1:0] chan;
    kh_chan_state_e    state;
    kh_status_e        code;
  } kh_chan_done_t;

  // DEPARTURE REPORT (kh_net to kh_rel)
  typedef struct packed {
    kh_tag_t           tag;
    logic              expired;     // mailbox copy dropped at its retry stop
    logic [TIME_W-1:0] time_stamp;
  } kh_depart_t;

  // PATH REPORT (kh_rel to kh_net)
  typedef struct packed {
    logic              timeout;  // 0: answered
    logic [PATH_W-1:0] path;
  } kh_path_rpt_t;

  // RX PACKET (kh_fmt RX into a consumer buffer)
  typedef struct packed {
    kh_head_t          head;
    logic [TIME_W-1:0] arrival;  // head flit arrival time
  } kh_rx_head_t;

  typedef struct packed {
    logic head;
    logic tail;
    logic [DATA_W-1:0] data;
  } kh_rx_flit_t;

  // MEMORY CLIENT PORTS
  typedef struct packed {
    logic [MEM_ADDR_W-1:0]       addr;
    logic [7:0]                  len;   // beats - 1
    logic [ASID_W-1:0]           asid;
    logic [MEM_CLIENT_TAG_W-1:0] tag;
  } kh_mem_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } kh_mem_wbeat_t;

  typedef struct packed {
    logic [MEM_CLIENT_TAG_W-1:0] tag;
    logic [DATA_W-1:0]           data;
    logic                        last;
    kh_mem_fault_e               fault;
  } kh_mem_rbeat_t;

  typedef struct packed {
    logic [MEM_CLIENT_TAG_W-1:0] tag;
    kh_mem_fault_e               fault;
  } kh_mem_bresp_t;

  // Memory clients, control class first
  typedef enum logic [2:0] {
    MC_DESC = 3'd0,  // kh_tx descriptor fetch (read, control)
    MC_MBX  = 3'd1,  // kh_mbx slot write (write, control)
    MC_CQ   = 3'd2,  // kh_cq record write (write, control)
    MC_SRC  = 3'd3,  // kh_tx source read (read, bulk)
    MC_RXW  = 3'd4   // kh_rx receive write (write, bulk)
  } kh_mem_client_e;

  // TX STREAM SIDEBAND (kh_fmt to kh_net, valid with the head flit)
  typedef struct packed {
    logic [FLIT_CNT_W-1:0] nflits;      // head plus payload flits
    logic                  tracked;     // has a tracking entry
    kh_tag_t               tag;
    logic                  mbx;
    logic [TIME_W-1:0]     first_time;  // first departure of a retransmitted copy
    logic                  first;       // first copy, first_time not yet set
    logic [REQ_TIME_W-1:0] req_time;    // launch or resend request, for the copy age bound
  } kh_tx_side_t;

  // MESSAGE EVENTS (kh_tx and kh_rx with kh_rel)
  typedef struct packed {
    logic [7:0]  slot;
    logic [15:0] gen;
    logic [23:0] count;  // packets or chunks launched
  } kh_final_t;

  typedef struct packed {
    logic [7:0]  slot;
    logic [15:0] gen;
    logic        dead;  // from a dead record: stops whatever message is open on the slot
  } kh_msg_ref_t;

  typedef struct packed {
    logic [7:0]  slot;
    logic [15:0] gen;
    kh_status_e  status;
  } kh_msg_done_t;

  // TEARDOWN STATE (kh_err to kh_host_if)
  typedef struct packed {
    logic            busy;
    logic [VI_W-1:0] vi;
  } kh_td_state_t;

  // RDMA: SERVED READ JOB (kh_rx at the owner to kh_tx)
  typedef struct packed {
    logic [VA_W-1:0]   src_va;     // owner's source VA
    logic [VA_W-1:0]   dst_va;     // initiator's destination VA
    logic [LEN_W-1:0]  len;
    logic [NODE_W-1:0] peer_node;  // initiator
    logic [VI_W-1:0]   peer_vi;
    logic [VI_W-1:0]   vi;         // owner VI named in the READ_REQ
    logic [PDID_W-1:0] pdid;
    logic [INC_W-1:0]  peer_inc;   // initiator's incarnation, echoed in READ_RESP
    logic [31:0]       read_tag;
    logic [PATH_W-1:0] path;
  } kh_served_job_t;

  // RDMA: LOCAL READ CHUNK (kh_rx offers a free read-table entry, kh_tx opens it)
  typedef struct packed {
    logic [RTAG_INDEX_W-1:0] index;
    logic [RTAG_GEN_W-1:0]   gen;
  } kh_chunk_offer_t;

  typedef struct packed {
    logic [RTAG_INDEX_W-1:0] index;
    logic [RTAG_GEN_W-1:0]   gen;
    logic [VA_W-1:0]         va;        // local destination VA of the chunk
    logic [LEN_W-1:0]        len;       // at most 64 KiB, within one 64 KiB block
    logic [VI_W-1:0]         vi;
    logic [ASID_W-1:0]       asid;
    logic [7:0]              msg_slot;
    logic [15:0]             msg_gen;
  } kh_chunk_open_t;

  // RDMA: CQ slot reservation and record (kh_tx to kh_cq)
  typedef struct packed {
    logic [VI_W-1:0]  vi;
    logic [63:0]      cookie;
    logic [31:0]      desc_index;
    logic [7:0]       opcode;
    kh_status_e       status;
    logic [LEN_W-1:0] len;
  } kh_cq_rec_t;

  // RDMA: close a local read chunk whose READ_REQ failed (kh_rel to kh_rx)
  typedef struct packed {
    logic [RTAG_INDEX_W-1:0]    index;
    logic [OWN_CHUNK_GEN_W-1:0] gen;       // low bits of the chunk generation
    logic [7:0]                 msg_slot;
    logic [15:0]                msg_gen;
    kh_status_e                 status;
  } kh_chunk_abort_t;

endpackage
