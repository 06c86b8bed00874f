// Tracking and message record RAMs with stages 1 to 3 of the event pipeline.
module kh_rel_stages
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
    input kh_cfg_t              i_cfg,
    input logic    [TIME_W-1:0] i_time,
    input logic    [NUM_VI-1:0] i_epoch,

    // Allocation write and first departures
    input logic                        i_wr_valid,
    input logic                        i_wr_alloc,
    input logic           [ IDX_W-1:0] i_wr_idx,
    input kh_rel_static_t              i_wr_static,
    input logic           [PATH_W-1:0] i_wr_path,
    input logic                        i_dep_blind,
    /* verilator lint_off UNUSEDSIGNAL */
    input kh_depart_t                  i_depart,     // index and time only
    /* verilator lint_on UNUSEDSIGNAL */

    // Issue reads and stage 1 key
    input logic                      i_rd_entry,
    input logic          [IDX_W-1:0] i_rd_idx,
    input logic                      i_rd_msg,
    input logic          [REC_W-1:0] i_rd_rec,
    input logic                      i_s1_valid,
    input kh_rel_event_t             i_s1_ev,
    input logic          [IDX_W-1:0] i_s1_idx,
    input logic                      i_s1_entry,
    input logic                      i_s1_has_msg,
    input logic          [REC_W-1:0] i_s1_rec_idx,
    input logic                      i_s1_live,
    input logic                      i_s1_fresh,
    input logic                      i_s1_departed,
    input logic                      i_s1_rec_valid,
    input logic                      i_s1_poison_wait,
    input logic                      i_s2_resend_out,
    input kh_rel_park_t              i_s2_park,

    // Stage 2 and write-back, for the entry flops and counts
    output logic                        o_s2_valid,
    output logic                        o_s2_entry,
    output logic                        o_s2_ownerless,
    output kh_rel_static_t              o_s2_sta,
    output logic                        o_s3_valid,
    output logic                        o_s3_dyn_we,
    output logic           [ IDX_W-1:0] o_s3_idx,
    output logic                        o_s3_msg_we,
    output logic           [ REC_W-1:0] o_s3_rec_idx,
    output logic                        o_s3_free,
    output logic                        o_s3_hold,
    output logic                        o_s3_pop,
    output logic                        o_s3_park,
    output logic                        o_s3_park_vc,
    output logic           [TIME_W-1:0] o_s3_deadline,
    output kh_rel_static_t              o_s3_sta,
    output logic                        o_s3_owe_stop,
    output logic                        o_s3_owe_done,
    output logic                        o_s3_drop_stop,
    output logic                        o_s3_poison,
    output logic                        o_s3_dead,
    output logic           [       2:0] o_pipe_corrected,
    output logic           [       2:0] o_pipe_uncorrected,
    output logic                        o_pipe_ecc_valid,
    output logic           [       7:0] o_pipe_ecc_ram,
    output logic           [      15:0] o_pipe_ecc_index,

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

  // TRACKING AND MESSAGE RAMS
  kh_rel_owner_t                alloc_owner;
  kh_rel_static_t               static_rd;
  logic                         static_corrected;
  logic                         static_uncorrectable;
  kh_rel_owner_t                owner_rd;
  logic                         owner_corrected;
  logic                         owner_uncorrectable;
  kh_rel_dyn_t                  dyn_rd;
  logic                         dyn_corrected;
  logic                         dyn_uncorrectable;
  logic            [TIME_W-1:0] depart_rd;
  logic                         depart_corrected;
  logic                         depart_uncorrectable;
  logic            [PATH_W-1:0] path_rd;
  logic                         path_corrected;
  logic                         path_uncorrectable;
  kh_rel_msg_t                  msg_rd;
  logic                         msg_corrected;
  logic                         msg_uncorrectable;
  kh_rel_msg_tag_t              msg_tag_rd;
  logic                         msg_tag_corrected;
  logic                         msg_tag_uncorrectable;

  kh_rel_dyn_t                  s3_dyn;
  kh_rel_msg_t                  s3_rec;

  assign alloc_owner = '{
          gen: i_wr_static.gen,
          kind: i_wr_static.owner.kind,
          slot: i_wr_static.owner.slot,
          number: i_wr_static.owner.number,
          msg_gen: i_wr_static.msg_gen,
          mbx: i_wr_static.mbx,
          vi: i_wr_static.vi,
          epoch: i_wr_static.epoch
      };

  kh_rel_store #(
      .NUM_TRACK(NUM_TRACK),
      .NUM_REC  (NUM_REC)
  ) u_store (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_alloc                (i_wr_alloc),
      .i_alloc_idx            (i_wr_idx),
      .i_alloc_static         (i_wr_static),
      .i_alloc_owner          (alloc_owner),
      .i_dyn_we               (o_s3_dyn_we),
      .i_dyn_idx              (o_s3_idx),
      .i_dyn                  (s3_dyn),
      .i_depart_we            (i_dep_blind),
      .i_depart_idx           (i_depart.tag.index[IDX_W-1:0]),
      .i_depart_time          (i_depart.time_stamp),
      .i_path_we              (i_wr_valid),
      .i_path_idx             (i_wr_idx),
      .i_path                 (i_wr_path),
      .i_msg_we               (o_s3_msg_we),
      .i_msg_idx              (o_s3_rec_idx),
      .i_msg                  (s3_rec),
      .i_rd_entry             (i_rd_entry),
      .i_rd_idx               (i_rd_idx),
      .i_rd_msg               (i_rd_msg),
      .i_rd_rec               (i_rd_rec),
      .o_static               (static_rd),
      .o_static_corrected     (static_corrected),
      .o_static_uncorrectable (static_uncorrectable),
      .o_owner                (owner_rd),
      .o_owner_corrected      (owner_corrected),
      .o_owner_uncorrectable  (owner_uncorrectable),
      .o_dyn                  (dyn_rd),
      .o_dyn_corrected        (dyn_corrected),
      .o_dyn_uncorrectable    (dyn_uncorrectable),
      .o_depart               (depart_rd),
      .o_depart_corrected     (depart_corrected),
      .o_depart_uncorrectable (depart_uncorrectable),
      .o_path                 (path_rd),
      .o_path_corrected       (path_corrected),
      .o_path_uncorrectable   (path_uncorrectable),
      .o_msg                  (msg_rd),
      .o_msg_corrected        (msg_corrected),
      .o_msg_uncorrectable    (msg_uncorrectable),
      .o_msg_tag              (msg_tag_rd),
      .o_msg_tag_corrected    (msg_tag_corrected),
      .o_msg_tag_uncorrectable(msg_tag_uncorrectable)
  );

  // STAGE 2 OPERANDS
  kh_rel_decision_t              s2_dec;

  /* verilator lint_off UNUSEDSIGNAL */
  kh_rel_event_t                 s2_ev;  // message fields are consumed in stage 1
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [ IDX_W-1:0] s2_idx;
  logic                          s2_has_msg;
  logic             [ REC_W-1:0] s2_msg;
  logic                          s2_match;
  logic                          s2_fenced;
  logic                          s2_sent;
  kh_rel_dyn_t                   s2_dyn;
  logic             [PATH_W-1:0] s2_path;
  logic             [TIME_W-1:0] s2_first_time;
  logic                          s2_wait_expired;
  logic                          s2_deadline_expired;
  logic                          s2_drain_done;
  logic             [TIME_W-1:0] s2_wait_deadline;
  logic             [TIME_W-1:0] s2_drain_deadline;
  logic                          s2_ans_newest;
  logic             [TIME_W-1:0] s2_older;
  logic                          s2_older_valid;
  logic                          s2_older_done;
  logic             [TIME_W-1:0] s2_older_deadline;
  logic             [TIME_W-1:0] s2_backoff_deadline;
  logic             [TIME_W-1:0] s2_retry_deadline;
  logic                          s2_last_try;
  logic                          s2_msg_same;
  logic                          s2_msg_newer;
  kh_rel_msg_t                   s2_base;
  logic             [      23:0] s2_fin_plus;
  logic                          s2_eq_final_plus;
  logic                          s2_eq_count_fin;
  logic                          s2_track_fail;
  logic                          s2_depart_lost;
  logic             [TIME_W-1:0] s2_now;
  logic                          s2_depart_later;
  logic                          s2_path_corrected;
  logic                          s2_path_lost;
  logic             [TIME_W-1:0] s2_ecc_deadline;
  logic             [       2:0] s2_track_corrected;
  logic             [       1:0] s2_track_uncorrected;
  logic                          s2_rec_lost;
  logic                          s2_rec_dead;
  logic                          s2_poison_wait;
  logic             [       1:0] s2_rec_corrected;
  logic             [       1:0] s2_rec_uncorrected;

  kh_rel_read #(
      .NUM_VI   (NUM_VI),
      .NUM_TRACK(NUM_TRACK),
      .NUM_REC  (NUM_REC)
  ) u_read (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cfg                  (i_cfg),
      .i_time                 (i_time),
      .i_epoch                (i_epoch),
      .i_s1_valid             (i_s1_valid),
      .i_s1_ev                (i_s1_ev),
      .i_s1_idx               (i_s1_idx),
      .i_s1_entry             (i_s1_entry),
      .i_s1_has_msg           (i_s1_has_msg),
      .i_s1_rec_idx           (i_s1_rec_idx),
      .i_s1_live              (i_s1_live),
      .i_s1_fresh             (i_s1_fresh),
      .i_s1_departed          (i_s1_departed),
      .i_s1_rec_valid         (i_s1_rec_valid),
      .i_s1_poison_wait       (i_s1_poison_wait),
      .i_static_rd            (static_rd),
      .i_static_corrected     (static_corrected),
      .i_static_uncorrectable (static_uncorrectable),
      .i_owner_rd             (owner_rd),
      .i_owner_corrected      (owner_corrected),
      .i_owner_uncorrectable  (owner_uncorrectable),
      .i_dyn_rd               (dyn_rd),
      .i_dyn_corrected        (dyn_corrected),
      .i_dyn_uncorrectable    (dyn_uncorrectable),
      .i_depart_rd            (depart_rd),
      .i_depart_corrected     (depart_corrected),
      .i_depart_uncorrectable (depart_uncorrectable),
      .i_path_rd              (path_rd),
      .i_path_corrected       (path_corrected),
      .i_path_uncorrectable   (path_uncorrectable),
      .i_msg_rd               (msg_rd),
      .i_msg_corrected        (msg_corrected),
      .i_msg_uncorrectable    (msg_uncorrectable),
      .i_msg_tag_rd           (msg_tag_rd),
      .i_msg_tag_corrected    (msg_tag_corrected),
      .i_msg_tag_uncorrectable(msg_tag_uncorrectable),
      .i_wb_msg_we            (o_s3_msg_we),
      .i_wb_rec_idx           (o_s3_rec_idx),
      .i_wb_rec               (s3_rec),
      .o_s2_valid             (o_s2_valid),
      .o_s2_ev                (s2_ev),
      .o_s2_idx               (s2_idx),
      .o_s2_entry             (o_s2_entry),
      .o_s2_has_msg           (s2_has_msg),
      .o_s2_msg               (s2_msg),
      .o_s2_match             (s2_match),
      .o_s2_fenced            (s2_fenced),
      .o_s2_ownerless         (o_s2_ownerless),
      .o_s2_sent              (s2_sent),
      .o_s2_sta               (o_s2_sta),
      .o_s2_dyn               (s2_dyn),
      .o_s2_path              (s2_path),
      .o_s2_first_time        (s2_first_time),
      .o_s2_wait_expired      (s2_wait_expired),
      .o_s2_deadline_expired  (s2_deadline_expired),
      .o_s2_drain_done        (s2_drain_done),
      .o_s2_wait_deadline     (s2_wait_deadline),
      .o_s2_drain_deadline    (s2_drain_deadline),
      .o_s2_ans_newest        (s2_ans_newest),
      .o_s2_older             (s2_older),
      .o_s2_older_valid       (s2_older_valid),
      .o_s2_older_done        (s2_older_done),
      .o_s2_older_deadline    (s2_older_deadline),
      .o_s2_backoff_deadline  (s2_backoff_deadline),
      .o_s2_retry_deadline    (s2_retry_deadline),
      .o_s2_last_try          (s2_last_try),
      .o_s2_msg_same          (s2_msg_same),
      .o_s2_msg_newer         (s2_msg_newer),
      .o_s2_base              (s2_base),
      .o_s2_fin_plus          (s2_fin_plus),
      .o_s2_eq_final_plus     (s2_eq_final_plus),
      .o_s2_eq_count_fin      (s2_eq_count_fin),
      .o_s2_track_fail        (s2_track_fail),
      .o_s2_depart_lost       (s2_depart_lost),
      .o_s2_now               (s2_now),
      .o_s2_depart_later      (s2_depart_later),
      .o_s2_path_corrected    (s2_path_corrected),
      .o_s2_path_lost         (s2_path_lost),
      .o_s2_ecc_deadline      (s2_ecc_deadline),
      .o_s2_track_corrected   (s2_track_corrected),
      .o_s2_track_uncorrected (s2_track_uncorrected),
      .o_s2_rec_lost          (s2_rec_lost),
      .o_s2_rec_dead          (s2_rec_dead),
      .o_s2_poison_wait       (s2_poison_wait),
      .o_s2_rec_corrected     (s2_rec_corrected),
      .o_s2_rec_uncorrected   (s2_rec_uncorrected)
  );

  kh_rel_decide u_decide (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_s2_valid           (o_s2_valid),
      .i_s2_ev              (s2_ev),
      .i_s2_resend_out      (i_s2_resend_out),
      .i_s2_park            (i_s2_park),
      .i_s2_entry           (o_s2_entry),
      .i_s2_has_msg         (s2_has_msg),
      .i_s2_match           (s2_match),
      .i_s2_fenced          (s2_fenced),
      .i_s2_sent            (s2_sent),
      .i_s2_sta             (o_s2_sta),
      .i_s2_dyn             (s2_dyn),
      .i_s2_path            (s2_path),
      .i_s2_wait_expired    (s2_wait_expired),
      .i_s2_deadline_expired(s2_deadline_expired),
      .i_s2_drain_done      (s2_drain_done),
      .i_s2_wait_deadline   (s2_wait_deadline),
      .i_s2_drain_deadline  (s2_drain_deadline),
      .i_s2_ans_newest      (s2_ans_newest),
      .i_s2_older           (s2_older),
      .i_s2_older_valid     (s2_older_valid),
      .i_s2_older_done      (s2_older_done),
      .i_s2_older_deadline  (s2_older_deadline),
      .i_s2_backoff_deadline(s2_backoff_deadline),
      .i_s2_retry_deadline  (s2_retry_deadline),
      .i_s2_last_try        (s2_last_try),
      .i_s2_msg_same        (s2_msg_same),
      .i_s2_msg_newer       (s2_msg_newer),
      .i_s2_base            (s2_base),
      .i_s2_fin_plus        (s2_fin_plus),
      .i_s2_eq_final_plus   (s2_eq_final_plus),
      .i_s2_eq_count_fin    (s2_eq_count_fin),
      .i_s2_track_fail      (s2_track_fail),
      .i_s2_depart_lost     (s2_depart_lost),
      .i_s2_now             (s2_now),
      .i_s2_depart_later    (s2_depart_later),
      .i_s2_ecc_deadline    (s2_ecc_deadline),
      .i_s2_rec_lost        (s2_rec_lost),
      .i_s2_rec_dead        (s2_rec_dead),
      .i_s2_poison_wait     (s2_poison_wait),
      .o_dec                (s2_dec)
  );

  kh_rel_write #(
      .NUM_TRACK(NUM_TRACK),
      .NUM_REC  (NUM_REC)
  ) u_write (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_s2_valid            (o_s2_valid),
      .i_s2_ev               (s2_ev),
      .i_s2_idx              (s2_idx),
      .i_s2_entry            (o_s2_entry),
      .i_s2_msg              (s2_msg),
      .i_s2_sta              (o_s2_sta),
      .i_s2_attempt          (s2_dyn.attempt),
      .i_s2_path             (s2_path),
      .i_s2_first_time       (s2_first_time),
      .i_s2_msg_gen          (s2_base.gen),
      .i_dec                 (s2_dec),
      .i_s2_depart_lost      (s2_depart_lost),
      .i_s2_path_corrected   (s2_path_corrected),
      .i_s2_path_lost        (s2_path_lost),
      .i_s2_track_corrected  (s2_track_corrected),
      .i_s2_track_uncorrected(s2_track_uncorrected),
      .i_s2_rec_corrected    (s2_rec_corrected),
      .i_s2_rec_uncorrected  (s2_rec_uncorrected),
      .o_s3_valid            (o_s3_valid),
      .o_s3_dyn_we           (o_s3_dyn_we),
      .o_s3_idx              (o_s3_idx),
      .o_s3_dyn              (s3_dyn),
      .o_s3_msg_we           (o_s3_msg_we),
      .o_s3_rec_idx          (o_s3_rec_idx),
      .o_s3_rec              (s3_rec),
      .o_s3_free             (o_s3_free),
      .o_s3_hold             (o_s3_hold),
      .o_s3_pop              (o_s3_pop),
      .o_s3_park             (o_s3_park),
      .o_s3_park_vc          (o_s3_park_vc),
      .o_s3_deadline         (o_s3_deadline),
      .o_s3_sta              (o_s3_sta),
      .o_s3_owe_stop         (o_s3_owe_stop),
      .o_s3_owe_done         (o_s3_owe_done),
      .o_s3_drop_stop        (o_s3_drop_stop),
      .o_s3_poison           (o_s3_poison),
      .o_s3_dead             (o_s3_dead),
      .o_s3_ecc_corrected    (o_pipe_corrected),
      .o_s3_ecc_uncorrected  (o_pipe_uncorrected),
      .o_s3_ecc_valid        (o_pipe_ecc_valid),
      .o_s3_ecc_ram          (o_pipe_ecc_ram),
      .o_s3_ecc_index        (o_pipe_ecc_index),
      .o_resend_valid        (o_resend_valid),
      .o_resend              (o_resend),
      .o_chan_done_valid     (o_chan_done_valid),
      .o_chan_done           (o_chan_done),
      .o_path_rpt_valid      (o_path_rpt_valid),
      .o_path_rpt            (o_path_rpt),
      .o_msg_stop_valid      (o_msg_stop_valid),
      .o_msg_stop            (o_msg_stop),
      .o_msg_done_valid      (o_msg_done_valid),
      .o_msg_done            (o_msg_done),
      .o_chunk_abort_valid   (o_chunk_abort_valid),
      .o_chunk_abort         (o_chunk_abort),
      .o_log_valid           (o_log_valid),
      .o_log                 (o_log),
      .o_ctr_ack             (o_ctr_ack),
      .o_ctr_nack            (o_ctr_nack),
      .o_ctr_stale           (o_ctr_stale),
      .o_ctr_retransmit      (o_ctr_retransmit),
      .o_ctr_timeout         (o_ctr_timeout),
      .o_ctr_exhausted       (o_ctr_exhausted)
  );

  // ASSERTIONS
  a_resend_unlinked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s3_dyn_we && s3_dyn.state == ES_RESEND |-> !o_s3_hold);
  a_finished_not_past_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s3_msg_we && s3_rec.final_valid |-> s3_rec.finished <= s3_rec.final_count);

endmodule
