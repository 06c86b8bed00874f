// Stage 2 decision and stage 3 write-back of the tracking event pipeline.
module kh_rel_decide
  import kh_pkg::*;
  import kh_rel_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int NUM_TRACK = LARGE_NUM_TRACK,
    parameter int NUM_REC = LARGE_NUM_MSG + LARGE_NUM_SERVED,
    localparam int IDX_W = $clog2(NUM_TRACK),
    localparam int REC_W = $clog2(NUM_REC),
    localparam int STATIC_W = $bits(kh_rel_static_t),
    localparam int DYN_W = $bits(kh_rel_dyn_t),
    localparam int MSG_REC_W = $bits(kh_rel_msg_t)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input kh_cfg_t              i_cfg,    // timing fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [TIME_W-1:0] i_time,
    input logic    [NUM_VI-1:0] i_epoch,

    // Stage 1: event, key and RAM read data
    input logic                          i_s1_valid,
    input kh_rel_event_t                 i_s1_ev,
    input logic          [    IDX_W-1:0] i_s1_idx,
    input logic                          i_s1_entry,
    input logic                          i_s1_has_msg,
    input logic          [    REC_W-1:0] i_s1_rec_idx,
    input logic                          i_s1_live,
    input logic                          i_s1_fresh,
    input logic                          i_s1_departed,
    input logic                          i_s1_rec_valid,
    input logic          [ STATIC_W-1:0] i_static_rd,
    input logic          [    DYN_W-1:0] i_dyn_rd,
    input logic          [   TIME_W-1:0] i_depart_rd,
    input logic          [   PATH_W-1:0] i_path_rd,
    input logic          [MSG_REC_W-1:0] i_msg_rd,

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
    output logic                        o_s3_owe_stop,  // stop due with no queue room
    output logic                        o_s3_owe_done,  // done due with no queue room
    output logic                        o_s3_drop_stop, // a done replaces an owed stop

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

  localparam int VIX_W = $clog2(NUM_VI);

  localparam kh_rel_dyn_t DYN_FRESH = '{
      state: ES_WAIT,
      attempt: '0,
      ack_seen: 1'b0,
      resent: 1'b0,
      answered: 1'b0,
      abort_owed: 1'b0,
      nacks: '0,
      status: ST_OK,
      last_depart: '0,
      deadline: '0
  };

  function automatic logic is_late(input logic [TIME_W-1:0] diff);
    return !diff[TIME_W-1];
  endfunction

  function automatic logic [TIME_W-1:0] backoff_delay(
      input logic [23:0] base, input logic [3:0] max_shift, input logic [3:0] count);
    logic [ 3:0] shift;
    logic [39:0] wide;
    shift = (count < max_shift) ? count : max_shift;
    wide  = {16'b0, base} << shift;
    return (wide >= (40'd1 << WAIT_CAP_W)) ? (TIME_W'(1) << WAIT_CAP_W) : wide[TIME_W-1:0];
  endfunction

  function automatic kh_status_e nack_status(input kh_nack_e code);
    case (code)
      NACK_FAULT: return ST_FAULT;
      NACK_FULL: return ST_FULL;
      NACK_BUSY: return ST_BUSY;
      default: return ST_PROT;
    endcase
  endfunction

  // TIME BASES
  // Registered differences keep each deadline test to one subtraction.
  logic [TIME_W-1:0] now_r;
  logic [TIME_W-1:0] timeout_base_r;
  logic [TIME_W-1:0] drain_base_r;

  always_ff @(posedge i_clk) begin
    now_r          <= i_time;
    timeout_base_r <= i_time - TIME_W'(i_cfg.timeout);
    drain_base_r   <= i_time - TIME_W'(i_cfg.drain);
  end

  // STAGE 1: ARITHMETIC
  logic                        s1_valid;
  kh_rel_event_t               s1_ev;
  logic           [ IDX_W-1:0] s1_idx;
  logic                        s1_entry;
  logic                        s1_has_msg;
  logic           [ REC_W-1:0] s1_msg;
  logic                        s1_live;
  logic                        s1_rec_valid;
  kh_rel_static_t              s1_sta;
  kh_rel_dyn_t                 s1_dyn;
  kh_rel_msg_t                 s1_rec;
  kh_rel_msg_t                 s1_base;
  logic           [TIME_W-1:0] s1_last;
  logic                        s1_sent;
  logic           [      15:0] s1_gen;
  logic           [      15:0] s1_gen_diff;

  assign s1_valid = i_s1_valid;
  assign s1_ev = i_s1_ev;
  assign s1_idx = i_s1_idx;
  assign s1_entry = i_s1_entry;
  assign s1_has_msg = i_s1_has_msg;
  assign s1_msg = i_s1_rec_idx;
  assign s1_live = i_s1_live;
  assign s1_rec_valid = i_s1_rec_valid;
  assign s1_sta = kh_rel_static_t'(i_static_rd);
  assign s1_dyn = i_s1_fresh ? DYN_FRESH : kh_rel_dyn_t'(i_dyn_rd);
  assign s1_rec = kh_rel_msg_t'(i_msg_rd);
  // An expired copy never left, so the copy before it is the last one out
  assign s1_last = (s1_ev.kind == EV_DEPART && !s1_ev.expired) ? s1_ev.time_stamp :
      (s1_dyn.resent ? s1_dyn.last_depart : i_depart_rd);
  assign s1_sent = s1_dyn.resent || i_s1_departed || s1_ev.kind == EV_DEPART;
  // An owed notice reads the record as it stands
  assign s1_gen = s1_entry ? s1_sta.msg_gen : (s1_ev.kind == EV_NOTE) ? s1_rec.gen : s1_ev.gen;
  assign s1_gen_diff = s1_gen - s1_rec.gen;

  always_comb begin
    if (s1_rec_valid && s1_rec.gen == s1_gen) begin
      s1_base = s1_rec;
    end else begin
      s1_base = '0;
      s1_base.gen = s1_gen;
      s1_base.first_err = ST_OK;
    end
  end

  // STAGE 2: DECIDE
  logic                        s2_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rel_event_t               s2_ev;  // message fields are consumed in stage 1
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [ IDX_W-1:0] s2_idx;
  logic                        s2_entry;
  logic                        s2_has_msg;
  logic           [ REC_W-1:0] s2_msg;
  logic                        s2_match;
  logic                        s2_fenced;
  kh_rel_static_t              s2_sta;
  kh_rel_dyn_t                 s2_dyn;
  logic           [PATH_W-1:0] s2_path;
  logic           [TIME_W-1:0] s2_first_time;
  logic                        s2_wait_expired;
  logic                        s2_deadline_expired;
  logic                        s2_drain_done;
  logic           [TIME_W-1:0] s2_wait_deadline;
  logic           [TIME_W-1:0] s2_drain_deadline;
  logic           [TIME_W-1:0] s2_backoff_deadline;
  logic           [TIME_W-1:0] s2_retry_deadline;
  logic                        s2_msg_same;
  logic                        s2_msg_newer;
  kh_rel_msg_t                 s2_base;
  logic           [      23:0] s2_fin_plus;
  logic                        s2_eq_final_plus;
  logic                        s2_eq_count_fin;
  logic                        s2_last_try;

  always_ff @(posedge i_clk) begin
    s2_ev <= s1_ev;
    s2_match <= s1_live && (s1_ev.kind == EV_POP || s1_sta.gen == s1_ev.tag.gen);
    s2_fenced <= 32'(s1_sta.vi) < NUM_VI && i_epoch[s1_sta.vi[VIX_W-1:0]] != s1_sta.epoch;
    s2_sta <= s1_sta;
    s2_dyn <= s1_dyn;
    s2_path <= i_path_rd;
    s2_first_time <= i_depart_rd;
    s2_wait_expired <= s1_sent && is_late(timeout_base_r - s1_last);
    s2_deadline_expired <= is_late(now_r - s1_dyn.deadline);
    s2_drain_done <= is_late(drain_base_r - s1_last);
    s2_wait_deadline <= (s1_sent ? s1_last : now_r) + TIME_W'(i_cfg.timeout);
    s2_drain_deadline <= s1_last + TIME_W'(i_cfg.drain);
    s2_backoff_deadline <= now_r + backoff_delay(
        i_cfg.backoff_base, i_cfg.backoff_max, s1_dyn.nacks
    );
    s2_retry_deadline <= now_r + TIME_W'(1 << GRAN_W);
    s2_msg_same <= s1_rec_valid && s1_rec.gen == s1_gen;
    s2_msg_newer <= !s1_rec_valid || (s1_gen_diff != '0 && !s1_gen_diff[15]);
    s2_base <= s1_base;
    s2_fin_plus <= s1_base.finished + 24'd1;
    s2_eq_final_plus <= s1_base.final_count == s1_base.finished + 24'd1;
    s2_eq_count_fin <= s1_ev.count == s1_base.finished;
    s2_last_try <= 32'(s1_dyn.attempt) + 1 >= ((i_cfg.retry_limit == '0) ? 1 :
                                               32'(i_cfg.retry_limit));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_idx     <= s1_idx;
    s2_entry   <= s1_entry;
    s2_has_msg <= s1_has_msg;
    s2_msg     <= s1_msg;
  end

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

  always_comb begin
    logic fin;
    logic fin_now;
    logic fence_free;
    logic stopped;
    logic copy_out;
    logic msg_count;
    logic msg_final;
    logic done_now;
    logic want_stop;
    logic want_done;
    kh_status_e fin_status;
    kh_status_e msg_err;
    kh_status_e code_status;

    d_dyn = s2_dyn;
    d_dyn_we = 1'b0;
    d_free = 1'b0;
    d_finish = 1'b0;
    d_hold = 1'b0;
    d_deadline = s2_dyn.deadline;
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
    d_rec = s2_base;
    d_stop = 1'b0;
    d_done = 1'b0;
    d_owe_stop = 1'b0;
    d_owe_done = 1'b0;
    d_drop_stop = 1'b0;
    d_abort = 1'b0;
    d_status = ST_OK;

    fin = 1'b0;
    fin_now = 1'b0;
    fence_free = 1'b0;
    fin_status = ST_OK;
    msg_count = 1'b0;
    msg_final = 1'b0;
    msg_err = ST_OK;
    done_now = 1'b0;
    want_stop = 1'b0;
    want_done = 1'b0;
    stopped = s2_msg_same && s2_base.first_err != ST_OK;
    copy_out = 1'b0;
    code_status = nack_status(s2_ev.code);

    // EVENT
    case (s2_ev.kind)
      EV_ANS: begin
        if (!s2_match) begin
          d_stale = 1'b1;
        end else if (s2_fenced) begin
          d_stale = 1'b1;
          fence_free = 1'b1;
        end else if (s2_dyn.state == ES_DRAIN) begin
          // An ACK of any copy during the drain turns a pending failure into OK
          if (!s2_ev.nack && s2_dyn.status != ST_OK && !s2_dyn.abort_owed) begin
            d_ack = 1'b1;
            d_rpt_valid = 1'b1;
            d_rpt = '{timeout: 1'b0, path: s2_ev.path};
            d_dyn.status = ST_OK;
            d_dyn_we = 1'b1;
            d_hold = 1'b1;
          end else begin
            d_stale = 1'b1;
          end
        end else if (!s2_ev.nack) begin
          d_ack = 1'b1;
          d_rpt_valid = 1'b1;
          d_rpt = '{timeout: 1'b0, path: s2_ev.path};
          if (s2_dyn.state == ES_RESEND) begin
            d_dyn.ack_seen = 1'b1;
            d_dyn_we = 1'b1;
          end else begin
            fin = 1'b1;
          end
        end else if (s2_ev.tag.attempt != s2_dyn.attempt || s2_dyn.state != ES_WAIT) begin
          d_stale = 1'b1;
        end else begin
          d_nack = 1'b1;
          if (s2_ev.code == NACK_STALE) begin
            fin = 1'b1;
          end else if (s2_ev.code == NACK_FAULT || s2_ev.code == NACK_FULL ||
                       s2_ev.code == NACK_BUSY) begin
            if (stopped || s2_last_try) begin
              d_exhausted = !stopped;
              fin = 1'b1;
              fin_status = code_status;
            end else begin
              d_dyn.state = ES_BACKOFF;
              d_dyn.deadline = s2_backoff_deadline;
              d_dyn.nacks = (s2_dyn.nacks == 4'hf) ? 4'hf : s2_dyn.nacks + 4'd1;
              d_dyn.status = code_status;
              d_dyn.answered = 1'b1;
              d_dyn_we = 1'b1;
              d_hold = 1'b1;
              d_deadline = s2_backoff_deadline;
            end
          end else begin
            fin = 1'b1;
            fin_status = ST_PROT;
          end
        end
      end

      EV_POP: begin
        if (s2_fenced) begin
          fence_free = 1'b1;
        end else begin
          case (s2_dyn.state)
            ES_WAIT: begin
              if (!s2_wait_expired) begin
                d_hold = 1'b1;
                d_deadline = s2_wait_deadline;
              end else begin
                d_timeout = 1'b1;
                d_rpt_valid = 1'b1;
                d_rpt = '{timeout: 1'b1, path: s2_path};
                if (stopped || s2_last_try) begin
                  d_exhausted = !stopped;
                  fin = 1'b1;
                  fin_status = ST_TIMEOUT;
                  copy_out = 1'b1;
                end else begin
                  d_resend = 1'b1;
                end
              end
            end
            ES_BACKOFF: begin
              if (!s2_deadline_expired) begin
                d_hold = 1'b1;
              end else if (stopped) begin
                fin = 1'b1;
                fin_status = s2_dyn.status;
              end else begin
                d_resend = 1'b1;
              end
            end
            ES_DRAIN: begin
              if (!s2_deadline_expired) begin
                d_hold = 1'b1;
              end else begin
                fin_now = 1'b1;
                fin_status = s2_dyn.status;
              end
            end
            default: ;
          endcase
        end
      end

      EV_DEPART: begin
        if (s2_match && s2_dyn.state == ES_RESEND && s2_ev.tag.attempt == s2_dyn.attempt) begin
          if (s2_fenced) begin
            fence_free = 1'b1;
          end else if (s2_ev.expired) begin
            fin = 1'b1;
            fin_status = ST_TIMEOUT;
            copy_out = !s2_dyn.answered;
          end else begin
            d_dyn.resent = 1'b1;
            d_dyn.last_depart = s2_ev.time_stamp;
            d_dyn_we = 1'b1;
            if (s2_dyn.ack_seen) begin
              fin = 1'b1;
            end else begin
              d_dyn.state = ES_WAIT;
              d_hold = 1'b1;
              d_deadline = s2_wait_deadline;
            end
          end
        end
      end

      EV_CANCEL: begin
        if (s2_match && s2_dyn.state == ES_RESEND && s2_ev.tag.attempt == s2_dyn.attempt) begin
          if (s2_fenced) begin
            fence_free = 1'b1;
          end else begin
            fin = 1'b1;
            fin_status = s2_dyn.ack_seen ? ST_OK : ST_TIMEOUT;
            copy_out = !s2_dyn.answered;
          end
        end
      end

      EV_CHUNK: begin
        msg_count = 1'b1;
        msg_err   = s2_ev.status;
      end

      EV_FINAL: begin
        msg_final = 1'b1;
      end

      EV_NOTE: begin
        if (s2_msg_same) begin
          want_done = s2_base.done;
          want_stop = !s2_base.done;
        end
      end

      default: ;
    endcase

    // RESEND
    if (d_resend) begin
      d_retransmit = 1'b1;
      d_dyn.state = ES_RESEND;
      d_dyn.attempt = s2_dyn.attempt + 1'b1;
      d_dyn.ack_seen = 1'b0;
      d_dyn.answered = s2_dyn.state == ES_BACKOFF;
      d_dyn_we = 1'b1;
    end

    // An earlier mailbox copy may have been enqueued, so a NACK code is not the outcome
    if (fin && s2_sta.mbx && d_dyn.resent && fin_status != ST_OK) begin
      fin_status = ST_TIMEOUT;
    end

    // FINISH
    // A packet sent more than once, or failing with its last copy unanswered, completes only
    // DRAIN after that copy left. The failure stays pending, so it does not stop the message
    // before the drain ends.
    if (fin && (d_dyn.resent || (fin_status != ST_OK && copy_out)) && !s2_drain_done) begin
      d_dyn.state = ES_DRAIN;
      d_dyn.deadline = s2_drain_deadline;
      d_dyn.status = fin_status;
      d_dyn_we = 1'b1;
      d_hold = 1'b1;
      d_deadline = s2_drain_deadline;
    end else if ((fin || fin_now) && s2_sta.owner.kind == OWN_CHUNK && fin_status != ST_OK &&
                 !s2_ev.abort_room) begin
      // A failed READ_REQ with no room for its chunk abort keeps its entry, and the timer tries
      // again a slot later. The message takes the error now, so its stop is not held back.
      d_dyn.state = ES_DRAIN;
      d_dyn.status = fin_status;
      d_dyn.deadline = s2_retry_deadline;
      d_dyn.abort_owed = 1'b1;
      d_dyn_we = 1'b1;
      d_hold = 1'b1;
      d_deadline = s2_retry_deadline;
      d_status = fin_status;
      d_log_valid = !s2_dyn.abort_owed;
      msg_err = s2_dyn.abort_owed ? ST_OK : fin_status;
    end else if (fin || fin_now) begin
      d_free = 1'b1;
      d_finish = 1'b1;
      d_status = fin_status;
      d_log_valid = fin_status != ST_OK && !s2_dyn.abort_owed;
      case (s2_sta.owner.kind)
        OWN_PKT: begin
          d_chan_valid = 1'b1;
          d_chan.vi = s2_sta.owner.slot;
          d_chan.chan = s2_sta.owner.number[CHAN_W-1:0];
          d_chan.code = fin_status;
          d_chan.state = (fin_status == ST_OK) ? CH_ACKED :
              (fin_status == ST_TIMEOUT) ? CH_TIMEOUT : CH_NACKED;
        end
        OWN_CHUNK: begin
          msg_err = s2_dyn.abort_owed ? ST_OK : fin_status;
          d_abort = fin_status != ST_OK;
        end
        default: begin
          msg_count = 1'b1;
          msg_err   = fin_status;
        end
      endcase
    end

    if (fence_free) begin
      d_free   = 1'b1;
      d_finish = 1'b0;
      d_dyn_we = 1'b0;
      d_hold   = 1'b0;
      d_abort  = 1'b0;
    end

    // MESSAGE RECORD
    if (s2_has_msg && (msg_count || msg_final || msg_err != ST_OK)) begin
      if ((s2_msg_same && s2_base.done) || (!s2_msg_same && !s2_msg_newer)) begin
        d_stale = 1'b1;
      end else begin
        d_msg_we = 1'b1;
        if (msg_count) begin
          d_rec.finished = s2_fin_plus;
        end
        if (msg_final) begin
          d_rec.final_valid = 1'b1;
          d_rec.final_count = s2_ev.count;
          done_now = s2_eq_count_fin;
        end else if (msg_count) begin
          done_now = s2_base.final_valid && s2_eq_final_plus;
        end
        if (msg_err != ST_OK && s2_base.first_err == ST_OK) begin
          d_rec.first_err = msg_err;
          if (!s2_base.stop_sent && !done_now) begin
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
    d_stop = want_stop && s2_ev.room;
    d_done = want_done && s2_ev.room;
    d_owe_stop = want_stop && !s2_ev.room;
    d_owe_done = want_done && !s2_ev.room;
    d_drop_stop = want_done;
  end

  // STAGE 3: WRITE BACK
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
      o_s3_valid          <= s2_valid;
      o_s3_dyn_we         <= s2_valid && s2_entry && d_dyn_we && !d_free;
      o_s3_msg_we         <= s2_valid && d_msg_we;
      o_s3_free           <= s2_valid && s2_entry && d_free;
      o_s3_hold           <= s2_valid && s2_entry && d_hold && !d_free;
      o_s3_pop            <= s2_valid && s2_ev.kind == EV_POP;
      o_s3_owe_stop       <= s2_valid && d_owe_stop;
      o_s3_owe_done       <= s2_valid && d_owe_done;
      o_s3_drop_stop      <= s2_valid && d_drop_stop;
      o_resend_valid      <= s2_valid && d_resend;
      o_chan_done_valid   <= s2_valid && d_chan_valid;
      o_path_rpt_valid    <= s2_valid && d_rpt_valid;
      o_msg_stop_valid    <= s2_valid && d_stop;
      o_msg_done_valid    <= s2_valid && d_done;
      o_chunk_abort_valid <= s2_valid && s2_entry && d_abort;
      o_log_valid         <= s2_valid && d_log_valid;
      o_ctr_ack           <= s2_valid && d_ack;
      o_ctr_nack          <= s2_valid && d_nack;
      o_ctr_stale         <= s2_valid && d_stale;
      o_ctr_retransmit    <= s2_valid && d_retransmit;
      o_ctr_timeout       <= s2_valid && d_timeout;
      o_ctr_exhausted     <= s2_valid && d_exhausted;
    end
  end

  always_ff @(posedge i_clk) begin
    o_s3_idx <= s2_idx;
    o_s3_dyn <= d_dyn;
    o_s3_rec_idx <= s2_msg;
    o_s3_rec <= d_rec;
    o_s3_deadline <= d_deadline;
    o_s3_sta <= s2_sta;
    o_resend <= '{
        owner: s2_sta.owner,
        tag: '{attempt: d_dyn.attempt, gen: s2_sta.gen, index: TAG_INDEX_W'(s2_idx)},
        avoid_path: s2_path,
        first_time: s2_first_time
    };
    o_chan_done <= d_chan;
    o_path_rpt <= d_rpt;
    o_msg_stop <= '{slot: 8'(s2_msg), gen: s2_base.gen};
    o_msg_done <= '{slot: 8'(s2_msg), gen: s2_base.gen, status: d_rec.first_err};
    o_chunk_abort <= '{
        index: s2_sta.owner.number[RTAG_INDEX_W-1:0],
        msg_slot: s2_sta.owner.slot,
        msg_gen: s2_sta.msg_gen,
        status: d_status
    };
    o_log <= '{
        kind: LOG_PKT_FAILED,
        vi: s2_sta.vi,
        node: (s2_ev.kind == EV_ANS) ? s2_ev.node : '0,
        tag: {s2_dyn.attempt, s2_sta.gen, TAG_INDEX_W'(s2_idx)},
        code: d_status
    };
  end

  // ASSERTIONS
  a_resent_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid && s2_entry && d_finish && d_dyn.resent |-> s2_drain_done);
  a_resent_mbx_no_nack_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid && d_finish && s2_sta.mbx && d_dyn.resent
      |-> d_status == ST_OK || d_status == ST_TIMEOUT);
  a_abort_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid && s2_entry && d_abort |-> s2_ev.abort_room && d_free);
  a_abort_owed_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid && s2_entry && d_dyn_we && d_dyn.abort_owed |-> s2_sta.owner.kind == OWN_CHUNK);
  a_msg_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid && d_drop_stop |-> d_msg_we || s2_ev.kind == EV_NOTE);

endmodule
