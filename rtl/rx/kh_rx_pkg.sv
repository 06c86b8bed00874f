// Receive engine sizes and internal records.
package kh_rx_pkg;
  import kh_pkg::*;

  localparam int unsigned RX_NUM_SLOT = 4;  // packet buffer slots of 16 payload flits, per VC
  localparam int unsigned RX_SLOT_W = $clog2(RX_NUM_SLOT);
  localparam int unsigned RX_BEAT_W = $clog2(MAX_PAYLOAD_FLITS);
  localparam int unsigned RX_BUF_DEPTH = RX_NUM_SLOT * MAX_PAYLOAD_FLITS;
  localparam int unsigned RX_BUF_ADDR_W = RX_SLOT_W + RX_BEAT_W;
  localparam int unsigned RX_NUM_ENTRY = 16;  // packets waiting for B responses
  localparam int unsigned RX_ENTRY_W = $clog2(RX_NUM_ENTRY);
  localparam int unsigned RX_VC0_ENTRIES = 12;  // the rest stay free for READ_RESP
  localparam int unsigned RX_LEN_W = 17;  // READ_REQ asks up to 64 KiB
  localparam int unsigned RX_ANS1_DEPTH = 16;  // VC1 answer slots, reserved at the head
  localparam int unsigned BLOCK_W = 6;  // 1 KiB blocks of a 64 KiB chunk
  localparam int unsigned CHUNK_OFS_W = 16;

  // Head fields kept per buffer slot
  typedef struct packed {
    kh_opcode_e          opcode;
    logic [7:0]          nack;      // READ_ERR status
    logic [NODE_W-1:0]   src_node;
    logic [VI_W-1:0]     dst_vi;
    logic [VI_W-1:0]     src_vi;
    logic [PDID_W-1:0]   pdid;
    logic [PATH_W-1:0]   path;
    kh_tag_t             tag;
    logic [VA_W-1:0]     va;
    logic [VA_W-1:0]     aux_va;
    logic [RX_LEN_W-1:0] len;
    logic [INC_W-1:0]    inc;
    logic [INC_W-1:0]    peer_inc;
    logic [31:0]         read_tag;
    logic [TIME_W-1:0]   arrival;
  } kh_rx_pkt_t;

  // The CRC, flags and reserved bytes of the head are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic kh_rx_pkt_t rx_pkt(input kh_head_t head, input logic [TIME_W-1:0] arrival);
    /* verilator lint_on UNUSEDSIGNAL */
    kh_rx_pkt_t pkt;
    pkt.opcode = head.opcode;
    pkt.nack = 8'(head.nack);
    pkt.src_node = head.src_node;
    pkt.dst_vi = head.dst_vi;
    pkt.src_vi = head.src_vi;
    pkt.pdid = head.pdid;
    pkt.path = head.path[PATH_W-1:0];
    pkt.tag = head.tag;
    pkt.va = head.va[VA_W-1:0];
    pkt.aux_va = head.aux_va[VA_W-1:0];
    pkt.len = head.len[RX_LEN_W-1:0];
    pkt.inc = head.inc;
    pkt.peer_inc = head.peer_inc;
    pkt.read_tag = head.read_tag;
    pkt.arrival = arrival;
    return pkt;
  endfunction

  // Accepted packet handed to the write engine
  typedef struct packed {
    logic                  vc1;       // buffer of VC1 (READ_RESP)
    logic [RX_SLOT_W-1:0]  slot;
    logic [VA_W-1:0]       va;
    logic [FLIT_CNT_W-1:0] beats;     // 1 to 16
    logic [5:0]            end_lane;  // lane of the last payload byte
    logic [ASID_W-1:0]     asid;
  } kh_rx_job_t;

  // Read chunk blocks that a READ_RESP covers, carried to its completion
  typedef struct packed {
    logic [RTAG_INDEX_W-1:0] index;
    logic [BLOCK_W-1:0]      first;
    logic [BLOCK_W-1:0]      last;
  } kh_rx_cover_t;

endpackage
