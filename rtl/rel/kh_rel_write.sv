// Stage 3 of the tracking event pipeline: write-back registers, results and the ECC report.
module kh_rel_write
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

    // Stage 2 event and decision
    input logic i_s2_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input kh_rel_event_t i_s2_ev,  // kind and source node only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [IDX_W-1:0] i_s2_idx,
    input logic i_s2_entry,
    input logic [REC_W-1:0] i_s2_msg,
    input kh_rel_static_t i_s2_sta,
    input logic [TAG_ATTEMPT_W-1:0] i_s2_attempt,
    input logic [PATH_W-1:0] i_s2_path,
    input logic [TIME_W-1:0] i_s2_first_time,
    input logic [15:0] i_s2_msg_gen,
    input kh_rel_decision_t i_dec,

    // Stage 2 ECC verdicts
    input logic i_s2_depart_lost,
    input logic i_s2_path_corrected,
    input logic i_s2_path_lost,
    input logic [2:0] i_s2_track_corrected,
    input logic [1:0] i_s2_track_uncorrected,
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
    output logic                        o_s3_pop,        // a wheel pop, out of its list now
    output logic                        o_s3_park,       // the entry joins a parked list
    output logic                        o_s3_park_vc,
    output logic           [TIME_W-1:0] o_s3_deadline,
    output kh_rel_static_t              o_s3_sta,
    output logic                        o_s3_owe_stop,   // stop due with no queue room
    output logic                        o_s3_owe_done,   // done due with no queue room
    output logic                        o_s3_drop_stop,  // a done replaces an owed stop
    output logic                        o_s3_poison,     // record rebuilt as poisoned
    output logic                        o_s3_dead,       // record written dead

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

  // ECC REPORT
  // Record and path verdicts count only when the event uses the word.
  logic [2:0] rpt_corrected;
  logic [2:0] rpt_uncorrected;
  logic       path_used;
  logic       path_lost;

  assign path_used = i_dec.resend || (i_dec.rpt_valid && i_dec.rpt.timeout);
  assign path_lost = path_used && i_s2_path_lost;
  assign rpt_corrected = i_s2_track_corrected + (i_dec.rec_used ? 3'(i_s2_rec_corrected) : 3'd0) +
      3'(path_used && i_s2_path_corrected);
  assign rpt_uncorrected = 3'(i_s2_track_uncorrected) +
      (i_dec.rec_used ? 3'(i_s2_rec_uncorrected) : 3'd0) + 3'(i_s2_depart_lost) + 3'(path_lost);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_s3_ecc_corrected   <= '0;
      o_s3_ecc_uncorrected <= '0;
      o_s3_ecc_valid       <= 1'b0;
      o_s3_poison          <= 1'b0;
      o_s3_dead            <= 1'b0;
    end else begin
      o_s3_ecc_corrected   <= i_s2_valid ? rpt_corrected : 3'd0;
      o_s3_ecc_uncorrected <= i_s2_valid ? rpt_uncorrected : 3'd0;
      o_s3_ecc_valid       <= i_s2_valid && rpt_uncorrected != '0;
      o_s3_poison          <= i_s2_valid && i_dec.poison;
      o_s3_dead            <= i_s2_valid && i_dec.dead;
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
      o_s3_park           <= 1'b0;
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
      o_s3_dyn_we         <= i_s2_valid && i_s2_entry && i_dec.dyn_we && !i_dec.free;
      o_s3_msg_we         <= i_s2_valid && i_dec.msg_we;
      o_s3_free           <= i_s2_valid && i_s2_entry && i_dec.free;
      o_s3_hold           <= i_s2_valid && i_s2_entry && i_dec.hold && !i_dec.free;
      o_s3_pop            <= i_s2_valid && i_s2_ev.kind == EV_POP && !i_s2_ev.parked;
      o_s3_park           <= i_s2_valid && i_s2_entry && i_dec.park;
      o_s3_owe_stop       <= i_s2_valid && i_dec.owe_stop;
      o_s3_owe_done       <= i_s2_valid && i_dec.owe_done;
      o_s3_drop_stop      <= i_s2_valid && i_dec.drop_stop;
      o_resend_valid      <= i_s2_valid && i_dec.resend;
      o_chan_done_valid   <= i_s2_valid && i_dec.chan_valid;
      o_path_rpt_valid    <= i_s2_valid && i_dec.rpt_valid && !path_lost;
      o_msg_stop_valid    <= i_s2_valid && i_dec.stop;
      o_msg_done_valid    <= i_s2_valid && i_dec.done;
      o_chunk_abort_valid <= i_s2_valid && i_s2_entry && i_dec.chunk_abort;
      o_log_valid         <= i_s2_valid && i_dec.log_valid;
      o_ctr_ack           <= i_s2_valid && i_dec.ack;
      o_ctr_nack          <= i_s2_valid && i_dec.nack;
      o_ctr_stale         <= i_s2_valid && i_dec.stale;
      o_ctr_retransmit    <= i_s2_valid && i_dec.retransmit;
      o_ctr_timeout       <= i_s2_valid && i_dec.timeout;
      o_ctr_exhausted     <= i_s2_valid && i_dec.exhausted;
    end
  end

  always_ff @(posedge i_clk) begin
    o_s3_idx <= i_s2_idx;
    o_s3_dyn <= i_dec.dyn;
    o_s3_rec_idx <= i_s2_msg;
    o_s3_rec <= i_dec.rec;
    o_s3_deadline <= i_dec.deadline;
    o_s3_sta <= i_s2_sta;
    o_chan_done <= i_dec.chan;
    o_path_rpt <= i_dec.rpt;
    resend_attempt_r <= i_dec.dyn.attempt;
    resend_avoid_r <= i_s2_path;
    resend_first_r <= i_s2_first_time;
    msg_gen_r <= i_s2_msg_gen;
    done_status_r <= i_dec.rec.first_err;
    status_r <= i_dec.status;
    log_attempt_r <= i_s2_attempt;
    log_node_r <= (i_s2_ev.kind == EV_ANS) ? i_s2_ev.node : '0;
  end

  assign o_s3_park_vc = owner_vc(o_s3_sta.owner.kind);

  // RESULT RECORDS
  // Built from the write-back registers, so that no register holds a constant field.
  assign o_resend = '{
          owner: o_s3_sta.owner,
          tag: '{attempt: resend_attempt_r, gen: o_s3_sta.gen, index: TAG_INDEX_W'(o_s3_idx)},
          avoid_path: resend_avoid_r,
          first_time: resend_first_r
      };
  assign o_msg_stop = '{slot: 8'(o_s3_rec_idx), gen: msg_gen_r, dead: o_s3_dead};
  assign o_msg_done = '{slot: 8'(o_s3_rec_idx), gen: msg_gen_r, status: done_status_r};
  assign o_chunk_abort = '{
          index: o_s3_sta.owner.number[RTAG_INDEX_W-1:0],
          gen: o_s3_sta.owner.number[RTAG_INDEX_W+:OWN_CHUNK_GEN_W],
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
  a_free_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s3_free |-> !o_s3_hold && !o_s3_dyn_we);
  a_park_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s3_park |-> !o_s3_hold && !o_s3_free && !o_resend_valid);
  a_resend_of_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_resend_valid |-> !o_s3_free);

endmodule
