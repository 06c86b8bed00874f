// Tracking table, message records and the in-order read-modify-write event pipeline.
module kh_rel_pipe
  import kh_pkg::*;
  import kh_rel_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int NUM_TRACK = LARGE_NUM_TRACK,
    parameter int NUM_MSG = LARGE_NUM_MSG,
    parameter int NUM_SERVED = LARGE_NUM_SERVED,
    localparam int IDX_W = $clog2(NUM_TRACK)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_cfg_t                   i_cfg,       // timeout only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [TIME_W-1:0] i_time,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_teardown_t              i_teardown,  // the cause does not matter here
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_td_busy,

    // Events
    input  logic          i_launch_valid,
    input  kh_launch_t    i_launch,
    input  logic          i_depart_valid,
    input  kh_depart_t    i_depart,
    input  logic          i_ans_valid,         // incarnation already checked
    input  kh_answer_rx_t i_ans,
    output logic          o_ans_dropped,       // answer queue full
    output logic          o_vc1_hold,          // answer queue room is running out
    input  logic          i_pkt_cancel_valid,
    output logic          o_pkt_cancel_ready,
    input  kh_cancel_t    i_pkt_cancel,
    input  logic          i_tx_cancel_valid,
    output logic          o_tx_cancel_ready,
    input  kh_cancel_t    i_tx_cancel,
    input  logic          i_final_valid,
    output logic          o_final_ready,
    input  kh_final_t     i_final,
    input  logic          i_chunk_done_valid,
    output logic          o_chunk_done_ready,
    input  kh_msg_done_t  i_chunk_done,
    input  logic          i_msg_room,          // stop and done queues can take four more
    input  logic          i_resend_room,       // both resend queues can take four more
    input  logic          i_abort_room,        // the chunk abort queue can take four more

    // Timer wheel
    output logic                 o_alloc_link_valid,
    output logic [    IDX_W-1:0] o_alloc_link_index,
    output logic [   TIME_W-1:0] o_alloc_link_deadline,
    output logic                 o_pipe_link_valid,
    output logic [    IDX_W-1:0] o_pipe_link_index,
    output logic [   TIME_W-1:0] o_pipe_link_deadline,
    input  logic                 i_pop_valid,
    input  logic [    IDX_W-1:0] i_pop_index,
    input  logic                 i_pop_rescue,           // rescues are boosted at once
    input  logic                 i_pop_live,             // live bit of the offered entry
    output logic                 o_pop_take,
    output logic [NUM_TRACK-1:0] o_linked,               // entry is in a timer list or about to be
    output logic [NUM_TRACK-1:0] o_live,

    // Results
    output logic            o_free_valid,
    output kh_tag_offer_t   o_free,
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
    output logic            o_ctr_exhausted,

    // ECC
    output logic [ 2:0] o_ecc_corrected,
    output logic [ 2:0] o_ecc_uncorrected,
    output logic        o_ecc_valid,
    output logic [ 7:0] o_ecc_ram,
    output logic [15:0] o_ecc_index,
    output logic        o_ecc_disable
);

  // Message records: kh_tx messages first, then served jobs at NUM_MSG + job
  localparam int NUM_REC = NUM_MSG + NUM_SERVED;
  localparam int REC_W = $clog2(NUM_REC);
  localparam int VIX_W = $clog2(NUM_VI);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IDX_W-1:0] tag_idx(input kh_tag_t tag);
    return tag.index[IDX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ENTRY FLOPS
  logic [NUM_TRACK-1:0] live_r;
  logic [NUM_TRACK-1:0] linked_r;
  logic [NUM_TRACK-1:0] fresh_r;  // dynamic word not yet written since allocation
  logic [NUM_TRACK-1:0] departed_r;  // first copy has left
  logic [NUM_TRACK-1:0] has_msg_r;
  logic [REC_W-1:0] msg_rec_r[NUM_TRACK];
  logic [NUM_REC-1:0] rec_valid_r;
  logic [NUM_REC-1:0] poison_wait;  // poisoned record, walk not yet clean
  logic [NUM_TRACK-1:0] live_nxt;
  logic [NUM_VI-1:0] epoch_r;

  // ISSUE
  logic wr_valid_r;  // allocation or path write pending from the last launch
  logic [IDX_W-1:0] wr_idx;
  logic count_hold;
  logic dep_blind;
  logic pop_drop;
  logic note_valid;
  logic [REC_W-1:0] note_rec;
  logic note_take;
  logic rd_entry;
  logic rd_msg;
  logic [IDX_W-1:0] rd_idx;
  logic [REC_W-1:0] rd_rec;
  logic rd_idx_ok;
  kh_rel_event_t issue_ev;
  logic s1_valid;
  logic s1_entry;
  logic s1_has_msg;
  logic [IDX_W-1:0] s1_idx;
  logic [REC_W-1:0] s1_rec_idx;
  logic s2_resend_out;

  kh_rel_issue #(
      .NUM_TRACK(NUM_TRACK),
      .NUM_REC  (NUM_REC)
  ) u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (!count_hold),
      .i_ans_valid       (i_ans_valid),
      .i_ans             (i_ans),
      .o_ans_dropped     (o_ans_dropped),
      .o_vc1_hold        (o_vc1_hold),
      .i_depart_valid    (i_depart_valid),
      .i_depart          (i_depart),
      .o_dep_blind       (dep_blind),
      .i_pkt_cancel_valid(i_pkt_cancel_valid),
      .o_pkt_cancel_ready(o_pkt_cancel_ready),
      .i_pkt_cancel      (i_pkt_cancel),
      .i_tx_cancel_valid (i_tx_cancel_valid),
      .o_tx_cancel_ready (o_tx_cancel_ready),
      .i_tx_cancel       (i_tx_cancel),
      .i_final_valid     (i_final_valid),
      .o_final_ready     (o_final_ready),
      .i_final           (i_final),
      .i_chunk_done_valid(i_chunk_done_valid),
      .o_chunk_done_ready(o_chunk_done_ready),
      .i_chunk_done      (i_chunk_done),
      .i_note_valid      (note_valid),
      .i_note_rec        (note_rec),
      .o_note_take       (note_take),
      .i_pop_valid       (i_pop_valid),
      .i_pop_index       (i_pop_index),
      .i_pop_rescue      (i_pop_rescue),
      .i_pop_live        (i_pop_live),
      .i_wr_valid        (wr_valid_r),
      .i_wr_idx          (wr_idx),
      .o_pop_take        (o_pop_take),
      .o_pop_drop        (pop_drop),
      .i_has_msg         (has_msg_r),
      .i_msg_rec         (msg_rec_r),
      .i_msg_room        (i_msg_room),
      .i_resend_room     (i_resend_room),
      .i_abort_room      (i_abort_room),
      .i_resend_valid    (o_resend_valid),
      .i_resend_idx      (tag_idx(o_resend.tag)),
      .o_rd_entry        (rd_entry),
      .o_rd_msg          (rd_msg),
      .o_idx             (rd_idx),
      .o_rec             (rd_rec),
      .o_idx_ok          (rd_idx_ok),
      .o_ev              (issue_ev),
      .o_s1_valid        (s1_valid),
      .o_s1_entry        (s1_entry),
      .o_s1_has_msg      (s1_has_msg),
      .o_s1_idx          (s1_idx),
      .o_s1_rec          (s1_rec_idx),
      .o_s2_resend_out   (s2_resend_out)
  );

  // ALLOCATION
  logic                       td_valid;
  logic           [VIX_W-1:0] td_vi;
  logic                       alloc;
  logic           [IDX_W-1:0] alloc_idx;
  logic           [VIX_W-1:0] alloc_vi;
  logic                       alloc_vi_ok;
  kh_rel_static_t             alloc_word;
  logic                       alloc_link;
  logic           [IDX_W-1:0] launch_idx;
  logic                       alloc_has_msg;
  logic           [REC_W-1:0] alloc_rec;

  assign alloc = i_launch_valid && i_launch.first;
  assign alloc_has_msg = i_launch.owner.kind != OWN_PKT && 32'(i_launch.owner.slot) < NUM_REC;
  assign alloc_rec = i_launch.owner.slot[REC_W-1:0];
  assign launch_idx = tag_idx(i_launch.tag);
  assign alloc_idx = launch_idx;
  assign alloc_vi = i_launch.vi[VIX_W-1:0];
  assign alloc_vi_ok = 32'(i_launch.vi) < NUM_VI;

  // ALLOCATION WRITE
  // The launch comes straight from kh_fmt's descriptor handshake, so the static, owner copy
  // and path words are written from a register one cycle later. The head flit takes at least
  // three cycles through kh_fmt and kh_net, so the words are still written before it leaves.
  // An event of the entry waits at issue in that cycle, since the RAM would return the old word.
  /* verilator lint_off UNUSEDSIGNAL */
  kh_launch_t             wr_launch_r;  // the time stamp is not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   wr_alloc;
  logic       [VIX_W-1:0] wr_vi;
  logic                   wr_epoch;
  logic                   td_prev_r;
  logic       [VIX_W-1:0] td_prev_vi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      td_prev_r  <= 1'b0;
    end else begin
      wr_valid_r <= i_launch_valid;
      td_prev_r  <= td_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_launch_r  <= i_launch;
    td_prev_vi_r <= td_vi;
  end

  // A teardown in the launch cycle has flipped the epoch since, and the entry still belongs to
  // the epoch it was launched under.
  assign wr_alloc = wr_valid_r && wr_launch_r.first;
  assign wr_idx = tag_idx(wr_launch_r.tag);
  assign wr_vi = wr_launch_r.vi[VIX_W-1:0];
  assign wr_epoch = 32'(wr_launch_r.vi) < NUM_VI &&
      (epoch_r[wr_vi] ^ (td_prev_r && td_prev_vi_r == wr_vi));
  assign alloc_word = '{
          gen: wr_launch_r.tag.gen,
          owner: wr_launch_r.owner,
          msg_gen: wr_launch_r.msg_gen,
          mbx: wr_launch_r.mbx,
          vi: wr_launch_r.vi,
          epoch: wr_epoch
      };

  // An entry dropped from its list in this very cycle needs a fresh link.
  assign alloc_link = alloc && (!linked_r[alloc_idx] || (pop_drop && i_pop_index == alloc_idx));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_alloc_link_valid <= 1'b0;
    end else begin
      o_alloc_link_valid <= alloc_link;
    end
  end

  always_ff @(posedge i_clk) begin
    o_alloc_link_index    <= alloc_idx;
    o_alloc_link_deadline <= i_launch.time_stamp + TIME_W'(i_cfg.timeout);
  end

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

  logic                         s3_dyn_we;
  logic            [ IDX_W-1:0] s3_idx;
  kh_rel_dyn_t                  s3_dyn;
  logic                         s3_msg_we;
  logic            [ REC_W-1:0] s3_rec_idx;
  kh_rel_msg_t                  s3_rec;

  assign alloc_owner = '{
          gen: alloc_word.gen,
          kind: alloc_word.owner.kind,
          slot: alloc_word.owner.slot,
          number: alloc_word.owner.number[RTAG_INDEX_W-1:0],
          msg_gen: alloc_word.msg_gen,
          mbx: alloc_word.mbx,
          vi: alloc_word.vi,
          epoch: alloc_word.epoch
      };

  kh_rel_store #(
      .NUM_TRACK(NUM_TRACK),
      .NUM_REC  (NUM_REC)
  ) u_store (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_alloc                (wr_alloc),
      .i_alloc_idx            (wr_idx),
      .i_alloc_static         (alloc_word),
      .i_alloc_owner          (alloc_owner),
      .i_dyn_we               (s3_dyn_we),
      .i_dyn_idx              (s3_idx),
      .i_dyn                  (s3_dyn),
      .i_depart_we            (dep_blind),
      .i_depart_idx           (tag_idx(i_depart.tag)),
      .i_depart_time          (i_depart.time_stamp),
      .i_path_we              (wr_valid_r),
      .i_path_idx             (wr_idx),
      .i_path                 (wr_launch_r.path),
      .i_msg_we               (s3_msg_we),
      .i_msg_idx              (s3_rec_idx),
      .i_msg                  (s3_rec),
      .i_rd_entry             (rd_entry),
      .i_rd_idx               (rd_idx),
      .i_rd_msg               (rd_msg),
      .i_rd_rec               (rd_rec),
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

  // STAGE 1: READ
  kh_rel_event_t s1_ev;
  logic          s1_live;
  logic          s1_fresh;
  logic          s1_departed;
  logic          s1_rec_valid;
  logic          s1_poison_wait;

  always_ff @(posedge i_clk) begin
    s1_poison_wait <= poison_wait[rd_rec];
    s1_ev          <= issue_ev;
    s1_live        <= rd_idx_ok && live_r[rd_idx];
    s1_fresh       <= fresh_r[rd_idx];
    s1_departed    <= departed_r[rd_idx];
    s1_rec_valid   <= rec_valid_r[rd_rec];
  end

  // STAGE 2 OPERANDS
  logic                        s3_valid;
  logic                        s3_free;
  logic                        s3_hold;
  logic                        s3_pop;
  logic           [TIME_W-1:0] s3_deadline;
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rel_static_t              s3_sta;  // generation and VI only
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        s3_owe_stop;
  logic                        s3_owe_done;
  logic                        s3_drop_stop;
  logic                        s3_link;
  logic                        s3_poison;
  logic           [       2:0] pipe_corrected;
  logic           [       2:0] pipe_uncorrected;
  logic                        pipe_ecc_valid;
  logic           [       7:0] pipe_ecc_ram;
  logic           [      15:0] pipe_ecc_index;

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
  logic                        s2_sent;
  kh_rel_static_t              s2_sta;
  kh_rel_dyn_t                 s2_dyn;
  logic           [PATH_W-1:0] s2_path;
  logic           [TIME_W-1:0] s2_first_time;
  logic                        s2_wait_expired;
  logic                        s2_deadline_expired;
  logic                        s2_drain_done;
  logic           [TIME_W-1:0] s2_wait_deadline;
  logic           [TIME_W-1:0] s2_drain_deadline;
  logic                        s2_ans_newest;
  logic           [TIME_W-1:0] s2_older;
  logic                        s2_older_valid;
  logic                        s2_older_done;
  logic           [TIME_W-1:0] s2_older_deadline;
  logic           [TIME_W-1:0] s2_backoff_deadline;
  logic           [TIME_W-1:0] s2_retry_deadline;
  logic                        s2_last_try;
  logic                        s2_msg_same;
  logic                        s2_msg_newer;
  kh_rel_msg_t                 s2_base;
  logic           [      23:0] s2_fin_plus;
  logic                        s2_eq_final_plus;
  logic                        s2_eq_count_fin;
  logic                        s2_track_fail;
  logic                        s2_depart_lost;
  logic           [TIME_W-1:0] s2_now;
  logic                        s2_depart_later;
  logic                        s2_path_corrected;
  logic                        s2_path_lost;
  logic           [TIME_W-1:0] s2_ecc_deadline;
  logic           [       2:0] s2_track_corrected;
  logic           [       1:0] s2_track_uncorrected;
  logic                        s2_rec_lost;
  logic                        s2_poison_wait;
  logic           [       1:0] s2_rec_corrected;
  logic           [       1:0] s2_rec_uncorrected;

  kh_rel_read #(
      .NUM_VI   (NUM_VI),
      .NUM_TRACK(NUM_TRACK),
      .NUM_REC  (NUM_REC)
  ) u_read (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cfg                  (i_cfg),
      .i_time                 (i_time),
      .i_epoch                (epoch_r),
      .i_s1_valid             (s1_valid),
      .i_s1_ev                (s1_ev),
      .i_s1_idx               (s1_idx),
      .i_s1_entry             (s1_entry),
      .i_s1_has_msg           (s1_has_msg),
      .i_s1_rec_idx           (s1_rec_idx),
      .i_s1_live              (s1_live),
      .i_s1_fresh             (s1_fresh),
      .i_s1_departed          (s1_departed),
      .i_s1_rec_valid         (s1_rec_valid),
      .i_s1_poison_wait       (s1_poison_wait),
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
      .i_wb_msg_we            (s3_msg_we),
      .i_wb_rec_idx           (s3_rec_idx),
      .i_wb_rec               (s3_rec),
      .o_s2_valid             (s2_valid),
      .o_s2_ev                (s2_ev),
      .o_s2_idx               (s2_idx),
      .o_s2_entry             (s2_entry),
      .o_s2_has_msg           (s2_has_msg),
      .o_s2_msg               (s2_msg),
      .o_s2_match             (s2_match),
      .o_s2_fenced            (s2_fenced),
      .o_s2_sent              (s2_sent),
      .o_s2_sta               (s2_sta),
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
      .o_s2_poison_wait       (s2_poison_wait),
      .o_s2_rec_corrected     (s2_rec_corrected),
      .o_s2_rec_uncorrected   (s2_rec_uncorrected)
  );

  kh_rel_decide #(
      .NUM_TRACK(NUM_TRACK),
      .NUM_REC  (NUM_REC)
  ) u_decide (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_s2_valid            (s2_valid),
      .i_s2_ev               (s2_ev),
      .i_s2_idx              (s2_idx),
      .i_s2_resend_out       (s2_resend_out),
      .i_s2_entry            (s2_entry),
      .i_s2_has_msg          (s2_has_msg),
      .i_s2_msg              (s2_msg),
      .i_s2_match            (s2_match),
      .i_s2_fenced           (s2_fenced),
      .i_s2_sent             (s2_sent),
      .i_s2_sta              (s2_sta),
      .i_s2_dyn              (s2_dyn),
      .i_s2_path             (s2_path),
      .i_s2_first_time       (s2_first_time),
      .i_s2_wait_expired     (s2_wait_expired),
      .i_s2_deadline_expired (s2_deadline_expired),
      .i_s2_drain_done       (s2_drain_done),
      .i_s2_wait_deadline    (s2_wait_deadline),
      .i_s2_drain_deadline   (s2_drain_deadline),
      .i_s2_ans_newest       (s2_ans_newest),
      .i_s2_older            (s2_older),
      .i_s2_older_valid      (s2_older_valid),
      .i_s2_older_done       (s2_older_done),
      .i_s2_older_deadline   (s2_older_deadline),
      .i_s2_backoff_deadline (s2_backoff_deadline),
      .i_s2_retry_deadline   (s2_retry_deadline),
      .i_s2_last_try         (s2_last_try),
      .i_s2_msg_same         (s2_msg_same),
      .i_s2_msg_newer        (s2_msg_newer),
      .i_s2_base             (s2_base),
      .i_s2_fin_plus         (s2_fin_plus),
      .i_s2_eq_final_plus    (s2_eq_final_plus),
      .i_s2_eq_count_fin     (s2_eq_count_fin),
      .i_s2_track_fail       (s2_track_fail),
      .i_s2_depart_lost      (s2_depart_lost),
      .i_s2_now              (s2_now),
      .i_s2_depart_later     (s2_depart_later),
      .i_s2_path_corrected   (s2_path_corrected),
      .i_s2_path_lost        (s2_path_lost),
      .i_s2_ecc_deadline     (s2_ecc_deadline),
      .i_s2_track_corrected  (s2_track_corrected),
      .i_s2_track_uncorrected(s2_track_uncorrected),
      .i_s2_rec_lost         (s2_rec_lost),
      .i_s2_poison_wait      (s2_poison_wait),
      .i_s2_rec_corrected    (s2_rec_corrected),
      .i_s2_rec_uncorrected  (s2_rec_uncorrected),
      .o_s3_valid            (s3_valid),
      .o_s3_dyn_we           (s3_dyn_we),
      .o_s3_idx              (s3_idx),
      .o_s3_dyn              (s3_dyn),
      .o_s3_msg_we           (s3_msg_we),
      .o_s3_rec_idx          (s3_rec_idx),
      .o_s3_rec              (s3_rec),
      .o_s3_free             (s3_free),
      .o_s3_hold             (s3_hold),
      .o_s3_pop              (s3_pop),
      .o_s3_deadline         (s3_deadline),
      .o_s3_sta              (s3_sta),
      .o_s3_owe_stop         (s3_owe_stop),
      .o_s3_owe_done         (s3_owe_done),
      .o_s3_drop_stop        (s3_drop_stop),
      .o_s3_poison           (s3_poison),
      .o_s3_ecc_corrected    (pipe_corrected),
      .o_s3_ecc_uncorrected  (pipe_uncorrected),
      .o_s3_ecc_valid        (pipe_ecc_valid),
      .o_s3_ecc_ram          (pipe_ecc_ram),
      .o_s3_ecc_index        (pipe_ecc_index),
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

  // A popped entry is out of its list, so it is relinked whenever it still needs a timer.
  assign s3_link = s3_hold && (s3_pop || !linked_r[s3_idx]);
  assign o_linked = linked_r;
  assign o_live = live_r;
  assign o_pipe_link_valid = s3_link;
  assign o_pipe_link_index = s3_idx;
  assign o_pipe_link_deadline = s3_deadline;
  assign o_free_valid = s3_free;
  assign o_free = '{index: TAG_INDEX_W'(s3_idx), gen: s3_sta.gen + 1'b1};

  // ENTRY FLOP UPDATES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r   <= '0;
      linked_r <= '0;
    end else begin
      if (pop_drop) begin
        linked_r[i_pop_index] <= 1'b0;
      end
      if (s3_valid && s3_pop && !s3_link) begin
        linked_r[s3_idx] <= 1'b0;
      end
      if (s3_link) begin
        linked_r[s3_idx] <= 1'b1;
      end
      if (alloc_link) begin
        linked_r[alloc_idx] <= 1'b1;
      end
      live_r <= live_nxt;
    end
  end

  always_comb begin
    live_nxt = live_r;
    if (s3_free) begin
      live_nxt[s3_idx] = 1'b0;
    end
    if (alloc) begin
      live_nxt[alloc_idx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_dyn_we) begin
      fresh_r[s3_idx] <= 1'b0;
    end
    if (alloc) begin
      fresh_r[alloc_idx]    <= 1'b1;
      departed_r[alloc_idx] <= 1'b0;
      has_msg_r[alloc_idx]  <= alloc_has_msg;
      msg_rec_r[alloc_idx]  <= alloc_rec;
    end
    if (dep_blind) begin
      departed_r[tag_idx(i_depart.tag)] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '0;
    end else if (s3_msg_we) begin
      rec_valid_r[s3_rec_idx] <= 1'b1;
    end
  end

  // OWED NOTICES AND POISONED RECORDS
  kh_rel_notes #(
      .NUM_TRACK(NUM_TRACK),
      .NUM_REC  (NUM_REC)
  ) u_notes (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_owe_stop     (s3_owe_stop),
      .i_owe_done     (s3_owe_done),
      .i_drop_stop    (s3_drop_stop),
      .i_poison       (s3_poison),
      .i_rec          (s3_rec_idx),
      .o_note_valid   (note_valid),
      .o_note_rec     (note_rec),
      .i_note_take    (note_take),
      .o_poison_wait  (poison_wait),
      .i_live         (live_r),
      .i_has_msg      (has_msg_r),
      .i_msg_rec      (msg_rec_r),
      .i_alloc        (alloc),
      .i_alloc_has_msg(alloc_has_msg),
      .i_alloc_rec    (alloc_rec)
  );

  // TEARDOWN
  // Entries keep the VI epoch of their allocation, so a teardown fences them all by
  // flipping one bit. Only one teardown runs at a time, so one bit is enough.
  logic             free_vi_ok;
  logic [      2:0] count_corrected;
  logic [      2:0] count_uncorrected;
  logic             count_ecc_valid;
  logic [VIX_W-1:0] count_ecc_vi;
  logic             count_ecc_disable;

  assign td_valid = i_teardown.valid && 32'(i_teardown.vi) < NUM_VI;
  assign td_vi = i_teardown.vi[VIX_W-1:0];
  assign free_vi_ok = 32'(s3_sta.vi) < NUM_VI;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
    end else if (td_valid) begin
      epoch_r[td_vi] <= !epoch_r[td_vi];
    end
  end

  kh_rel_count #(
      .NUM_VI   (NUM_VI),
      .NUM_TRACK(NUM_TRACK)
  ) u_count (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_hold           (count_hold),
      .i_launch         (alloc && alloc_vi_ok),
      .i_launch_vi      (alloc_vi),
      .i_free_read      (s2_valid && s2_entry),
      .i_free_read_vi   (s2_sta.vi[VIX_W-1:0]),
      .i_free           (s3_free && free_vi_ok),
      .i_live_nxt       (live_nxt),
      .i_td_valid       (td_valid),
      .i_td_vi          (td_vi),
      .o_td_busy        (o_td_busy),
      .o_ecc_corrected  (count_corrected),
      .o_ecc_uncorrected(count_uncorrected),
      .o_ecc_valid      (count_ecc_valid),
      .o_ecc_vi         (count_ecc_vi),
      .o_ecc_disable    (count_ecc_disable)
  );

  // ECC REPORT
  // Counts saturate. A count error is named first, because it asks for a teardown.
  logic [3:0] sum_corrected;
  logic [3:0] sum_uncorrected;

  assign sum_corrected = {1'b0, count_corrected} + {1'b0, pipe_corrected};
  assign sum_uncorrected = {1'b0, count_uncorrected} + {1'b0, pipe_uncorrected};
  assign o_ecc_corrected = sum_corrected[3] ? 3'd7 : sum_corrected[2:0];
  assign o_ecc_uncorrected = sum_uncorrected[3] ? 3'd7 : sum_uncorrected[2:0];
  assign o_ecc_valid = count_ecc_valid || pipe_ecc_valid;
  assign o_ecc_ram = count_ecc_valid ? ECC_RAM_REL_VI : pipe_ecc_ram;
  assign o_ecc_index = count_ecc_valid ? 16'(count_ecc_vi) : pipe_ecc_index;
  assign o_ecc_disable = count_ecc_valid && count_ecc_disable;

  // ASSERTIONS
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !live_r[alloc_idx]);
  a_alloc_first_attempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> i_launch.tag.attempt == '0);
  a_alloc_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid |-> 32'(i_launch.tag.index) < NUM_TRACK);
  a_free_was_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_free |-> live_r[s3_idx]);
  a_no_alloc_while_in_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> !(s3_valid && s3_free && s3_idx == alloc_idx));
  a_live_linked_or_resending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_dyn_we && s3_dyn.state == ES_RESEND |-> !s3_hold);
  a_single_link_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_link && alloc_link |-> s3_idx != alloc_idx);
  a_finished_not_past_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_msg_we && s3_rec.final_valid |-> s3_rec.finished <= s3_rec.final_count);

endmodule
