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
    input  logic                      i_td_hold,   // launches from before the teardown still held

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
    output logic            o_free_valid,         // entry leaves live
    output logic            o_free_reuse,         // its index goes back to the free list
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
    output logic [ 3:0] o_ecc_corrected,
    output logic [ 3:0] o_ecc_uncorrected,
    output logic        o_ecc_valid,
    output logic [ 7:0] o_ecc_ram,
    output logic [15:0] o_ecc_index,
    output logic        o_ecc_disable,
    output logic        o_ecc_second_valid,  // a stage read lost in a cycle with a count error
    output logic [ 7:0] o_ecc_second_ram,
    output logic [15:0] o_ecc_second_index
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
  kh_rel_park_t s2_park;
  logic s3_park;
  logic s3_park_vc;
  logic [IDX_W-1:0] park_idx;
  logic [1:0] park_corrected;
  logic [1:0] park_lost;
  logic [15:0] park_ecc_index;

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
      .i_resend_vc       (owner_vc(o_resend.owner.kind)),
      .i_park_push       (s3_park),
      .i_sweep           (i_teardown.valid || o_msg_stop_valid),
      .i_park_vc         (s3_park_vc),
      .i_park_idx        (park_idx),
      .o_park_corrected  (park_corrected),
      .o_park_lost       (park_lost),
      .o_park_index      (park_ecc_index),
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
      .o_s2_resend_out   (s2_resend_out),
      .o_s2_park         (s2_park)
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
  logic                   td_late;
  logic                   wr_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      td_prev_r  <= 1'b0;
      wr_late_r  <= 1'b0;
    end else begin
      wr_valid_r <= i_launch_valid;
      td_prev_r  <= td_valid;
      wr_late_r  <= td_late;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_launch_r  <= i_launch;
    td_prev_vi_r <= td_vi;
  end

  // A teardown in the launch cycle has flipped the epoch since, and the entry still belongs to
  // the epoch it was launched under. A launch of the VI that arrives while its teardown runs and
  // a launcher still holds packets from before it also gets the old epoch and is fenced.
  assign wr_alloc = wr_valid_r && wr_launch_r.first;
  assign wr_idx = tag_idx(wr_launch_r.tag);
  assign wr_vi = wr_launch_r.vi[VIX_W-1:0];
  assign wr_epoch = 32'(wr_launch_r.vi) < NUM_VI &&
      (epoch_r[wr_vi] ^ ((td_prev_r && td_prev_vi_r == wr_vi) || wr_late_r));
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
    s1_rec_valid   <= rec_valid_r[rd_rec];
  end

  // The entry flops are looked up in stage 1 from the registered index, which keeps the
  // NUM_TRACK-way select off the issue choice and its allocation wait. An allocation or first
  // departure in the issue cycle has changed its flop since, and is taken back out here.
  logic             s1_idx_ok_r;
  logic             dep_blind_r;
  logic [IDX_W-1:0] dep_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_idx_ok_r <= 1'b0;
      dep_blind_r <= 1'b0;
    end else begin
      s1_idx_ok_r <= rd_idx_ok;
      dep_blind_r <= dep_blind;
    end
  end

  always_ff @(posedge i_clk) begin
    dep_idx_r <= tag_idx(i_depart.tag);
  end

  assign s1_live = s1_idx_ok_r && live_r[s1_idx] && !(wr_alloc && wr_idx == s1_idx);
  assign s1_fresh = fresh_r[s1_idx];
  assign s1_departed = departed_r[s1_idx] && !(dep_blind_r && dep_idx_r == s1_idx);

  // RAMS AND STAGES 1 TO 3
  logic                        s2_valid;
  logic                        s2_entry;
  logic                        s2_ownerless;
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rel_static_t              s2_sta;  // VI only
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        s3_valid;
  logic                        s3_dyn_we;
  logic           [ IDX_W-1:0] s3_idx;
  logic                        s3_msg_we;
  logic           [ REC_W-1:0] s3_rec_idx;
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
  logic                        s3_dead;
  logic           [       2:0] pipe_corrected;
  logic           [       2:0] pipe_uncorrected;
  logic                        pipe_ecc_valid;
  logic           [       7:0] pipe_ecc_ram;
  logic           [      15:0] pipe_ecc_index;

  kh_rel_stages #(
      .NUM_VI   (NUM_VI),
      .NUM_TRACK(NUM_TRACK),
      .NUM_REC  (NUM_REC)
  ) u_stages (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (i_cfg),
      .i_time             (i_time),
      .i_epoch            (epoch_r),
      .i_wr_valid         (wr_valid_r),
      .i_wr_alloc         (wr_alloc),
      .i_wr_idx           (wr_idx),
      .i_wr_static        (alloc_word),
      .i_wr_path          (wr_launch_r.path),
      .i_dep_blind        (dep_blind),
      .i_depart           (i_depart),
      .i_rd_entry         (rd_entry),
      .i_rd_idx           (rd_idx),
      .i_rd_msg           (rd_msg),
      .i_rd_rec           (rd_rec),
      .i_s1_valid         (s1_valid),
      .i_s1_ev            (s1_ev),
      .i_s1_idx           (s1_idx),
      .i_s1_entry         (s1_entry),
      .i_s1_has_msg       (s1_has_msg),
      .i_s1_rec_idx       (s1_rec_idx),
      .i_s1_live          (s1_live),
      .i_s1_fresh         (s1_fresh),
      .i_s1_departed      (s1_departed),
      .i_s1_rec_valid     (s1_rec_valid),
      .i_s1_poison_wait   (s1_poison_wait),
      .i_s2_resend_out    (s2_resend_out),
      .i_s2_park          (s2_park),
      .o_s2_valid         (s2_valid),
      .o_s2_entry         (s2_entry),
      .o_s2_ownerless     (s2_ownerless),
      .o_s2_sta           (s2_sta),
      .o_s3_valid         (s3_valid),
      .o_s3_dyn_we        (s3_dyn_we),
      .o_s3_idx           (s3_idx),
      .o_s3_msg_we        (s3_msg_we),
      .o_s3_rec_idx       (s3_rec_idx),
      .o_s3_free          (s3_free),
      .o_s3_hold          (s3_hold),
      .o_s3_pop           (s3_pop),
      .o_s3_park          (s3_park),
      .o_s3_park_vc       (s3_park_vc),
      .o_s3_deadline      (s3_deadline),
      .o_s3_sta           (s3_sta),
      .o_s3_owe_stop      (s3_owe_stop),
      .o_s3_owe_done      (s3_owe_done),
      .o_s3_drop_stop     (s3_drop_stop),
      .o_s3_poison        (s3_poison),
      .o_s3_dead          (s3_dead),
      .o_pipe_corrected   (pipe_corrected),
      .o_pipe_uncorrected (pipe_uncorrected),
      .o_pipe_ecc_valid   (pipe_ecc_valid),
      .o_pipe_ecc_ram     (pipe_ecc_ram),
      .o_pipe_ecc_index   (pipe_ecc_index),
      .o_resend_valid     (o_resend_valid),
      .o_resend           (o_resend),
      .o_chan_done_valid  (o_chan_done_valid),
      .o_chan_done        (o_chan_done),
      .o_path_rpt_valid   (o_path_rpt_valid),
      .o_path_rpt         (o_path_rpt),
      .o_msg_stop_valid   (o_msg_stop_valid),
      .o_msg_stop         (o_msg_stop),
      .o_msg_done_valid   (o_msg_done_valid),
      .o_msg_done         (o_msg_done),
      .o_chunk_abort_valid(o_chunk_abort_valid),
      .o_chunk_abort      (o_chunk_abort),
      .o_log_valid        (o_log_valid),
      .o_log              (o_log),
      .o_ctr_ack          (o_ctr_ack),
      .o_ctr_nack         (o_ctr_nack),
      .o_ctr_stale        (o_ctr_stale),
      .o_ctr_retransmit   (o_ctr_retransmit),
      .o_ctr_timeout      (o_ctr_timeout),
      .o_ctr_exhausted    (o_ctr_exhausted)
  );

  // A popped entry is out of its list, so it is relinked whenever it still needs a timer.
  assign s3_link = s3_hold && (s3_pop || !linked_r[s3_idx]);
  assign o_linked = linked_r;
  assign o_live = live_r;
  assign o_pipe_link_valid = s3_link;
  assign o_pipe_link_index = s3_idx;
  assign o_pipe_link_deadline = s3_deadline;
  assign park_idx = s3_idx;

  // An ownerless entry names no VI, so its free is counted nowhere and the counts stop being
  // used for any teardown until reset. Its index never goes back to the free list either,
  // because its generation is lost and a guessed one can match a dedup entry that a
  // receiver still keeps.
  logic s3_ownerless_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_ownerless_r <= 1'b0;
    end else begin
      s3_ownerless_r <= s2_valid && s2_ownerless;
    end
  end

  assign o_free_valid = s3_free;
  assign o_free_reuse = s3_free && !s3_ownerless_r;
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
      .i_dead         (s3_dead),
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
      .i_launch_index   (alloc_idx),
      .i_free_read      (s2_valid && s2_entry && !s2_ownerless),
      .i_free_read_vi   (s2_sta.vi[VIX_W-1:0]),
      .i_free           (s3_free && free_vi_ok && !s3_ownerless_r),
      .i_orphan         (s2_valid && s2_entry && s2_ownerless),
      .i_live_nxt       (live_nxt),
      .i_td_valid       (td_valid),
      .i_td_vi          (td_vi),
      .i_td_hold        (i_td_hold),
      .o_td_busy        (o_td_busy),
      .o_td_late        (td_late),
      .o_ecc_corrected  (count_corrected),
      .o_ecc_uncorrected(count_uncorrected),
      .o_ecc_valid      (count_ecc_valid),
      .o_ecc_vi         (count_ecc_vi),
      .o_ecc_disable    (count_ecc_disable)
  );

  // ECC REPORT
  // A count error is named first, because it asks for a teardown, then the stage error and the
  // parked lists. The next error of the same cycle goes out as the second name, so that kh_rel
  // can log it if its count has to be carried.
  localparam int unsigned COUNT_READS = 4;  // launch, free and the two teardown copies
  logic park_ecc_valid;

  assign park_ecc_valid = park_lost != '0;
  assign o_ecc_corrected = 4'(count_corrected) + 4'(pipe_corrected) + 4'(park_corrected);
  assign o_ecc_uncorrected = 4'(count_uncorrected) + 4'(pipe_uncorrected) + 4'(park_lost);
  assign o_ecc_valid = count_ecc_valid || pipe_ecc_valid || park_ecc_valid;
  assign o_ecc_ram = count_ecc_valid ? ECC_RAM_REL_VI :
      pipe_ecc_valid ? pipe_ecc_ram : ECC_RAM_REL_PARK;
  assign o_ecc_index = count_ecc_valid ? 16'(count_ecc_vi) :
      pipe_ecc_valid ? pipe_ecc_index : park_ecc_index;
  assign o_ecc_disable = count_ecc_valid && count_ecc_disable;
  assign o_ecc_second_valid = (count_ecc_valid && pipe_ecc_valid) ||
      ((count_ecc_valid || pipe_ecc_valid) && park_ecc_valid);
  assign o_ecc_second_ram = (count_ecc_valid && pipe_ecc_valid) ? pipe_ecc_ram : ECC_RAM_REL_PARK;
  assign o_ecc_second_index = (count_ecc_valid && pipe_ecc_valid) ? pipe_ecc_index : park_ecc_index;

  // ASSERTIONS
  // The stage 1 lookups of an entry event equal what the flops held at issue
  logic       issue_live;
  logic [1:0] issue_flags;

  assign issue_live  = rd_idx_ok && live_r[rd_idx];
  assign issue_flags = {fresh_r[rd_idx], departed_r[rd_idx]};

  a_count_corrected_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_corrected) <= COUNT_READS);
  a_count_uncorrected_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_uncorrected) <= COUNT_READS);
  a_stage_error_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_ecc_valid == (pipe_uncorrected != '0));
  a_count_error_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_ecc_valid == (count_uncorrected != '0));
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
  a_single_link_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_link && alloc_link |-> s3_idx != alloc_idx);
  a_stage1_live_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid && s1_entry |-> s1_live == $past(
      issue_live
  ));
  a_stage1_entry_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid && s1_entry && s1_live |-> {s1_fresh, s1_departed} == $past(
      issue_flags
  ));

endmodule
