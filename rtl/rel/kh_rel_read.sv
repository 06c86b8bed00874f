// Stage 1 of the tracking event pipeline: RAM data, message record forwarding and time arithmetic.
module kh_rel_read
  import kh_pkg::*;
  import kh_rel_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int NUM_TRACK = LARGE_NUM_TRACK,
    parameter int NUM_REC = LARGE_NUM_MSG + LARGE_NUM_SERVED,
    localparam int IDX_W = $clog2(NUM_TRACK),
    localparam int REC_W = $clog2(NUM_REC)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input kh_cfg_t              i_cfg,    // timing fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [TIME_W-1:0] i_time,
    input logic    [NUM_VI-1:0] i_epoch,

    // Stage 1: event, key and RAM read data
    input logic                         i_s1_valid,
    input kh_rel_event_t                i_s1_ev,
    input logic            [ IDX_W-1:0] i_s1_idx,
    input logic                         i_s1_entry,
    input logic                         i_s1_has_msg,
    input logic            [ REC_W-1:0] i_s1_rec_idx,
    input logic                         i_s1_live,
    input logic                         i_s1_fresh,
    input logic                         i_s1_departed,
    input logic                         i_s1_rec_valid,
    input logic                         i_s1_poison_wait,
    input kh_rel_static_t               i_static_rd,
    input logic                         i_static_corrected,
    input logic                         i_static_uncorrectable,
    input kh_rel_owner_t                i_owner_rd,
    input logic                         i_owner_corrected,
    input logic                         i_owner_uncorrectable,
    input kh_rel_dyn_t                  i_dyn_rd,
    input logic                         i_dyn_corrected,
    input logic                         i_dyn_uncorrectable,
    input logic            [TIME_W-1:0] i_depart_rd,
    input logic                         i_depart_corrected,
    input logic                         i_depart_uncorrectable,
    input logic            [PATH_W-1:0] i_path_rd,
    input logic                         i_path_corrected,
    input logic                         i_path_uncorrectable,
    input kh_rel_msg_t                  i_msg_rd,
    input logic                         i_msg_corrected,
    input logic                         i_msg_uncorrectable,
    input kh_rel_msg_tag_t              i_msg_tag_rd,
    input logic                         i_msg_tag_corrected,
    input logic                         i_msg_tag_uncorrectable,

    // Message record write-back, forwarded to the events behind it
    input logic                    i_wb_msg_we,
    input logic        [REC_W-1:0] i_wb_rec_idx,
    input kh_rel_msg_t             i_wb_rec,

    // Stage 2 operands
    output logic                        o_s2_valid,
    output kh_rel_event_t               o_s2_ev,
    output logic           [ IDX_W-1:0] o_s2_idx,
    output logic                        o_s2_entry,
    output logic                        o_s2_has_msg,
    output logic           [ REC_W-1:0] o_s2_msg,
    output logic                        o_s2_match,
    output logic                        o_s2_fenced,
    output logic                        o_s2_ownerless,
    output logic                        o_s2_sent,
    output kh_rel_static_t              o_s2_sta,
    output kh_rel_dyn_t                 o_s2_dyn,
    output logic           [PATH_W-1:0] o_s2_path,
    output logic           [TIME_W-1:0] o_s2_first_time,
    output logic                        o_s2_wait_expired,
    output logic                        o_s2_deadline_expired,
    output logic                        o_s2_drain_done,
    output logic           [TIME_W-1:0] o_s2_wait_deadline,
    output logic           [TIME_W-1:0] o_s2_drain_deadline,
    output logic                        o_s2_ans_newest,
    output logic           [TIME_W-1:0] o_s2_older,
    output logic                        o_s2_older_valid,
    output logic                        o_s2_older_done,
    output logic           [TIME_W-1:0] o_s2_older_deadline,
    output logic           [TIME_W-1:0] o_s2_backoff_deadline,
    output logic           [TIME_W-1:0] o_s2_retry_deadline,
    output logic                        o_s2_last_try,
    output logic                        o_s2_msg_same,
    output logic                        o_s2_msg_newer,
    output kh_rel_msg_t                 o_s2_base,
    output logic           [      23:0] o_s2_fin_plus,
    output logic                        o_s2_eq_final_plus,
    output logic                        o_s2_eq_count_fin,

    // Stage 2 ECC verdicts
    output logic              o_s2_track_fail,         // fail the entry with ECC now
    output logic              o_s2_depart_lost,        // departure word lost just now
    output logic [TIME_W-1:0] o_s2_now,
    output logic              o_s2_depart_later,       // the copy left after the last one known
    output logic              o_s2_path_corrected,
    output logic              o_s2_path_lost,
    output logic [TIME_W-1:0] o_s2_ecc_deadline,       // drain end counted from now
    output logic [       2:0] o_s2_track_corrected,
    output logic [       1:0] o_s2_track_uncorrected,  // at most three words lost
    output logic              o_s2_rec_lost,           // record read uncorrectable
    output logic              o_s2_rec_dead,           // and its generation copy too
    output logic              o_s2_poison_wait,
    output logic [       1:0] o_s2_rec_corrected,
    output logic [       1:0] o_s2_rec_uncorrected
);

  localparam int VIX_W = $clog2(NUM_VI);

  localparam kh_rel_dyn_t DYN_FRESH = '{
      state: ES_WAIT,
      attempt: '0,
      ack_seen: 1'b0,
      resent: 1'b0,
      answered: 1'b0,
      unsent: '0,
      nack_held: 1'b0,
      abort_owed: 1'b0,
      first_lost: 1'b0,
      nacks: '0,
      status: ST_OK,
      last_depart: '0,
      older_valid: 1'b0,
      older_seen: 1'b0,
      older_depart: '0,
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

  // Record as the event sees it: the stored one if its generation matches, else a fresh one
  function automatic kh_rel_msg_t msg_base(input logic valid, input kh_rel_msg_t rec,
                                           input logic [15:0] gen);
    kh_rel_msg_t base;
    if (valid && rec.gen == gen) begin
      base = rec;
    end else begin
      base = '0;
      base.gen = gen;
      base.first_err = ST_OK;
    end
    return base;
  endfunction

  function automatic logic msg_newer(input logic valid, input logic [15:0] rec_gen,
                                     input logic [15:0] gen);
    logic [15:0] diff;
    diff = gen - rec_gen;
    return !valid || (diff != '0 && !diff[15]);
  endfunction

  // TIME BASES
  // Registered differences keep each deadline test to one subtraction.
  logic [TIME_W-1:0] now_r;
  logic [TIME_W-1:0] timeout_base_r;
  logic [TIME_W-1:0] drain_base_r;

  // A lost departure word gives the mailbox age one cycle past the retry stop, the oldest time
  // that kh_net still sees as expired for the next 2^31 cycles.
  logic [TIME_W-1:0] age_limit_r;
  logic [TIME_W-1:0] oldest_r;

  always_ff @(posedge i_clk) begin
    age_limit_r <= i_cfg.lifetime - TIME_W'(i_cfg.fabric_lat) - TIME_W'(i_cfg.rx_hold) + 1'b1;
    oldest_r    <= i_time - age_limit_r;
  end

  always_ff @(posedge i_clk) begin
    now_r          <= i_time;
    timeout_base_r <= i_time - TIME_W'(i_cfg.timeout);
    drain_base_r   <= i_time - TIME_W'(i_cfg.drain);
  end

  // MESSAGE FORWARDING
  // A record read at issue misses the writes of the three events ahead of it. The two older
  // writes are merged here from the write stage and its delayed copy, and the newest one in
  // stage 2, where the event ahead has just reached the write stage.
  logic                    wb1_we_r;
  logic        [REC_W-1:0] wb1_idx_r;
  kh_rel_msg_t             wb1_rec_r;
  logic                    s1_fwd_wb;
  logic                    s1_fwd_wb1;
  kh_rel_msg_t             s1_rec;
  logic                    s1_rec_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb1_we_r <= 1'b0;
    end else begin
      wb1_we_r <= i_wb_msg_we;
    end
  end

  always_ff @(posedge i_clk) begin
    wb1_idx_r <= i_wb_rec_idx;
    wb1_rec_r <= i_wb_rec;
  end

  assign s1_fwd_wb = i_wb_msg_we && i_wb_rec_idx == i_s1_rec_idx;
  assign s1_fwd_wb1 = wb1_we_r && wb1_idx_r == i_s1_rec_idx;
  assign s1_rec_valid = s1_fwd_wb || s1_fwd_wb1 || i_s1_rec_valid;

  // POISONED RECORD
  // A record that cannot be read is rebuilt from its generation copy. It keeps no count and
  // ends with ECC once no live entry of its message remains. With the copy lost as well, the
  // record is dead: it takes the event's generation and reads as done, so that nothing of it
  // is posted and only a newer generation starts it afresh.
  logic               s1_rec_read;
  logic               s1_rec_lost;
  logic               s1_rec_dead;
  logic        [15:0] s1_dead_gen;
  kh_rel_msg_t        s1_poisoned;

  assign s1_rec_read = i_s1_valid && !s1_fwd_wb && !s1_fwd_wb1 && i_s1_rec_valid;
  assign s1_rec_lost = s1_rec_read && i_msg_uncorrectable;
  assign s1_rec_dead = s1_rec_lost && i_msg_tag_uncorrectable;

  always_comb begin
    s1_poisoned           = '0;
    s1_poisoned.gen       = s1_rec_dead ? s1_dead_gen : i_msg_tag_rd.gen;
    s1_poisoned.done      = s1_rec_dead || i_msg_tag_rd.done;
    s1_poisoned.stop_sent = s1_rec_dead || i_msg_tag_rd.stop_sent;
    s1_poisoned.first_err = ST_ECC;
    s1_poisoned.poison    = 1'b1;
  end

  assign s1_rec = s1_fwd_wb ? i_wb_rec : s1_fwd_wb1 ? wb1_rec_r :
      s1_rec_lost ? s1_poisoned : i_msg_rd;

  // TRACKING WORD CHECK
  // An entry already failed with ECC keeps that status, and a static word that is still bad is
  // then read through its copy without a second report.
  logic           s1_used;
  logic           s1_dyn_used;
  logic           s1_ecc_failed;
  logic           s1_static_lost;
  logic           s1_dyn_lost;
  logic           s1_track_fail;
  logic           s1_ownerless;
  kh_rel_static_t s1_from_owner;

  assign s1_used = i_s1_valid && i_s1_entry && i_s1_live;
  assign s1_dyn_used = s1_used && !i_s1_fresh;
  assign s1_ecc_failed = s1_dyn_used && !i_dyn_uncorrectable && i_dyn_rd.status == ST_ECC;
  assign s1_static_lost = s1_used && i_static_uncorrectable;
  assign s1_dyn_lost = s1_dyn_used && i_dyn_uncorrectable;
  assign s1_track_fail = (s1_static_lost || s1_dyn_lost) && !s1_ecc_failed;
  // Neither word names the owner, VI, epoch or generation. The entry is then matched on its
  // index alone and treated as fenced, so it drains as an ECC failure and posts nothing.
  assign s1_ownerless = s1_static_lost && i_owner_uncorrectable;

  always_comb begin
    s1_from_owner              = '0;
    s1_from_owner.gen          = i_owner_rd.gen;
    s1_from_owner.owner.kind   = i_owner_rd.kind;
    s1_from_owner.owner.slot   = i_owner_rd.slot;
    s1_from_owner.owner.number = i_owner_rd.number;
    s1_from_owner.msg_gen      = i_owner_rd.msg_gen;
    s1_from_owner.mbx          = i_owner_rd.mbx;
    s1_from_owner.vi           = i_owner_rd.vi;
    s1_from_owner.epoch        = i_owner_rd.epoch;
  end

  // STAGE 1: ARITHMETIC
  kh_rel_event_t               s1_ev;
  kh_rel_static_t              s1_sta;
  kh_rel_dyn_t                 s1_dyn;
  kh_rel_msg_t                 s1_base;
  logic           [TIME_W-1:0] s1_newest;
  logic           [TIME_W-1:0] s1_last;
  logic                        s1_sent;
  logic                        s1_new_copy;
  logic           [TIME_W-1:0] s1_older;
  logic                        s1_older_valid;
  logic           [      15:0] s1_gen;
  logic                        s1_depart_used;
  logic                        s1_depart_lost;

  assign s1_ev = i_s1_ev;
  assign s1_sta = i_static_uncorrectable ? s1_from_owner : i_static_rd;
  assign s1_dead_gen = i_s1_entry ? s1_sta.msg_gen : s1_ev.gen;
  assign s1_dyn = (i_s1_fresh || i_dyn_uncorrectable) ? DYN_FRESH : i_dyn_rd;
  // An expired copy never left, so the copy before it is the last one out. A lost departure
  // word counts from now for the timeout and the drain, which can only delay them.
  assign s1_depart_used = s1_used && i_s1_departed && !s1_dyn.first_lost;
  assign s1_depart_lost = s1_depart_used && i_depart_uncorrectable;
  assign s1_newest = (s1_dyn.resent || s1_dyn.first_lost) ? s1_dyn.last_depart :
      s1_depart_lost ? now_r : i_depart_rd;
  assign s1_last = (s1_ev.kind == EV_DEPART && !s1_ev.expired) ? s1_ev.time_stamp : s1_newest;

  logic [TAG_ATTEMPT_W-1:0] s1_newest_attempt;

  // A later copy that leaves makes the copy before it an older one, which still counts for the
  // drain unless its own attempt was answered. Answers to older copies are not tracked.
  assign s1_new_copy = s1_ev.kind == EV_DEPART && !s1_ev.expired && !s1_dyn.answered;
  assign s1_older = s1_new_copy ? s1_newest : s1_dyn.older_depart;
  assign s1_older_valid = s1_new_copy || s1_dyn.older_valid;
  assign s1_newest_attempt = s1_dyn.attempt - TAG_ATTEMPT_W'(s1_dyn.state == ES_RESEND) -
      s1_dyn.unsent;

  assign s1_sent = s1_dyn.resent || i_s1_departed || s1_ev.kind == EV_DEPART;
  // An owed notice reads the record as it stands
  assign s1_gen = i_s1_entry ? s1_sta.msg_gen : (s1_ev.kind == EV_NOTE) ? s1_rec.gen : s1_ev.gen;
  // A lost record seen by an older event stays poisoned, so that the write-back keeps it
  assign s1_base = (s1_rec_lost && !msg_newer(
      1'b1, s1_rec.gen, s1_gen
  )) ? s1_rec : msg_base(
      s1_rec_valid, s1_rec, s1_gen
  );

  // STAGE 2 REGISTERS
  logic               s2_rd_same;
  logic               s2_rd_newer;
  kh_rel_msg_t        s2_rd_base;
  logic        [23:0] s2_rd_fin_plus;
  logic               s2_rd_eq_final_plus;
  logic               s2_rd_eq_count_fin;
  logic        [15:0] s2_gen;
  logic               s2_rd_rec_lost;
  logic               s2_rd_rec_dead;
  logic        [ 1:0] s2_rd_rec_corrected;
  logic        [ 1:0] s2_rd_rec_uncorrected;

  always_ff @(posedge i_clk) begin
    o_s2_ev <= s1_ev;
    o_s2_match <= i_s1_live && (s1_ev.kind == EV_POP || s1_ownerless ||
                                s1_sta.gen == s1_ev.tag.gen);
    o_s2_fenced <= s1_ownerless ||
        (32'(s1_sta.vi) < NUM_VI && i_epoch[s1_sta.vi[VIX_W-1:0]] != s1_sta.epoch);
    o_s2_ownerless <= s1_ownerless;
    o_s2_sta <= s1_sta;
    o_s2_dyn <= s1_dyn;
    o_s2_path <= i_path_rd;
    o_s2_first_time <= (s1_dyn.first_lost || s1_depart_lost) ? oldest_r : i_depart_rd;
    o_s2_sent <= s1_sent;
    o_s2_wait_expired <= s1_sent && is_late(timeout_base_r - s1_last);
    o_s2_deadline_expired <= is_late(now_r - s1_dyn.deadline);
    o_s2_drain_done <= is_late(drain_base_r - s1_last);
    o_s2_wait_deadline <= (s1_sent ? s1_last : now_r) + TIME_W'(i_cfg.timeout);
    o_s2_drain_deadline <= s1_last + TIME_W'(i_cfg.drain);
    o_s2_ans_newest <= s1_ev.tag.attempt == s1_newest_attempt;
    o_s2_older <= s1_older;
    o_s2_older_valid <= s1_older_valid;
    o_s2_older_done <= !s1_older_valid || is_late(drain_base_r - s1_older);
    o_s2_older_deadline <= s1_older + TIME_W'(i_cfg.drain);
    o_s2_backoff_deadline <= now_r + backoff_delay(
        i_cfg.backoff_base, i_cfg.backoff_max, s1_dyn.nacks
    );
    o_s2_retry_deadline <= now_r + TIME_W'(1 << GRAN_W);
    o_s2_last_try <= 32'(s1_dyn.attempt) + 1 >= ((i_cfg.retry_limit == '0) ? 1 :
                                                 32'(i_cfg.retry_limit));
    s2_gen <= s1_gen;
    s2_rd_same <= s1_rec_valid && s1_rec.gen == s1_gen;
    s2_rd_newer <= msg_newer(s1_rec_valid, s1_rec.gen, s1_gen);
    s2_rd_base <= s1_base;
    s2_rd_fin_plus <= s1_base.finished + 24'd1;
    s2_rd_eq_final_plus <= s1_base.final_count == s1_base.finished + 24'd1;
    s2_rd_eq_count_fin <= s1_ev.count == s1_base.finished;
    o_s2_ecc_deadline <= now_r + TIME_W'(i_cfg.drain);
    o_s2_depart_later <= is_late(s1_ev.time_stamp - s1_dyn.last_depart);
    o_s2_now <= now_r;
    o_s2_depart_lost <= s1_depart_lost;
    o_s2_path_corrected <= s1_used && i_path_corrected;
    o_s2_path_lost <= s1_used && i_path_uncorrectable;
    o_s2_track_corrected <= 3'(s1_used && i_static_corrected) +
        3'(s1_static_lost && i_owner_corrected) + 3'(s1_dyn_used && i_dyn_corrected) +
        3'(s1_depart_used && i_depart_corrected);
    o_s2_track_uncorrected <= 2'(s1_static_lost && !s1_ecc_failed) +
        2'(s1_static_lost && !s1_ecc_failed && i_owner_uncorrectable) + 2'(s1_dyn_lost);
    s2_rd_rec_lost <= s1_rec_lost;
    s2_rd_rec_dead <= s1_rec_dead;
    s2_rd_rec_corrected <= {1'b0, s1_rec_read && i_msg_corrected} +
        {1'b0, s1_rec_lost && i_msg_tag_corrected};
    s2_rd_rec_uncorrected <= {1'b0, s1_rec_lost} + {1'b0, s1_rec_lost && i_msg_tag_uncorrectable};
    o_s2_poison_wait <= i_s1_poison_wait;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_s2_track_fail <= 1'b0;
    end else begin
      o_s2_track_fail <= s1_track_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_s2_valid <= 1'b0;
    end else begin
      o_s2_valid <= i_s1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_s2_idx     <= i_s1_idx;
    o_s2_entry   <= i_s1_entry;
    o_s2_has_msg <= i_s1_has_msg;
    o_s2_msg     <= i_s1_rec_idx;
  end

  // STAGE 2 FORWARD
  // The event one cycle ahead is now in the write stage, so its record comes straight from
  // the write-back registers. The increment and compares start from flops.
  logic        s2_fwd;
  kh_rel_msg_t s2_fwd_base;

  assign s2_fwd = i_wb_msg_we && i_wb_rec_idx == o_s2_msg;
  assign s2_fwd_base = msg_base(1'b1, i_wb_rec, s2_gen);

  // A record forwarded from the write stage replaces the read, which then reports nothing
  assign o_s2_rec_lost = s2_rd_rec_lost && !s2_fwd;
  assign o_s2_rec_dead = s2_rd_rec_dead && !s2_fwd;
  assign o_s2_rec_corrected = s2_fwd ? 2'd0 : s2_rd_rec_corrected;
  assign o_s2_rec_uncorrected = s2_fwd ? 2'd0 : s2_rd_rec_uncorrected;

  always_comb begin
    if (s2_fwd) begin
      o_s2_msg_same = i_wb_rec.gen == s2_gen;
      o_s2_msg_newer = msg_newer(1'b1, i_wb_rec.gen, s2_gen);
      o_s2_base = s2_fwd_base;
      o_s2_fin_plus = s2_fwd_base.finished + 24'd1;
      o_s2_eq_final_plus = s2_fwd_base.final_count == s2_fwd_base.finished + 24'd1;
      o_s2_eq_count_fin = o_s2_ev.count == s2_fwd_base.finished;
    end else begin
      o_s2_msg_same = s2_rd_same;
      o_s2_msg_newer = s2_rd_newer;
      o_s2_base = s2_rd_base;
      o_s2_fin_plus = s2_rd_fin_plus;
      o_s2_eq_final_plus = s2_rd_eq_final_plus;
      o_s2_eq_count_fin = s2_rd_eq_count_fin;
    end
  end

  // ASSERTIONS
  a_note_not_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s2_valid && o_s2_ev.kind == EV_NOTE |-> !s2_fwd);
  c_forward_stage2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_s2_valid && o_s2_has_msg && s2_fwd);
  c_forward_stage1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s1_valid && i_s1_has_msg && (s1_fwd_wb || s1_fwd_wb1));

endmodule
