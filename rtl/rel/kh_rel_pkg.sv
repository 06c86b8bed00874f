// Internal types of the reliability tracker.
package kh_rel_pkg;
  import kh_pkg::*;

  // TIMER WHEEL
  localparam int unsigned SLOT_W = 7;  // 128 slots
  localparam int unsigned NUM_SLOT = 1 << SLOT_W;
  localparam int unsigned GRAN_W = 5;  // 32 cycles per slot
  localparam int unsigned WAIT_CAP_W = 30;  // longest wait is 2^30 cycles

  // RESEND CAP
  // Resends requested and not yet departed or cancelled, per VC. Each VC has a 24-entry resend
  // queue in kh_tx, and the packetizer's queue takes VC0 resends only.
  localparam int unsigned RESEND_LIMIT = 24;

  // READ_RESP copies go on VC1, every other tracked packet on VC0
  function automatic logic owner_vc(kh_owner_kind_e kind);
    return kind == OWN_SERVED;
  endfunction

  // Parked lists as seen by the stage 2 event
  typedef struct packed {
    logic [NUM_VC-1:0] capped;   // every resend of the VC is out
    logic [NUM_VC-1:0] waiting;  // parked resends of the VC wait or are on their way
    logic [NUM_VC-1:0] full;     // the VC's list has no room
    logic              listed;   // the entry is already in a list
  } kh_rel_park_t;

  // ECC RAM CODES
  localparam logic [7:0] ECC_RAM_REL_PATH = 8'h16;  // path of the latest copy
  localparam logic [7:0] ECC_RAM_REL_PARK = 8'h17;  // parked resends

  // ENTRY STATE
  typedef enum logic [1:0] {
    ES_WAIT    = 2'd0,  // copy out, answer or timeout expected
    ES_BACKOFF = 2'd1,  // NACKed, resend at the deadline
    ES_RESEND  = 2'd2,  // resend requested, copy not yet departed
    ES_DRAIN   = 2'd3   // finished, completion held until the deadline
  } kh_rel_state_e;

  // Written once, by the allocation
  typedef struct packed {
    logic [TAG_GEN_W-1:0] gen;
    kh_owner_t            owner;
    logic [15:0]          msg_gen;
    logic                 mbx;
    logic [VI_W-1:0]      vi;
    logic                 epoch;
  } kh_rel_static_t;

  // Owner copy, written with the static word so that one bad word still names the owner
  typedef struct packed {
    logic [TAG_GEN_W-1:0] gen;
    kh_owner_kind_e       kind;
    logic [7:0]           slot;
    logic [23:0]          number;   // as in the static word
    logic [15:0]          msg_gen;
    logic                 mbx;
    logic [VI_W-1:0]      vi;
    logic                 epoch;
  } kh_rel_owner_t;

  // Written by the read-modify-write pipeline
  typedef struct packed {
    kh_rel_state_e            state;
    logic [TAG_ATTEMPT_W-1:0] attempt;
    logic                     ack_seen;
    logic                     resent;
    logic                     answered;      // the newest copy that left has an answer
    logic [TAG_ATTEMPT_W-1:0] unsent;        // attempts since the newest copy that never left
    logic                     nack_held;     // the resend was NACKed before it was seen to leave
    logic                     abort_owed;    // failed READ_REQ waiting for room to post its abort
    logic                     first_lost;    // departure word lost, last_depart holds the time
    logic [3:0]               nacks;
    kh_status_e               status;
    logic [TIME_W-1:0]        last_depart;
    logic                     older_valid;   // an older copy was unanswered when the next left
    logic                     older_seen;    // older_valid was ever set, for the mailbox status
    logic [TIME_W-1:0]        older_depart;  // newest departure among those
    logic [TIME_W-1:0]        deadline;
  } kh_rel_dyn_t;

  typedef struct packed {
    logic [15:0] gen;
    logic        done;
    logic [23:0] finished;
    logic        final_valid;
    logic [23:0] final_count;
    kh_status_e  first_err;
    logic        stop_sent;
    logic        poison;       // rebuilt after an uncorrectable read, ends with ECC
  } kh_rel_msg_t;

  // Generation copy, written with every record
  typedef struct packed {
    logic [15:0] gen;
    logic        done;
    logic        stop_sent;
  } kh_rel_msg_tag_t;

  // Stage 2 decision, written back by stage 3
  typedef struct packed {
    kh_rel_dyn_t       dyn;
    logic              dyn_we;
    logic              free;
    logic              hold;         // entry stays live and needs a timer
    logic [TIME_W-1:0] deadline;
    logic              resend;
    logic              chan_valid;
    kh_chan_done_t     chan;
    logic              rpt_valid;
    kh_path_rpt_t      rpt;
    logic              log_valid;
    logic              ack;
    logic              nack;
    logic              stale;
    logic              retransmit;
    logic              timeout;
    logic              exhausted;
    logic              msg_we;
    kh_rel_msg_t       rec;
    logic              stop;
    logic              done;
    logic              owe_stop;     // stop due with no queue room
    logic              owe_done;     // done due with no queue room
    logic              drop_stop;    // a done replaces an owed stop
    logic              chunk_abort;
    kh_status_e        status;       // chunk abort and log
    logic              poison;       // record rebuilt as poisoned
    logic              dead;         // record written dead
    logic              rec_used;     // the event used its message record
    logic              park;         // the due resend waits in its VC's parked list
  } kh_rel_decision_t;

  // PIPELINE EVENTS
  typedef enum logic [2:0] {
    EV_ANS    = 3'd0,
    EV_DEPART = 3'd1,
    EV_CANCEL = 3'd2,
    EV_CHUNK  = 3'd3,
    EV_FINAL  = 3'd4,
    EV_NOTE   = 3'd5,  // owed stop or done of a message record
    EV_POP    = 3'd6
  } kh_rel_event_e;

  typedef struct packed {
    kh_rel_event_e     kind;
    kh_tag_t           tag;
    logic              nack;
    kh_nack_e          code;
    logic [PATH_W-1:0] path;
    logic [NODE_W-1:0] node;
    logic              expired;
    logic              page_fault;  // cancel: the source read of the resend page-faulted
    logic [TIME_W-1:0] time_stamp;
    logic [7:0]        slot;
    logic [15:0]       gen;
    logic [23:0]       count;
    kh_status_e        status;
    logic              room;        // stop and done queues had room at issue
    logic              abort_room;  // the chunk abort queue had room at issue
    logic              parked;      // pop from a parked list, not from the wheel
    logic              park_head;   // head of its VC's list, ahead of every other parked resend
    logic              park_vc;     // the list of a parked head
    logic              sweep;       // parked entry offered after a teardown or stop
  } kh_rel_event_t;

endpackage
