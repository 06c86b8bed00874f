// Stage 2 decision and stage 3 write-back of the tracking event pipeline.
module kh_rel_decide
  import kh_pkg::*;
  import kh_rel_pkg::*;
#(
    parameter int NUM_TRACK = LARGE_NUM_TRACK,
    parameter int NUM_REC = LARGE_NUM_MSG + LARGE_NUM_SERVED,
    localparam int IDX_W = $clog2(NUM_TRACK),
    localparam int REC_W = $clog2(NUM_REC)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stage 2 operands
    input logic i_s2_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input kh_rel_event_t i_s2_ev,  // message fields are consumed in stage 1
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [IDX_W-1:0] i_s2_idx,
    input logic i_s2_resend_out,  // a resend of the entry has not left or been cancelled
    input logic i_s2_entry,
    input logic i_s2_has_msg,
    input logic [REC_W-1:0] i_s2_msg,
    input logic i_s2_match,
    input logic i_s2_fenced,
    input logic i_s2_sent,  // a copy of the entry has left
    input kh_rel_static_t i_s2_sta,
    input kh_rel_dyn_t i_s2_dyn,
    input logic [PATH_W-1:0] i_s2_path,
    input logic [TIME_W-1:0] i_s2_first_time,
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
    input logic i_s2_path_corrected,
    input logic i_s2_path_lost,
    input logic [TIME_W-1:0] i_s2_ecc_deadline,
    input logic [2:0] i_s2_track_corrected,
    input logic [1:0] i_s2_track_uncorrected,
    input logic i_s2_rec_lost,
    input logic i_s2_poison_wait,
    input logic [1:0] i_s2_rec_corrected,
    input logic [1:0] i_s2_rec_uncorrected,

    // Stage 3: write-back
    output logic                        o_s3_valid,
    output logic                        o_s3_dyn_we,
    output logic           [ IDX_W-1:0] o_s3_idx,
    output kh_rel_dyn_t                 o_s3_dyn,
    output logic                        o_s3_msg_we,
    output logic           [ REC_W-1:0] o_s3_rec_idx,
    output kh_rel_msg_t                 o_s3_rec,
    output logic                        o_s3_free,
    output logic                        o_s3_hold,
    output logic                        o_s3_pop,
    output logic           [TIME_W-1:0] o_s3_deadline,
    output kh_rel_static_t              o_s3_sta,
    output logic                        o_s3_owe_stop,   // stop due with no queue room
    output logic                        o_s3_owe_done,   // done due with no queue room
    output logic                        o_s3_drop_stop,  // a done replaces an owed stop
    output logic                        o_s3_poison,     // record rebuilt as poisoned

    // ECC report of the tracking and message reads
    output logic [ 2:0] o_s3_ecc_corrected,
    output logic [ 2:0] o_s3_ecc_uncorrected,
    output logic        o_s3_ecc_valid,
    output logic [ 7:0] o_s3_ecc_ram,
    output logic [15:0] o_s3_ecc_index,

    // Results
    output logic            o_resend_valid,
    output kh_resend_t      o_resend,
    output logic            o_chan_done_valid,
    output kh_chan_done_t   o_chan_done,
    output logic            o_path_rpt_valid,
    output kh_path_rpt_t    o_path_rpt,
    output logic            o_msg_stop_valid,
    output kh_msg_ref_t     o_msg_stop,
    output logic            o_msg_done_valid,
    output kh_msg_done_t    o_msg_done,
    output logic            o_chunk_abort_valid,
    output kh_chunk_abort_t o_chunk_abort,
    output logic            o_log_valid,
    output kh_log_rec_t     o_log,
    output logic            o_ctr_ack,
    output logic            o_ctr_nack,
    output logic            o_ctr_stale,
    output logic            o_ctr_retransmit,
    output logic            o_ctr_timeout,
    output logic            o_ctr_exhausted
);

  function automatic kh_status_e nack_status(input kh_nack_e code);
    case (code)
      NACK_FAULT: return ST_FAULT;
      NACK_FULL: return ST_FULL;
      NACK_BUSY: return ST_BUSY;
      default: return ST_PROT;
    endcase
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
  logic                       d_rec_used;
  logic                       d_older_drop;  // an older departure DRAIN old is forgotten

  always_comb begin
    logic fin;
    logic fin_now;
    logic nack_apply;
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
    d_rec_used = 1'b0;
    d_older_drop = 1'b0;

    fin = 1'b0;
    fin_now = 1'b0;
    nack_apply = 1'b0;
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
            // A NACK of the copy that left before a pending resend still answers that copy
            d_stale = 1'b1;
            if (i_s2_dyn.state == ES_RESEND && i_s2_ans_newest && !i_s2_dyn.answered) begin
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

        EV_DEPART: begin
          if (i_s2_match && i_s2_dyn.state == ES_DRAIN && i_s2_dyn.status == ST_ECC &&
              !i_s2_ev.expired && i_s2_depart_later) begin
            // A copy of an ECC failure that leaves after the failure moves the drain end
            d_dyn.last_depart = i_s2_ev.time_stamp;
            d_dyn.deadline = i_s2_drain_deadline;
            d_dyn_we = 1'b1;
            d_hold = 1'b1;
          end else if (i_s2_match && i_s2_dyn.state == ES_RESEND &&
                       i_s2_ev.tag.attempt == i_s2_dyn.attempt) begin
            if (i_s2_ev.expired) begin
              fin = 1'b1;
              fin_status = (i_s2_dyn.status == ST_ECC) ? ST_ECC : ST_TIMEOUT;
              d_dyn.last_unsent = 1'b1;
              d_dyn.nack_held = 1'b0;
            end else begin
              d_dyn.resent = 1'b1;
              d_dyn.last_depart = i_s2_ev.time_stamp;
              d_dyn.answered = 1'b0;
              d_dyn.nack_held = 1'b0;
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

        EV_CANCEL: begin
          if (i_s2_match && i_s2_dyn.state == ES_RESEND && i_s2_ev.tag.attempt == i_s2_dyn.attempt) begin
            fin = 1'b1;
            fin_status = (i_s2_dyn.status == ST_ECC) ? ST_ECC :
                i_s2_dyn.ack_seen ? ST_OK : ST_TIMEOUT;
            d_dyn.last_unsent = 1'b1;
            d_dyn.nack_held = 1'b0;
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
          end else if (i_s2_msg_same) begin
            want_done = i_s2_base.done;
            want_stop = !i_s2_base.done;
          end
        end

        default: ;
      endcase
    end

    // NACK OF THE LATEST COPY
    if (nack_apply) begin
      d_dyn.answered = 1'b1;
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
      d_dyn.answered = i_s2_dyn.state == ES_BACKOFF;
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
    if (d_rec_used && i_s2_rec_lost && !i_s2_msg_newer) begin
      d_msg_we = 1'b1;
      d_stale  = d_stale || (i_s2_ev.kind != EV_NOTE && (!i_s2_msg_same || i_s2_base.done));
      d_poison = !i_s2_base.done;
      if (!i_s2_base.done && !i_s2_base.stop_sent) begin
        d_rec.stop_sent = 1'b1;
        want_stop = 1'b1;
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
    // Without queue room a notice is owed to the record and posted later by an EV_NOTE.
    d_stop = want_stop && i_s2_ev.room;
    d_done = want_done && i_s2_ev.room;
    d_owe_stop = want_stop && !i_s2_ev.room;
    d_owe_done = want_done && !i_s2_ev.room;
    d_drop_stop = want_done;
  end

  // ECC REPORT
  // Record and path verdicts count only when the event uses the word.
  logic [2:0] rpt_corrected;
  logic [2:0] rpt_uncorrected;
  logic       path_used;
  logic       path_lost;

  assign path_used = d_resend || (d_rpt_valid && d_rpt.timeout);
  assign path_lost = path_used && i_s2_path_lost;
  assign rpt_corrected = i_s2_track_corrected + (d_rec_used ? 3'(i_s2_rec_corrected) : 3'd0) +
      3'(path_used && i_s2_path_corrected);
  assign rpt_uncorrected = 3'(i_s2_track_uncorrected) +
      (d_rec_used ? 3'(i_s2_rec_uncorrected) : 3'd0) + 3'(i_s2_depart_lost) + 3'(path_lost);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_s3_ecc_corrected   <= '0;
      o_s3_ecc_uncorrected <= '0;
      o_s3_ecc_valid       <= 1'b0;
      o_s3_poison          <= 1'b0;
    end else begin
      o_s3_ecc_corrected   <= i_s2_valid ? rpt_corrected : 3'd0;
      o_s3_ecc_uncorrected <= i_s2_valid ? rpt_uncorrected : 3'd0;
      o_s3_ecc_valid       <= i_s2_valid && rpt_uncorrected != '0;
      o_s3_poison          <= i_s2_valid && d_poison;
    end
  end

  always_ff @(posedge i_clk) begin
    o_s3_ecc_ram <= (i_s2_track_uncorrected != '0) ? ECC_RAM_REL_TRACK :
        i_s2_depart_lost ? ECC_RAM_REL_DEPART : path_lost ? ECC_RAM_REL_PATH : ECC_RAM_REL_MSG;
    o_s3_ecc_index <= (i_s2_track_uncorrected != '0 || i_s2_depart_lost || path_lost) ?
        16'(i_s2_idx) : 16'(i_s2_msg);
  end

  // STAGE 3: WRITE BACK
  logic       [TAG_ATTEMPT_W-1:0] resend_attempt_r;
  logic       [       PATH_W-1:0] resend_avoid_r;
  logic       [       TIME_W-1:0] resend_first_r;
  logic       [             15:0] msg_gen_r;
  kh_status_e                     done_status_r;
  kh_status_e                     status_r;  // chunk abort and log
  logic       [TAG_ATTEMPT_W-1:0] log_attempt_r;
  logic       [       NODE_W-1:0] log_node_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_s3_valid          <= 1'b0;
      o_s3_dyn_we         <= 1'b0;
      o_s3_msg_we         <= 1'b0;
      o_s3_free           <= 1'b0;
      o_s3_hold           <= 1'b0;
      o_s3_pop            <= 1'b0;
      o_s3_owe_stop       <= 1'b0;
      o_s3_owe_done       <= 1'b0;
      o_s3_drop_stop      <= 1'b0;
      o_resend_valid      <= 1'b0;
      o_chan_done_valid   <= 1'b0;
      o_path_rpt_valid    <= 1'b0;
      o_msg_stop_valid    <= 1'b0;
      o_msg_done_valid    <= 1'b0;
      o_chunk_abort_valid <= 1'b0;
      o_log_valid         <= 1'b0;
      o_ctr_ack           <= 1'b0;
      o_ctr_nack          <= 1'b0;
      o_ctr_stale         <= 1'b0;
      o_ctr_retransmit    <= 1'b0;
      o_ctr_timeout       <= 1'b0;
      o_ctr_exhausted     <= 1'b0;
    end else begin
      o_s3_valid          <= i_s2_valid;
      o_s3_dyn_we         <= i_s2_valid && i_s2_entry && d_dyn_we && !d_free;
      o_s3_msg_we         <= i_s2_valid && d_msg_we;
      o_s3_free           <= i_s2_valid && i_s2_entry && d_free;
      o_s3_hold           <= i_s2_valid && i_s2_entry && d_hold && !d_free;
      o_s3_pop            <= i_s2_valid && i_s2_ev.kind == EV_POP;
      o_s3_owe_stop       <= i_s2_valid && d_owe_stop;
      o_s3_owe_done       <= i_s2_valid && d_owe_done;
      o_s3_drop_stop      <= i_s2_valid && d_drop_stop;
      o_resend_valid      <= i_s2_valid && d_resend;
      o_chan_done_valid   <= i_s2_valid && d_chan_valid;
      o_path_rpt_valid    <= i_s2_valid && d_rpt_valid && !path_lost;
      o_msg_stop_valid    <= i_s2_valid && d_stop;
      o_msg_done_valid    <= i_s2_valid && d_done;
      o_chunk_abort_valid <= i_s2_valid && i_s2_entry && d_abort;
      o_log_valid         <= i_s2_valid && d_log_valid;
      o_ctr_ack           <= i_s2_valid && d_ack;
      o_ctr_nack          <= i_s2_valid && d_nack;
      o_ctr_stale         <= i_s2_valid && d_stale;
      o_ctr_retransmit    <= i_s2_valid && d_retransmit;
      o_ctr_timeout       <= i_s2_valid && d_timeout;
      o_ctr_exhausted     <= i_s2_valid && d_exhausted;
    end
  end

  always_ff @(posedge i_clk) begin
    o_s3_idx <= i_s2_idx;
    o_s3_dyn <= d_dyn;
    o_s3_rec_idx <= i_s2_msg;
    o_s3_rec <= d_rec;
    o_s3_deadline <= d_deadline;
    o_s3_sta <= i_s2_sta;
    o_chan_done <= d_chan;
    o_path_rpt <= d_rpt;
    resend_attempt_r <= d_dyn.attempt;
    resend_avoid_r <= i_s2_path;
    resend_first_r <= i_s2_first_time;
    msg_gen_r <= i_s2_base.gen;
    done_status_r <= d_rec.first_err;
    status_r <= d_status;
    log_attempt_r <= i_s2_dyn.attempt;
    log_node_r <= (i_s2_ev.kind == EV_ANS) ? i_s2_ev.node : '0;
  end

  // RESULT RECORDS
  // Built from the write-back registers, so that no register holds a constant field.
  assign o_resend = '{
          owner: o_s3_sta.owner,
          tag: '{attempt: resend_attempt_r, gen: o_s3_sta.gen, index: TAG_INDEX_W'(o_s3_idx)},
          avoid_path: resend_avoid_r,
          first_time: resend_first_r
      };
  assign o_msg_stop = '{slot: 8'(o_s3_rec_idx), gen: msg_gen_r};
  assign o_msg_done = '{slot: 8'(o_s3_rec_idx), gen: msg_gen_r, status: done_status_r};
  assign o_chunk_abort = '{
          index: o_s3_sta.owner.number[RTAG_INDEX_W-1:0],
          msg_slot: o_s3_sta.owner.slot,
          msg_gen: o_s3_sta.msg_gen,
          status: status_r
      };
  assign o_log = '{
          kind: LOG_PKT_FAILED,
          vi: o_s3_sta.vi,
          node: log_node_r,
          tag: {log_attempt_r, o_s3_sta.gen, TAG_INDEX_W'(o_s3_idx)},
          code: status_r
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
  a_msg_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid && d_drop_stop |-> d_msg_we || i_s2_ev.kind == EV_NOTE);

endmodule
