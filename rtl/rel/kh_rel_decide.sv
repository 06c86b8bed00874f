// Stage 2 decision of the tracking event pipeline.
module kh_rel_decide
  import kh_pkg::*;
  import kh_rel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Stage 2 operands
    input logic i_s2_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input kh_rel_event_t i_s2_ev,  // message fields are consumed in stage 1
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_s2_resend_out,  // a resend of the entry has not left or been cancelled
    input kh_rel_park_t i_s2_park,
    input logic i_s2_entry,
    input logic i_s2_has_msg,
    input logic i_s2_match,
    input logic i_s2_fenced,
    input logic i_s2_sent,  // a copy of the entry has left
    /* verilator lint_off UNUSEDSIGNAL */
    input kh_rel_static_t i_s2_sta,  // owner and mailbox flag only
    /* verilator lint_on UNUSEDSIGNAL */
    input kh_rel_dyn_t i_s2_dyn,
    input logic [PATH_W-1:0] i_s2_path,
    input logic i_s2_wait_expired,
    input logic i_s2_deadline_expired,
    input logic i_s2_drain_done,
    input logic [TIME_W-1:0] i_s2_wait_deadline,
    input logic [TIME_W-1:0] i_s2_drain_deadline,
    input logic i_s2_ans_newest,  // the answer carries the newest copy's attempt
    input logic [TIME_W-1:0] i_s2_older,
    input logic i_s2_older_valid,
    input logic i_s2_older_done,
    input logic [TIME_W-1:0] i_s2_older_deadline,
    input logic [TIME_W-1:0] i_s2_backoff_deadline,
    input logic [TIME_W-1:0] i_s2_retry_deadline,
    input logic i_s2_last_try,
    input logic i_s2_msg_same,
    input logic i_s2_msg_newer,
    input kh_rel_msg_t i_s2_base,
    input logic [23:0] i_s2_fin_plus,
    input logic i_s2_eq_final_plus,
    input logic i_s2_eq_count_fin,
    input logic i_s2_track_fail,
    input logic i_s2_depart_lost,
    input logic [TIME_W-1:0] i_s2_now,
    input logic i_s2_depart_later,
    input logic [TIME_W-1:0] i_s2_ecc_deadline,
    input logic i_s2_rec_lost,
    input logic i_s2_rec_dead,
    input logic i_s2_poison_wait,

    // Decision, written back by stage 3
    output kh_rel_decision_t o_dec
);

  function automatic kh_status_e nack_status(input kh_nack_e code);
    kh_status_e status;
    case (code)
      NACK_FAULT: status = ST_FAULT;
      NACK_FULL: status = ST_FULL;
      NACK_BUSY: status = ST_BUSY;
      default: status = ST_PROT;
    endcase
    return status;
  endfunction

  // STAGE 2: DECIDE
  // Decision outputs
  kh_rel_dyn_t                d_dyn;
  logic                       d_dyn_we;
  logic                       d_free;
  logic                       d_finish;  // completion decided, not fenced
  logic                       d_hold;  // entry stays live and needs a timer
  logic          [TIME_W-1:0] d_deadline;
  logic                       d_resend;
  logic                       d_chan_valid;
  kh_chan_done_t              d_chan;
  logic                       d_rpt_valid;
  kh_path_rpt_t               d_rpt;
  logic                       d_log_valid;
  logic                       d_ack;
  logic                       d_nack;
  logic                       d_stale;
  logic                       d_retransmit;
  logic                       d_timeout;
  logic                       d_exhausted;
  logic                       d_msg_we;
  kh_rel_msg_t                d_rec;
  logic                       d_stop;
  logic                       d_done;
  logic                       d_owe_stop;
  logic                       d_owe_done;
  logic                       d_drop_stop;
  logic                       d_abort;
  kh_status_e                 d_status;
  logic                       d_poison;
  logic                       d_dead;
  logic                       d_rec_used;
  logic                       d_older_drop;  // an older departure DRAIN old is forgotten
  logic                       d_due;  // a resend is due, parked or not
  logic                       d_park;
  logic                       d_vc;
  logic                       d_own_head;  // the event is the head of its VC's parked list

  always_comb begin
    logic fin;
    logic fin_now;
    logic nack_apply;
    logic source_fault;
    logic older_check;
    kh_status_e nack_result;
    logic fenced;
    logic stopped;
    logic drain_wait;
    logic [TIME_W-1:0] drain_deadline;
    logic msg_count;
    logic msg_final;
    logic done_now;
    logic want_stop;
    logic want_done;
    kh_status_e fin_status;
    kh_status_e msg_err;
    kh_status_e code_status;

    d_dyn = i_s2_dyn;
    d_dyn_we = 1'b0;
    d_free = 1'b0;
    d_finish = 1'b0;
    d_hold = 1'b0;
    d_deadline = i_s2_dyn.deadline;
    d_resend = 1'b0;
    d_chan_valid = 1'b0;
    d_chan = '0;
    d_rpt_valid = 1'b0;
    d_rpt = '0;
    d_log_valid = 1'b0;
    d_ack = 1'b0;
    d_nack = 1'b0;
    d_stale = 1'b0;
    d_retransmit = 1'b0;
    d_timeout = 1'b0;
    d_exhausted = 1'b0;
    d_msg_we = 1'b0;
    d_rec = i_s2_base;
    d_stop = 1'b0;
    d_done = 1'b0;
    d_owe_stop = 1'b0;
    d_owe_done = 1'b0;
    d_drop_stop = 1'b0;
    d_abort = 1'b0;
    d_status = ST_OK;
    d_poison = 1'b0;
    d_dead = 1'b0;
    d_rec_used = 1'b0;
    d_older_drop = 1'b0;
    d_due = 1'b0;
    d_park = 1'b0;

    fin = 1'b0;
    fin_now = 1'b0;
    nack_apply = 1'b0;
    source_fault = 1'b0;
    older_check = 1'b0;
    fenced = i_s2_entry && i_s2_fenced && (i_s2_match || i_s2_track_fail);
    fin_status = ST_OK;
    msg_count = 1'b0;
    msg_final = 1'b0;
    msg_err = ST_OK;
    done_now = 1'b0;
    want_stop = 1'b0;
    want_done = 1'b0;
    stopped = fenced || (i_s2_msg_same && i_s2_base.first_err != ST_OK);
    code_status = nack_status(i_s2_ev.code);
    nack_result = (i_s2_ev.code == NACK_STALE) ? ST_OK : code_status;

    // EVENT
    // An entry whose tracking word cannot be read fails with ECC whatever the event was.
    if (i_s2_track_fail) begin
      d_stale = i_s2_ev.kind == EV_ANS;
    end else begin
      case (i_s2_ev.kind)
        EV_ANS: begin
          if (!i_s2_match) begin
            d_stale = 1'b1;
          end else if (i_s2_dyn.status == ST_ECC) begin
            // The tag match may come from a bad word, so an ECC failure stays one
            d_stale = 1'b1;
          end else if (i_s2_dyn.state == ES_DRAIN) begin
            // An ACK of any copy during the drain turns a pending failure into OK
            if (!i_s2_ev.nack && i_s2_dyn.status != ST_OK && i_s2_dyn.status != ST_ECC &&
              !i_s2_dyn.abort_owed) begin
              d_ack = 1'b1;
              d_rpt_valid = 1'b1;
              d_rpt = '{timeout: 1'b0, path: i_s2_ev.path};
              d_dyn.status = ST_OK;
              d_dyn_we = 1'b1;
              d_hold = 1'b1;
            end else begin
              d_stale = 1'b1;
            end
            // An answer of the newest copy leaves only the older copies to wait for
            if (i_s2_ans_newest && !i_s2_dyn.answered && !i_s2_dyn.abort_owed) begin
              d_dyn.answered = 1'b1;
              if (i_s2_older_done) begin
                fin_now = 1'b1;
                fin_status = d_dyn.status;
              end else begin
                d_dyn.deadline = i_s2_older_deadline;
                d_dyn_we = 1'b1;
                d_hold = 1'b1;
                d_deadline = i_s2_older_deadline;
              end
            end
          end else if (!i_s2_ev.nack) begin
            d_dyn.answered = i_s2_dyn.answered || i_s2_ans_newest;
            d_ack = 1'b1;
            d_rpt_valid = 1'b1;
            d_rpt = '{timeout: 1'b0, path: i_s2_ev.path};
            if (i_s2_dyn.state == ES_RESEND) begin
              d_dyn.ack_seen = 1'b1;
              d_dyn_we = 1'b1;
            end else begin
              fin = 1'b1;
            end
          end else if (i_s2_dyn.state == ES_RESEND && i_s2_ev.tag.attempt == i_s2_dyn.attempt) begin
            // The resend's NACK overtook its departure report. Keep its outcome in the status
            // and act on it when the departure issues.
            d_nack = 1'b1;
            d_dyn.nack_held = 1'b1;
            d_dyn.status = nack_result;
            d_dyn_we = 1'b1;
          end else if (i_s2_ev.tag.attempt != i_s2_dyn.attempt || i_s2_dyn.state != ES_WAIT) begin
            // A NACK of the copy that left before a pending resend, or before a source fault,
            // still answers that copy
            d_stale = 1'b1;
            if (i_s2_dyn.state != ES_WAIT && i_s2_ans_newest && !i_s2_dyn.answered) begin
              d_dyn.answered = 1'b1;
              d_dyn_we = 1'b1;
            end
          end else begin
            d_nack = 1'b1;
            nack_apply = 1'b1;
          end
          older_check = i_s2_match;
        end

        EV_POP: begin
          // A fenced entry finishes at its first pop once a copy has left, and then waits
          // out the drain like any other. In RESEND it waits for the departure or cancel.
          older_check = i_s2_match;
          // A parked pop can find its entry free, and then does nothing. A sweep acts only on
          // an entry that a teardown or stop has ended.
          if (i_s2_match && !(i_s2_ev.sweep && !fenced && !stopped)) begin
            case (i_s2_dyn.state)
              ES_WAIT: begin
                if (!i_s2_wait_expired && !(fenced && i_s2_sent)) begin
                  d_hold = 1'b1;
                  d_deadline = i_s2_wait_deadline;
                end else begin
                  d_timeout = 1'b1;
                  d_rpt_valid = 1'b1;
                  d_rpt = '{timeout: 1'b1, path: i_s2_path};
                  if (stopped || i_s2_last_try) begin
                    d_exhausted = !stopped;
                    fin = 1'b1;
                    fin_status = ST_TIMEOUT;
                  end else begin
                    d_resend = 1'b1;
                  end
                end
              end
              ES_BACKOFF: begin
                if (!i_s2_deadline_expired && !fenced) begin
                  d_hold = 1'b1;
                end else if (stopped) begin
                  fin = 1'b1;
                  fin_status = i_s2_dyn.status;
                end else begin
                  d_resend = 1'b1;
                end
              end
              ES_DRAIN: begin
                if (!i_s2_deadline_expired) begin
                  d_hold = 1'b1;
                end else if (i_s2_dyn.status == ST_ECC && i_s2_resend_out) begin
                  // The lost word forgot this resend. Look again a slot later, and its
                  // departure will move the end.
                  d_dyn.deadline = i_s2_retry_deadline;
                  d_dyn_we = 1'b1;
                  d_hold = 1'b1;
                  d_deadline = i_s2_retry_deadline;
                end else begin
                  fin_now = 1'b1;
                  fin_status = i_s2_dyn.status;
                end
              end
              default: ;
            endcase
          end
        end

        EV_DEPART, EV_CANCEL: begin
          if (i_s2_match && i_s2_dyn.state == ES_DRAIN && i_s2_dyn.status == ST_ECC &&
              i_s2_ev.kind == EV_DEPART && !i_s2_ev.expired && i_s2_depart_later) begin
            // A copy of an ECC failure that leaves after the failure moves the drain end
            d_dyn.last_depart = i_s2_ev.time_stamp;
            d_dyn.deadline = i_s2_drain_deadline;
            d_dyn_we = 1'b1;
            d_hold = 1'b1;
          end else if (i_s2_match && i_s2_dyn.state == ES_RESEND &&
                       i_s2_ev.tag.attempt == i_s2_dyn.attempt) begin
            d_dyn.nack_held = 1'b0;
            if (i_s2_ev.kind == EV_CANCEL || i_s2_ev.expired) begin
              // An expired departure never left and ends the resend as a cancel does
              d_dyn.unsent = i_s2_dyn.unsent + 1'b1;
              if (i_s2_ev.kind == EV_CANCEL && i_s2_ev.page_fault && i_s2_dyn.status != ST_ECC &&
                  !i_s2_dyn.ack_seen) begin
                source_fault = 1'b1;
                nack_result  = ST_SRC_FAULT;
              end else begin
                fin = 1'b1;
                fin_status = (i_s2_dyn.status == ST_ECC) ? ST_ECC :
                    i_s2_dyn.ack_seen ? ST_OK : ST_TIMEOUT;
              end
            end else begin
              d_dyn.resent = 1'b1;
              d_dyn.last_depart = i_s2_ev.time_stamp;
              d_dyn.answered = 1'b0;
              d_dyn.unsent = '0;
              d_dyn.older_valid = i_s2_older_valid;
              d_dyn.older_seen = i_s2_dyn.older_seen || i_s2_older_valid;
              d_dyn.older_depart = i_s2_older;
              d_dyn_we = 1'b1;
              older_check = 1'b1;
              if (i_s2_dyn.status == ST_ECC) begin
                fin = 1'b1;
                fin_status = ST_ECC;
              end else if (i_s2_dyn.ack_seen) begin
                fin = 1'b1;
              end else if (i_s2_dyn.nack_held) begin
                nack_apply  = 1'b1;
                nack_result = i_s2_dyn.status;
              end else if (fenced) begin
                fin = 1'b1;
              end else begin
                d_dyn.state = ES_WAIT;
                d_hold = 1'b1;
                d_deadline = i_s2_wait_deadline;
              end
            end
          end
        end

        EV_CHUNK: begin
          msg_count = 1'b1;
          msg_err   = i_s2_ev.status;
        end

        EV_FINAL: begin
          msg_final = 1'b1;
        end

        EV_NOTE: begin
          if (i_s2_msg_same && i_s2_base.poison && !i_s2_base.done && !i_s2_poison_wait &&
            !i_s2_rec_lost) begin
            // The walk found no live entry of the poisoned message, so it ends now
            d_msg_we   = 1'b1;
            d_rec.done = 1'b1;
            want_done  = 1'b1;
          end else if (i_s2_msg_same && !i_s2_rec_dead) begin
            want_done = i_s2_base.done;
            want_stop = !i_s2_base.done;
          end
        end

        default: ;
      endcase
    end

    // PARKED RESENDS
    // A due resend waits in its VC's parked list while that VC has every resend out, or while
    // parked resends of the VC are ahead of it, so that the VC keeps due order. The head of a
    // list goes ahead of the others. An entry still in a list from an earlier parking, or a
    // full list, relinks one wheel slot later instead.
    d_vc = owner_vc(i_s2_sta.owner.kind);
    d_own_head = i_s2_ev.park_head && i_s2_ev.park_vc == d_vc;
    d_due = d_resend;
    if (d_resend && (i_s2_park.capped[d_vc] || (i_s2_park.waiting[d_vc] && !d_own_head))) begin
      d_resend = 1'b0;
      d_timeout = 1'b0;
      d_rpt_valid = 1'b0;
      if (i_s2_park.listed || i_s2_park.full[d_vc]) begin
        d_hold = 1'b1;
        d_deadline = i_s2_retry_deadline;
      end else begin
        d_park = 1'b1;
      end
    end

    // NACK OF THE LATEST COPY OR SOURCE FAULT
    // A source page fault counts as an attempt without a copy and backs off as a NACK FAULT
    // does. The newest copy that left keeps its answered bit.
    if (nack_apply || source_fault) begin
      d_dyn.answered = d_dyn.answered || nack_apply;
      if (nack_result == ST_OK) begin
        fin = 1'b1;
      end else if (nack_result == ST_PROT) begin
        fin = 1'b1;
        fin_status = ST_PROT;
      end else if (stopped || i_s2_last_try) begin
        d_exhausted = !stopped;
        fin = 1'b1;
        fin_status = nack_result;
      end else begin
        d_dyn.state = ES_BACKOFF;
        d_dyn.deadline = i_s2_backoff_deadline;
        d_dyn.nacks = (i_s2_dyn.nacks == 4'hf) ? 4'hf : i_s2_dyn.nacks + 4'd1;
        d_dyn.status = nack_result;
        d_dyn_we = 1'b1;
        d_hold = 1'b1;
        d_deadline = i_s2_backoff_deadline;
      end
    end

    // An older copy that left DRAIN or more cycles ago no longer counts. Forget it at every
    // event that looks, so its time is never old enough to read as ahead modulo 2^32.
    if (older_check && !i_s2_track_fail && d_dyn.older_valid && i_s2_older_done) begin
      d_dyn.older_valid = 1'b0;
      d_dyn_we = 1'b1;
      d_older_drop = 1'b1;
    end

    // RESEND
    if (d_resend) begin
      d_retransmit = 1'b1;
      d_dyn.state = ES_RESEND;
      d_dyn.attempt = i_s2_dyn.attempt + 1'b1;
      d_dyn.ack_seen = 1'b0;
      d_dyn.answered = i_s2_dyn.state == ES_BACKOFF && i_s2_dyn.answered;
      d_dyn_we = 1'b1;
    end

    drain_wait = d_dyn.answered ? !i_s2_older_done : !i_s2_drain_done;
    drain_deadline = d_dyn.answered ? i_s2_older_deadline : i_s2_drain_deadline;

    // An earlier mailbox copy left unanswered may have been enqueued, so a NACK code is not the
    // outcome. With every earlier copy NACKed, none was.
    if (fin && i_s2_sta.mbx && d_dyn.resent && d_dyn.older_seen && fin_status != ST_OK &&
        fin_status != ST_ECC) begin
      fin_status = ST_TIMEOUT;
    end

    // FINISH
    // A packet completes only DRAIN after its newest copy left, unless that copy was answered,
    // and DRAIN after the older copies that were unanswered when the next one left. The older
    // time is always the earlier one. A failure stops its message now, and the message keeps
    // that error even if an ACK during the drain turns the packet into OK, since kh_tx has
    // stopped. An ECC failure cannot tell when its last copy left, so it drains from now.
    // An answer that finds a resend not yet left leaves the entry waiting for that copy, as for
    // an ACK seen. A lost dynamic word reads as WAIT, so it always drains from now.
    if (i_s2_track_fail && i_s2_ev.kind == EV_ANS && i_s2_dyn.state == ES_RESEND) begin
      d_dyn.status = ST_ECC;
      d_dyn_we = 1'b1;
      msg_err = ST_ECC;
    end else if (i_s2_track_fail) begin
      d_dyn = '0;
      d_dyn.state = ES_DRAIN;
      d_dyn.status = ST_ECC;
      d_dyn.last_depart = i_s2_now;
      d_dyn.deadline = i_s2_ecc_deadline;
      d_dyn_we = 1'b1;
      d_hold = 1'b1;
      d_deadline = i_s2_ecc_deadline;
      msg_err = ST_ECC;
    end else if (fin && drain_wait) begin
      d_dyn.state = ES_DRAIN;
      d_dyn.deadline = drain_deadline;
      d_dyn.status = fin_status;
      d_dyn_we = 1'b1;
      d_hold = 1'b1;
      d_deadline = drain_deadline;
      msg_err = fin_status;
    end else if ((fin || fin_now) && i_s2_sta.owner.kind == OWN_CHUNK && fin_status != ST_OK &&
                 !i_s2_ev.abort_room && !fenced) begin
      // A failed READ_REQ with no room for its chunk abort keeps its entry, and the timer tries
      // again a slot later. The message takes the error now, so its stop is not held back.
      d_dyn.state = ES_DRAIN;
      d_dyn.status = fin_status;
      d_dyn.deadline = i_s2_retry_deadline;
      d_dyn.abort_owed = 1'b1;
      d_dyn_we = 1'b1;
      d_hold = 1'b1;
      d_deadline = i_s2_retry_deadline;
      d_status = fin_status;
      d_log_valid = !i_s2_dyn.abort_owed;
      msg_err = i_s2_dyn.abort_owed ? ST_OK : fin_status;
    end else if (fin || fin_now) begin
      d_free = 1'b1;
      d_finish = 1'b1;
      d_status = fin_status;
      d_log_valid = fin_status != ST_OK && !i_s2_dyn.abort_owed;
      case (i_s2_sta.owner.kind)
        OWN_PKT: begin
          d_chan_valid = 1'b1;
          d_chan.vi = i_s2_sta.owner.slot;
          d_chan.chan = i_s2_sta.owner.number[CHAN_W-1:0];
          d_chan.code = fin_status;
          d_chan.state = (fin_status == ST_OK) ? CH_ACKED :
              (fin_status == ST_TIMEOUT) ? CH_TIMEOUT : CH_NACKED;
        end
        OWN_CHUNK: begin
          // A drained failure gave its message the error when it was decided
          msg_err = (i_s2_dyn.abort_owed || fin_now) ? ST_OK : fin_status;
          d_abort = fin_status != ST_OK;
        end
        default: begin
          msg_count = 1'b1;
          msg_err   = fin_status;
        end
      endcase
    end

    // FENCED ENTRY
    // Its answers are stale and it posts nothing to its owner, its message or the path health.
    if (fenced) begin
      d_stale = d_stale || i_s2_ev.kind == EV_ANS;
      d_ack = 1'b0;
      d_nack = 1'b0;
      d_rpt_valid = 1'b0;
      d_timeout = 1'b0;
      d_exhausted = 1'b0;
      d_chan_valid = 1'b0;
      d_abort = 1'b0;
      d_log_valid = 1'b0;
      msg_count = 1'b0;
      msg_err = ST_OK;
    end

    // CANCELLED READ_REQ
    // kh_tx cancels a READ_REQ resend only once its message has stopped or ended or its chunk
    // has closed and its index opened again, so the TIMEOUT of the cancel is not the message's
    // error. The abort still goes, and closes the chunk only while this READ_REQ's open lasts.
    if (i_s2_ev.kind == EV_CANCEL && i_s2_sta.owner.kind == OWN_CHUNK && !i_s2_track_fail &&
        fin_status == ST_TIMEOUT) begin
      msg_err = ST_OK;
    end

    // A lost departure word is replaced for good by the time in the dynamic word
    if (i_s2_depart_lost) begin
      d_dyn.first_lost = 1'b1;
      if (!d_dyn.resent) begin
        d_dyn.last_depart = i_s2_now;
      end
      d_dyn_we = 1'b1;
    end

    // MESSAGE RECORD
    // A lost record is written back whole as poisoned, and a poisoned one takes no count.
    d_rec_used = (i_s2_has_msg && (msg_count || msg_final || msg_err != ST_OK)) ||
        i_s2_ev.kind == EV_NOTE;
    // A dead record names no generation of its own. An event with queue room writes it with
    // the event's generation and posts only a stop. Without room, and for an owed notice, it
    // stays unwritten, so no done can follow and the next event with room posts the stop.
    if (d_rec_used && i_s2_rec_lost && !i_s2_msg_newer) begin
      d_msg_we = !(i_s2_rec_dead && (i_s2_ev.kind == EV_NOTE || !i_s2_ev.room));
      d_stale  = d_stale || (i_s2_ev.kind != EV_NOTE && (!i_s2_msg_same || i_s2_base.done));
      d_poison = !i_s2_base.done;
      if (!i_s2_base.done && !i_s2_base.stop_sent) begin
        d_rec.stop_sent = 1'b1;
        want_stop = 1'b1;
      end else if (i_s2_rec_dead && i_s2_ev.kind != EV_NOTE && i_s2_ev.room) begin
        want_stop = 1'b1;
        d_dead = 1'b1;
      end
    end else if (d_rec_used && i_s2_msg_same && i_s2_base.poison) begin
      d_stale = d_stale || (i_s2_ev.kind != EV_NOTE && i_s2_base.done);
    end else if (i_s2_has_msg && (msg_count || msg_final || msg_err != ST_OK)) begin
      if ((i_s2_msg_same && i_s2_base.done) || (!i_s2_msg_same && !i_s2_msg_newer)) begin
        d_stale = 1'b1;
      end else begin
        d_msg_we = 1'b1;
        if (msg_count) begin
          d_rec.finished = i_s2_fin_plus;
        end
        if (msg_final) begin
          d_rec.final_valid = 1'b1;
          d_rec.final_count = i_s2_ev.count;
          done_now = i_s2_eq_count_fin;
        end else if (msg_count) begin
          done_now = i_s2_base.final_valid && i_s2_eq_final_plus;
        end
        if (msg_err != ST_OK && i_s2_base.first_err == ST_OK) begin
          d_rec.first_err = msg_err;
          if (!i_s2_base.stop_sent && !done_now) begin
            d_rec.stop_sent = 1'b1;
            want_stop = 1'b1;
          end
        end
        if (done_now) begin
          d_rec.done = 1'b1;
          want_done  = 1'b1;
        end
      end
    end

    // NOTICES
    // Without queue room a notice is owed to the record and posted later by an EV_NOTE. The
    // stop of a dead record is only decided with room.
    d_stop = want_stop && i_s2_ev.room;
    d_done = want_done && i_s2_ev.room;
    d_owe_stop = want_stop && !i_s2_ev.room;
    d_owe_done = want_done && !i_s2_ev.room;
    d_drop_stop = want_done;
  end

  // DECISION
  // STALE_ANSWER counts answers only. A timer pop, departure, cancel, chunk or final count that
  // finds its record done or older is ignored without a count.
  assign o_dec = '{
          dyn: d_dyn,
          dyn_we: d_dyn_we,
          free: d_free,
          hold: d_hold,
          deadline: d_deadline,
          resend: d_resend,
          chan_valid: d_chan_valid,
          chan: d_chan,
          rpt_valid: d_rpt_valid,
          rpt: d_rpt,
          log_valid: d_log_valid,
          ack: d_ack,
          nack: d_nack,
          stale: d_stale && i_s2_ev.kind == EV_ANS,
          retransmit: d_retransmit,
          timeout: d_timeout,
          exhausted: d_exhausted,
          msg_we: d_msg_we,
          rec: d_rec,
          stop: d_stop,
          done: d_done,
          owe_stop: d_owe_stop,
          owe_done: d_owe_done,
          drop_stop: d_drop_stop,
          chunk_abort: d_abort,
          status: d_status,
          poison: d_poison,
          dead: d_dead,
          rec_used: d_rec_used,
          park: d_park
      };

  // ASSERTIONS
  a_newest_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && i_s2_entry && d_finish && d_status != ST_ECC && !d_dyn.answered
      |-> i_s2_drain_done);
  a_older_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && i_s2_entry && d_finish && d_status != ST_ECC && d_dyn.older_valid &&
      !d_dyn.first_lost |-> i_s2_older_done);
  c_drain_cut_by_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && i_s2_ev.kind == EV_ANS && i_s2_dyn.state == ES_DRAIN && d_finish);
  a_resent_mbx_no_nack_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && d_finish && i_s2_sta.mbx && d_dyn.resent && d_dyn.older_seen
      |-> d_status == ST_OK || d_status == ST_TIMEOUT || d_status == ST_ECC);
  a_nack_held_in_resend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && i_s2_entry && d_dyn_we && !d_free && d_dyn.nack_held
      |-> d_dyn.state == ES_RESEND);
  c_nack_before_departure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && i_s2_ev.kind == EV_DEPART && i_s2_dyn.nack_held && !d_dyn.nack_held);
  c_older_forgotten :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_s2_valid && d_older_drop);
  a_poison_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && d_poison |-> d_msg_we && d_rec.poison);
  a_abort_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && i_s2_entry && d_abort |-> i_s2_ev.abort_room && d_free);
  a_abort_owed_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && i_s2_entry && d_dyn_we && d_dyn.abort_owed |-> i_s2_sta.owner.kind == OWN_CHUNK);
  a_dead_stop_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s2_valid && d_dead |-> d_stop);
  a_dead_written_with_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && i_s2_rec_dead && d_msg_we |-> d_dead);
  a_park_head_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && d_due && d_own_head |-> !i_s2_park.capped[d_vc]);
  a_park_only_pops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && d_park |-> i_s2_ev.kind == EV_POP && i_s2_match && !i_s2_fenced);
  c_resend_parked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_s2_valid && d_park);
  c_resend_relinked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && d_due && !d_park && !d_resend);
  a_msg_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && d_drop_stop |-> d_msg_we || i_s2_ev.kind == EV_NOTE);

endmodule
