// Receive engine sizes and internal records.
package kh_rx_pkg;
  import kh_pkg::*;

  localparam int unsigned RX_NUM_SLOT = 4;  // packet buffer slots of 16 payload flits
  localparam int unsigned RX_SLOT_W = $clog2(RX_NUM_SLOT);
  localparam int unsigned RX_BEAT_W = $clog2(MAX_PAYLOAD_FLITS);
  localparam int unsigned RX_BUF_DEPTH = RX_NUM_SLOT * MAX_PAYLOAD_FLITS;
  localparam int unsigned RX_BUF_ADDR_W = RX_SLOT_W + RX_BEAT_W;
  localparam int unsigned RX_NUM_ENTRY = 16;  // packets waiting for B responses
  localparam int unsigned RX_ENTRY_W = $clog2(RX_NUM_ENTRY);
  localparam int unsigned RX_LEN_W = 11;  // WRITE payload up to 1 KiB

  // Head fields kept per buffer slot
  typedef struct packed {
    kh_opcode_e          opcode;
    logic [NODE_W-1:0]   src_node;
    logic [VI_W-1:0]     dst_vi;
    logic [VI_W-1:0]     src_vi;
    logic [PDID_W-1:0]   pdid;
    logic [PATH_W-1:0]   path;
    kh_tag_t             tag;
    logic [VA_W-1:0]     va;
    logic [RX_LEN_W-1:0] len;
    logic [INC_W-1:0]    inc;
    logic [TIME_W-1:0]   arrival;
  } kh_rx_pkt_t;

  // Accepted packet handed to the write engine
  typedef struct packed {
    logic [RX_SLOT_W-1:0]  slot;
    logic [VA_W-1:0]       va;
    logic [FLIT_CNT_W-1:0] beats;     // 1 to 16
    logic [5:0]            end_lane;  // lane of the last payload byte
    logic [ASID_W-1:0]     asid;
  } kh_rx_job_t;

endpackage
