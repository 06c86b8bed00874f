// Types shared by the RDMA transmit engine submodules.
package kh_tx_pkg;
  import kh_pkg::*;

  localparam int unsigned PKT_SHIFT = 10;  // 1 KiB packets at the destination
  localparam int unsigned CHUNK_SHIFT = 16;  // 64 KiB read chunks at the local VA
  localparam int unsigned NUM_W = 24;  // packet or chunk number
  localparam int unsigned VC_RESEND_SLOTS = 14;  // resends of one VC from read issue to last line read
  localparam int unsigned RESEND_SLOTS = NUM_VC * VC_RESEND_SLOTS;
  localparam int unsigned LB_NEW_LINES = 240;  // ring of new packets below the resend slots
  localparam int unsigned LB_RESEND_LINES = RESEND_SLOTS * MAX_PKT_FLITS;  // one packet a slot
  localparam int unsigned LB_DEPTH = LB_NEW_LINES + LB_RESEND_LINES;  // landing buffer beats
  localparam int unsigned LB_W = $clog2(LB_DEPTH);

  // Entry kinds
  typedef enum logic [1:0] {
    EK_WRITE  = 2'd0,
    EK_READ   = 2'd1,
    EK_SERVED = 2'd2
  } kh_tx_kind_e;

  // Status of an entry that completes without traffic
  typedef enum logic [1:0] {
    IMM_OK        = 2'd0,
    IMM_SRC_FAULT = 2'd1,
    IMM_BAD_DESC  = 2'd2
  } kh_tx_imm_e;

  // Work item kinds through the scheduler
  typedef enum logic [2:0] {
    IT_NEW    = 3'd0,
    IT_RESEND = 3'd1,
    IT_CANCEL = 3'd2,
    IT_ERR    = 3'd3,
    IT_CQ     = 3'd4
  } kh_tx_item_e;

  // Static part of a message or served job, kept in the table RAM
  typedef struct packed {
    logic [VA_W-1:0]   cut_va;      // side whose boundaries cut the packets
    logic [VA_W-1:0]   other_va;
    logic [LEN_W-1:0]  len;
    logic [NODE_W-1:0] node;
    logic [VI_W-1:0]   dst_vi;
    logic [VI_W-1:0]   src_vi;
    logic [PDID_W-1:0] pdid;
    logic [ASID_W-1:0] asid;
    logic [31:0]       read_tag;
    logic [INC_W-1:0]  peer_inc;
    logic [63:0]       cookie;
    logic [31:0]       desc_index;
    logic [7:0]        opcode;
    logic [TIME_W-1:0] alloc_time;  // cycle the entry was allocated
  } kh_tx_entry_t;

  // Initiator fields of a served job, kept apart from its table word so a READ_ERR can still be
  // addressed when that word fails
  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [VI_W-1:0]   peer_vi;
    logic [PDID_W-1:0] pdid;
    logic [INC_W-1:0]  peer_inc;
    logic [31:0]       read_tag;
  } kh_tx_reply_t;

  // Fetched descriptor handed from the doorbell block to the message table
  typedef struct packed {
    logic [VI_W-1:0]   vi;
    logic [PDID_W-1:0] pdid;
    logic [ASID_W-1:0] asid;
    logic [31:0]       index;
    logic              fault;
    logic [7:0]        opcode;
    logic [LEN_W-1:0]  len;
    logic [VA_W-1:0]   local_va;
    logic [VA_W-1:0]   remote_va;
    logic [NODE_W-1:0] node;
    logic [VI_W-1:0]   remote_vi;
    logic [63:0]       cookie;
  } kh_tx_fetched_t;

  // Work item from the scheduler pick to the plan stages
  typedef struct packed {
    kh_tx_item_e           kind;
    logic [7:0]            entry;
    logic [15:0]           gen;
    logic [1:0]            ekind;
    logic [NUM_W-1:0]      number;
    logic [7:0]            status;
    kh_resend_t            resend;
    logic [REQ_TIME_W-1:0] req_time;   // cycle the resend was taken
    logic [31:0]           read_tag;
    logic [VI_W-1:0]       vi;
    logic                  ecc_known;  // the table word already failed
  } kh_tx_item_t;

  // Packet plan from the scheduler to the source reader
  typedef struct packed {
    kh_tx_item_e       kind;
    logic [7:0]        entry;
    logic [NUM_W-1:0]  number;
    logic [VA_W-1:0]   src_va;
    logic [ASID_W-1:0] asid;
    logic [3:0]        attempts;  // source read attempts so far
    kh_tx_desc_t       desc;
  } kh_tx_plan_t;

  // Outcome of a plan at the launch stage, back to the message table
  typedef enum logic [1:0] {
    EV_LAUNCH = 2'd0,  // new packet got its tag
    EV_DROP   = 2'd1,  // new packet dropped without a tag
    EV_RESENT = 2'd2   // resend sent or cancelled
  } kh_tx_event_e;

  typedef struct packed {
    kh_tx_event_e            kind;
    logic [7:0]              entry;
    logic                    fault;
    logic                    chunk;        // a read chunk was opened
    logic [RTAG_INDEX_W-1:0] chunk_index;
    logic [RTAG_GEN_W-1:0]   chunk_gen;
    logic [NUM_W-1:0]        number;
  } kh_tx_event_t;

  // Resend lane of a resend or cancel. A READ_RESP resend goes on VC1, the others on VC0.
  function automatic logic resend_vc(kh_owner_kind_e kind);
    return kind == OWN_SERVED;
  endfunction

  // Cycle a came before cycle b, modulo 2^32
  function automatic logic time_before(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  // Landing line at an offset from a packet's base. New packets wrap inside their ring, and a
  // resend slot never reaches the end of the buffer.
  function automatic logic [LB_W-1:0] lb_line(logic [LB_W-1:0] base, logic [5:0] offset);
    logic [LB_W:0] line;
    line = (LB_W + 1)'(base) + (LB_W + 1)'(offset);
    if (base < LB_W'(LB_NEW_LINES) && line >= (LB_W + 1)'(LB_NEW_LINES)) begin
      line = line - (LB_W + 1)'(LB_NEW_LINES);
    end
    return LB_W'(line);
  endfunction

  // First landing line of a resend slot
  function automatic logic [LB_W-1:0] resend_base(logic [$clog2(RESEND_SLOTS)-1:0] slot);
    return LB_W'(LB_NEW_LINES + MAX_PKT_FLITS * slot);
  endfunction

  // Landing state of a packet at the launch stage
  typedef struct packed {
    logic [LB_W-1:0] base;
    logic [4:0]      nsrc;   // source lines in the landing buffer
    logic [1:0]      fault;  // first fault of its source reads
  } kh_tx_landed_t;

  // New packet waiting in the retry queue for its next source read
  typedef struct packed {
    kh_tx_plan_t       plan;
    logic [TIME_W-1:0] due;
  } kh_tx_retry_t;

  // Landed packet handed from the launch stage to the rotator
  typedef struct packed {
    logic            skip;
    logic [LB_W-1:0] base;
    logic [4:0]      nsrc;   // source lines in the landing buffer
    logic [4:0]      nout;   // payload beats
    logic            prime;  // first source line only primes the rotator
    logic [5:0]      rot;
    logic [5:0]      lo;
    logic [5:0]      hi;
  } kh_tx_read_job_t;

endpackage
