// Types shared by the mailbox receive blocks.
package kh_mbx_pkg;
  import kh_pkg::*;

  localparam int unsigned MBX_NUM_PEND = 32;  // one per memory write the port allows
  localparam int unsigned MBX_NUM_SLOT = 4;  // packet buffer
  localparam int unsigned MBX_NUM_BEAT = 16;  // slot beats queued for W
  localparam int unsigned MBX_WAY_W = $clog2(DEDUP_WAYS);
  localparam int unsigned MBX_NUM_POISON = 4;  // poisoned dedup sets held at once
  localparam int unsigned PTR_W = 32;

  // One write of a ring pointer word
  typedef struct packed {
    logic             valid;
    logic [VI_W-1:0]  vi;
    logic [PTR_W-1:0] value;
  } kh_mbx_ptr_evt_t;

  // Decision outcomes, in the order the rules apply
  typedef enum logic [3:0] {
    OUT_DISCARD,
    OUT_QUIET,
    OUT_HOLD,
    OUT_PROT,
    OUT_POISON,
    OUT_DUP_ACK,
    OUT_DUP_DROP,
    OUT_BUSY,
    OUT_FULL,
    OUT_ACCEPT
  } kh_mbx_outcome_e;

  // Dedup key
  typedef struct packed {
    logic [NODE_W-1:0]      src_node;
    logic [INC_W-1:0]       inc;
    logic [TAG_INDEX_W-1:0] index;
    logic [TAG_GEN_W-1:0]   gen;
  } kh_mbx_key_t;

  // One way of one dedup set
  typedef struct packed {
    logic              valid;
    kh_mbx_key_t       key;
    logic [TIME_W-1:0] stamp;  // head arrival of the delivered message
  } kh_mbx_entry_t;

  // Context fields read once per packet, at its head flit
  typedef struct packed {
    logic [PDID_W-1:0] pdid;
    logic [ASID_W-1:0] asid;
    logic [VA_W-7:0]   base;  // ring base, 64-byte units
    logic [4:0]        log2;
  } kh_mbx_ctx_t;

  // What a message keeps for its answer and its dedup entry
  typedef struct packed {
    kh_mbx_key_t              key;
    logic [TAG_ATTEMPT_W-1:0] attempt;
    logic [VI_W-1:0]          vi;
    logic [VI_W-1:0]          src_vi;
    logic [PATH_W-1:0]        path;
    logic [TIME_W-1:0]        arrival;
  } kh_mbx_msg_t;

  // The arrival time is not part of an answer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic kh_answer_t mbx_answer(input kh_mbx_msg_t msg, input logic nack,
                                            /* verilator lint_on UNUSEDSIGNAL */
                                            input kh_nack_e code);
    kh_answer_t answer;
    answer.nack = nack;
    answer.code = code;
    answer.dst_node = msg.key.src_node;
    answer.dst_vi = msg.src_vi;
    answer.src_vi = msg.vi;
    answer.path = msg.path;
    answer.tag.attempt = msg.attempt;
    answer.tag.gen = msg.key.gen;
    answer.tag.index = msg.key.index;
    answer.inc = msg.key.inc;
    return answer;
  endfunction

endpackage
