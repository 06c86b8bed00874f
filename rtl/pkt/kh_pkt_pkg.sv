// Packetizer types and RAM line layout.
package kh_pkt_pkg;
  import kh_pkg::*;

  localparam int unsigned COUNT_W = 16;  // launch count
  localparam int unsigned MARK_W = 6;  // launch count bits carried in the owner number
  localparam int unsigned VA_BYTES = VA_W / 8;
  localparam int unsigned LAUNCH_BYTES = 4;

  localparam int unsigned OUT_DEPTH = 4;  // packets in each output queue

  localparam logic [7:0] ECC_RAM_PKT_CODE = ECC_RAM_PKT_CTX + 8'd1;  // completion codes
  localparam logic [7:0] ECC_RAM_PKT_CMD = ECC_RAM_PKT_CTX + 8'd2;  // command lines
  localparam logic [7:0] ECC_RAM_PKT_TIME = ECC_RAM_PKT_CTX + 8'd3;  // launch times

  // CH_LAUNCH word
  typedef struct packed {
    logic              mbx;
    logic [6:0]        size;
    logic [VI_W-1:0]   dst_vi;
    logic [NODE_W-1:0] dst_node;
  } kh_launch_word_t;

  // Command word of one channel
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    kh_launch_word_t    launch;
    logic [VA_W-1:0]    va;
  } kh_cmd_word_t;

  // Payload and beats of one packet after rotation
  typedef struct packed {
    logic              two;
    logic [DATA_W-1:0] beat1;
    logic [DATA_W-1:0] beat0;
  } kh_pkt_beats_t;

  // Channel state as held in kh_pkt. The first five values are those of kh_chan_state_e, and
  // the others fold a launch waiting in the backlog and the two local NACK codes into the state.
  typedef enum logic [2:0] {
    LINE_IDLE     = 3'd0,
    LINE_ONGOING  = 3'd1,  // sent or holding a tag
    LINE_ACKED    = 3'd2,
    LINE_NACKED   = 3'd3,
    LINE_TIMEOUT  = 3'd4,
    LINE_QUEUED   = 3'd5,  // in the backlog, reads as ONGOING
    LINE_BAD_DESC = 3'd6,  // reads as NACKED with BAD_DESC
    LINE_ECC      = 3'd7   // reads as NACKED with ECC
  } kh_line_state_e;

endpackage
