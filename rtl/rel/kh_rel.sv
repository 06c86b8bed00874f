// Reliability tracker: tag allocation, answer matching, retransmission and message completion.
module kh_rel
  import kh_pkg::*;
  import kh_rel_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int NUM_TRACK = LARGE_NUM_TRACK,
    parameter int NUM_MSG = LARGE_NUM_MSG,
    parameter int NUM_SERVED = LARGE_NUM_SERVED
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  kh_cfg_t                   i_cfg,
    input  logic         [TIME_W-1:0] i_time,
    input  kh_teardown_t              i_teardown,
    output logic                      o_td_busy,
    input  logic                      i_td_hold,    // launch queues still hold packets of the VI
    output kh_ctr_vec_t               o_ctr,
    output logic                      o_log_valid,
    input  logic                      i_log_ready,
    output kh_log_rec_t               o_log,
    output logic                      o_log_lost,

    // Tag offers
    output logic          o_pkt_tag_valid,
    input  logic          i_pkt_tag_ready,
    output kh_tag_offer_t o_pkt_tag,
    output logic          o_tx_tag_valid,
    input  logic          i_tx_tag_ready,
    output kh_tag_offer_t o_tx_tag,

    // Launches, departures and answers
    input logic          i_launch_valid,
    input kh_launch_t    i_launch,
    input logic          i_depart_valid,
    input kh_depart_t    i_depart,
    input logic          i_ans_valid,
    input kh_answer_rx_t i_ans,

    // Resends and cancels
    output logic       o_pkt_resend_valid,
    input  logic       i_pkt_resend_ready,
    output kh_resend_t o_pkt_resend,
    output logic       o_tx_resend_valid,
    input  logic       i_tx_resend_ready,
    output kh_resend_t o_tx_resend,
    input  logic       i_pkt_cancel_valid,
    output logic       o_pkt_cancel_ready,
    input  kh_cancel_t i_pkt_cancel,
    input  logic       i_tx_cancel_valid,
    output logic       o_tx_cancel_ready,
    input  kh_cancel_t i_tx_cancel,

    // Channel completion and path reports
    output logic          o_chan_done_valid,
    output kh_chan_done_t o_chan_done,
    output logic          o_path_rpt_valid,
    output kh_path_rpt_t  o_path_rpt,

    // Messages
    input  logic         i_final_valid,
    output logic         o_final_ready,
    input  kh_final_t    i_final,
    output logic         o_msg_stop_valid,
    input  logic         i_msg_stop_ready,
    output kh_msg_ref_t  o_msg_stop,
    output logic         o_msg_done_valid,
    input  logic         i_msg_done_ready,
    output kh_msg_done_t o_msg_done,
    input  logic         i_chunk_done_valid,
    output logic         o_chunk_done_ready,
    input  kh_msg_done_t i_chunk_done,

    // Failed READ_REQs close their chunks in kh_rx
    output logic            o_chunk_abort_valid,
    input  logic            i_chunk_abort_ready,
    output kh_chunk_abort_t o_chunk_abort,

    // ANSWER QUEUE ROOM
    output logic o_vc1_hold,

    // ECC REPORT
    output kh_ecc_rpt_t o_ecc
);

  localparam int IDX_W = $clog2(NUM_TRACK);
  localparam int RESEND_DEPTH = 6;
  localparam int MSG_DEPTH = 8;
  localparam int ABORT_DEPTH = 8;
  localparam int LOG_DEPTH = 4;
  localparam int IN_FLIGHT = 4;  // pushes the pipeline can still make after an issue

  // INCARNATION CHECK
  logic ans_ok;
  logic stale_inc;

  assign ans_ok = i_ans_valid && i_ans.inc == i_cfg.incarnation;
  assign stale_inc = i_ans_valid && !ans_ok;

  // FREE LIST
  logic                 free_valid;
  logic                 free_reuse;
  kh_tag_offer_t        free_tag;

  logic                 free_ecc_corrected;
  logic                 free_ecc_lost;
  logic          [15:0] free_ecc_addr;
  logic                 wheel_ecc_corrected;
  logic                 wheel_ecc_lost;
  logic          [15:0] wheel_ecc_index;

  kh_rel_free #(
      .NUM_TRACK(NUM_TRACK)
  ) u_free (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_pkt_tag_valid(o_pkt_tag_valid),
      .i_pkt_tag_ready(i_pkt_tag_ready),
      .o_pkt_tag      (o_pkt_tag),
      .o_tx_tag_valid (o_tx_tag_valid),
      .i_tx_tag_ready (i_tx_tag_ready),
      .o_tx_tag       (o_tx_tag),
      .i_free_valid   (free_reuse),
      .i_free         (free_tag),
      .o_ecc_corrected(free_ecc_corrected),
      .o_ecc_lost     (free_ecc_lost),
      .o_ecc_addr     (free_ecc_addr)
  );

  // TIMER WHEEL
  // Links reach at most min(TIMEOUT, BACKOFF_BASE) ahead, so a deadline moved earlier
  // is still found in time by the lazy pops.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         23:0] horizon;  // low bits are below one slot
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  23-GRAN_W:0] horizon_slots;
  logic [   SLOT_W-1:0] max_ahead_r;
  logic                 alloc_link_valid;
  logic [    IDX_W-1:0] alloc_link_index;
  logic [   TIME_W-1:0] alloc_link_deadline;
  logic                 pipe_link_valid;
  logic [    IDX_W-1:0] pipe_link_index;
  logic [   TIME_W-1:0] pipe_link_deadline;
  logic                 pop_valid;
  logic [    IDX_W-1:0] pop_index;
  logic                 pop_rescue;
  logic                 pop_live;
  logic                 pop_take;
  logic                 wheel_pop_valid;
  logic [    IDX_W-1:0] wheel_pop_index;
  logic                 wheel_pop_take;
  logic                 wheel_load;
  logic [    IDX_W-1:0] wheel_load_index;
  logic                 wheel_advance;
  logic [NUM_TRACK-1:0] linked;
  logic [NUM_TRACK-1:0] live;

  assign horizon = (i_cfg.timeout < i_cfg.backoff_base) ? i_cfg.timeout : i_cfg.backoff_base;
  assign horizon_slots = horizon[23:GRAN_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      max_ahead_r <= SLOT_W'(2);
    end else if (horizon_slots >= (24 - GRAN_W)'(NUM_SLOT - 1)) begin
      max_ahead_r <= SLOT_W'(NUM_SLOT - 2);
    end else if (horizon_slots <= (24 - GRAN_W)'(3)) begin
      max_ahead_r <= SLOT_W'(2);
    end else begin
      max_ahead_r <= SLOT_W'(horizon_slots - 1'b1);
    end
  end

  kh_rel_wheel #(
      .NUM_TRACK(NUM_TRACK)
  ) u_wheel (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_time               (i_time),
      .i_max_ahead          (max_ahead_r),
      .i_alloc_link_valid   (alloc_link_valid),
      .i_alloc_link_index   (alloc_link_index),
      .i_alloc_link_deadline(alloc_link_deadline),
      .i_pipe_link_valid    (pipe_link_valid),
      .i_pipe_link_index    (pipe_link_index),
      .i_pipe_link_deadline (pipe_link_deadline),
      .o_pop_valid          (wheel_pop_valid),
      .o_pop_index          (wheel_pop_index),
      .i_pop_take           (wheel_pop_take),
      .o_load               (wheel_load),
      .o_load_index         (wheel_load_index),
      .o_advance            (wheel_advance),
      .o_ecc_corrected      (wheel_ecc_corrected),
      .o_ecc_lost           (wheel_ecc_lost),
      .o_ecc_index          (wheel_ecc_index)
  );

  kh_rel_rescue #(
      .NUM_TRACK(NUM_TRACK)
  ) u_rescue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cut             (wheel_ecc_lost),
      .i_advance         (wheel_advance),
      .i_linked          (linked),
      .i_live            (live),
      .i_free_valid      (free_valid),
      .i_free_index      (free_tag.index[IDX_W-1:0]),
      .i_alloc_valid     (i_launch_valid && i_launch.first),
      .i_alloc_index     (i_launch.tag.index[IDX_W-1:0]),
      .i_wheel_valid     (wheel_pop_valid),
      .i_wheel_index     (wheel_pop_index),
      .i_wheel_load      (wheel_load),
      .i_wheel_load_index(wheel_load_index),
      .o_wheel_take      (wheel_pop_take),
      .o_pop_valid       (pop_valid),
      .o_pop_index       (pop_index),
      .o_pop_rescue      (pop_rescue),
      .o_pop_live        (pop_live),
      .i_pop_take        (pop_take)
  );

  // PIPELINE
  logic                   ans_dropped;
  logic                   msg_room;
  logic                   resend_room;
  logic                   resend_valid;
  kh_resend_t             resend;
  logic                   stop_valid;
  kh_msg_ref_t            stop;
  logic                   done_valid;
  kh_msg_done_t           done;
  logic                   abort_room;
  logic                   abort_valid;
  kh_chunk_abort_t        abort;
  logic                   log_valid;
  kh_log_rec_t            log_rec;
  logic                   ctr_ack;
  logic                   ctr_nack;
  logic                   ctr_stale;
  logic                   ctr_retransmit;
  logic                   ctr_timeout;
  logic                   ctr_exhausted;
  logic            [ 3:0] ecc_corrected;
  logic            [ 3:0] ecc_uncorrected;
  logic                   ecc_valid;
  logic            [ 7:0] ecc_ram;
  logic            [15:0] ecc_index;
  logic                   ecc_disable;
  logic                   ecc_second_valid;
  logic            [ 7:0] ecc_second_ram;
  logic            [15:0] ecc_second_index;

  kh_rel_pipe #(
      .NUM_VI    (NUM_VI),
      .NUM_TRACK (NUM_TRACK),
      .NUM_MSG   (NUM_MSG),
      .NUM_SERVED(NUM_SERVED)
  ) u_pipe (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (i_cfg),
      .i_time               (i_time),
      .i_teardown           (i_teardown),
      .o_td_busy            (o_td_busy),
      .i_td_hold            (i_td_hold),
      .i_launch_valid       (i_launch_valid),
      .i_launch             (i_launch),
      .i_depart_valid       (i_depart_valid),
      .i_depart             (i_depart),
      .i_ans_valid          (ans_ok),
      .i_ans                (i_ans),
      .o_ans_dropped        (ans_dropped),
      .o_vc1_hold           (o_vc1_hold),
      .i_pkt_cancel_valid   (i_pkt_cancel_valid),
      .o_pkt_cancel_ready   (o_pkt_cancel_ready),
      .i_pkt_cancel         (i_pkt_cancel),
      .i_tx_cancel_valid    (i_tx_cancel_valid),
      .o_tx_cancel_ready    (o_tx_cancel_ready),
      .i_tx_cancel          (i_tx_cancel),
      .i_final_valid        (i_final_valid),
      .o_final_ready        (o_final_ready),
      .i_final              (i_final),
      .i_chunk_done_valid   (i_chunk_done_valid),
      .o_chunk_done_ready   (o_chunk_done_ready),
      .i_chunk_done         (i_chunk_done),
      .i_msg_room           (msg_room),
      .i_resend_room        (resend_room),
      .i_abort_room         (abort_room),
      .o_alloc_link_valid   (alloc_link_valid),
      .o_alloc_link_index   (alloc_link_index),
      .o_alloc_link_deadline(alloc_link_deadline),
      .o_pipe_link_valid    (pipe_link_valid),
      .o_pipe_link_index    (pipe_link_index),
      .o_pipe_link_deadline (pipe_link_deadline),
      .i_pop_valid          (pop_valid),
      .i_pop_index          (pop_index),
      .i_pop_rescue         (pop_rescue),
      .i_pop_live           (pop_live),
      .o_pop_take           (pop_take),
      .o_linked             (linked),
      .o_live               (live),
      .o_free_valid         (free_valid),
      .o_free_reuse         (free_reuse),
      .o_free               (free_tag),
      .o_resend_valid       (resend_valid),
      .o_resend             (resend),
      .o_chan_done_valid    (o_chan_done_valid),
      .o_chan_done          (o_chan_done),
      .o_path_rpt_valid     (o_path_rpt_valid),
      .o_path_rpt           (o_path_rpt),
      .o_msg_stop_valid     (stop_valid),
      .o_msg_stop           (stop),
      .o_msg_done_valid     (done_valid),
      .o_msg_done           (done),
      .o_chunk_abort_valid  (abort_valid),
      .o_chunk_abort        (abort),
      .o_log_valid          (log_valid),
      .o_log                (log_rec),
      .o_ctr_ack            (ctr_ack),
      .o_ctr_nack           (ctr_nack),
      .o_ctr_stale          (ctr_stale),
      .o_ctr_retransmit     (ctr_retransmit),
      .o_ctr_timeout        (ctr_timeout),
      .o_ctr_exhausted      (ctr_exhausted),
      .o_ecc_corrected      (ecc_corrected),
      .o_ecc_uncorrected    (ecc_uncorrected),
      .o_ecc_valid          (ecc_valid),
      .o_ecc_ram            (ecc_ram),
      .o_ecc_index          (ecc_index),
      .o_ecc_disable        (ecc_disable),
      .o_ecc_second_valid   (ecc_second_valid),
      .o_ecc_second_ram     (ecc_second_ram),
      .o_ecc_second_index   (ecc_second_index)
  );

  // OUTPUT QUEUES
  localparam int RESEND_CNT_W = $clog2(RESEND_DEPTH + 1);
  localparam int MSG_CNT_W = $clog2(MSG_DEPTH + 1);
  localparam int ABORT_CNT_W = $clog2(ABORT_DEPTH + 1);

  logic                           pkt_resend_push;
  logic                           tx_resend_push;
  logic                           pkt_resend_in_ready;
  logic                           tx_resend_in_ready;
  logic [       RESEND_CNT_W-1:0] pkt_resend_count;
  logic [       RESEND_CNT_W-1:0] tx_resend_count;
  logic                           stop_in_ready;
  logic                           done_in_ready;
  logic [          MSG_CNT_W-1:0] stop_count;
  logic [          MSG_CNT_W-1:0] done_count;
  logic                           abort_in_ready;
  logic [        ABORT_CNT_W-1:0] abort_count;
  logic                           log_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(LOG_DEPTH+1)-1:0] log_count;  // records drop when full, so the count is not needed
  /* verilator lint_on UNUSEDSIGNAL */

  assign pkt_resend_push = resend_valid && resend.owner.kind == OWN_PKT;
  assign tx_resend_push = resend_valid && resend.owner.kind != OWN_PKT;
  assign resend_room = pkt_resend_count <= RESEND_CNT_W'(RESEND_DEPTH - IN_FLIGHT) &&
      tx_resend_count <= RESEND_CNT_W'(RESEND_DEPTH - IN_FLIGHT);
  assign msg_room = stop_count <= MSG_CNT_W'(MSG_DEPTH - IN_FLIGHT) &&
      done_count <= MSG_CNT_W'(MSG_DEPTH - IN_FLIGHT);
  assign abort_room = abort_count <= ABORT_CNT_W'(ABORT_DEPTH - IN_FLIGHT);

  kh_fifo #(
      .WIDTH($bits(kh_resend_t)),
      .DEPTH(RESEND_DEPTH)
  ) u_pkt_resend_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pkt_resend_push),
      .o_ready(pkt_resend_in_ready),
      .i_data (resend),
      .o_valid(o_pkt_resend_valid),
      .i_ready(i_pkt_resend_ready),
      .o_data (o_pkt_resend),
      .o_count(pkt_resend_count)
  );

  kh_fifo #(
      .WIDTH($bits(kh_resend_t)),
      .DEPTH(RESEND_DEPTH)
  ) u_tx_resend_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tx_resend_push),
      .o_ready(tx_resend_in_ready),
      .i_data (resend),
      .o_valid(o_tx_resend_valid),
      .i_ready(i_tx_resend_ready),
      .o_data (o_tx_resend),
      .o_count(tx_resend_count)
  );

  kh_fifo #(
      .WIDTH($bits(kh_msg_ref_t)),
      .DEPTH(MSG_DEPTH)
  ) u_stop_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stop_valid),
      .o_ready(stop_in_ready),
      .i_data (stop),
      .o_valid(o_msg_stop_valid),
      .i_ready(i_msg_stop_ready),
      .o_data (o_msg_stop),
      .o_count(stop_count)
  );

  kh_fifo #(
      .WIDTH($bits(kh_msg_done_t)),
      .DEPTH(MSG_DEPTH)
  ) u_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_valid),
      .o_ready(done_in_ready),
      .i_data (done),
      .o_valid(o_msg_done_valid),
      .i_ready(i_msg_done_ready),
      .o_data (o_msg_done),
      .o_count(done_count)
  );

  kh_fifo #(
      .WIDTH($bits(kh_chunk_abort_t)),
      .DEPTH(ABORT_DEPTH)
  ) u_abort_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(abort_valid),
      .o_ready(abort_in_ready),
      .i_data (abort),
      .o_valid(o_chunk_abort_valid),
      .i_ready(i_chunk_abort_ready),
      .o_data (o_chunk_abort),
      .o_count(abort_count)
  );

  // ERROR LOG
  kh_fifo #(
      .WIDTH($bits(kh_log_rec_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_valid),
      .o_ready(log_in_ready),
      .i_data (log_rec),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(log_count)
  );

  // COUNTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctr      <= '0;
      o_log_lost <= 1'b0;
    end else begin
      o_ctr                        <= '0;
      o_ctr[CTR_ACK_RX]            <= ctr_ack;
      o_ctr[CTR_NACK_RX]           <= ctr_nack;
      o_ctr[CTR_STALE_ANSWER]      <= ctr_stale;
      o_ctr[CTR_RETRANSMIT]        <= ctr_retransmit;
      o_ctr[CTR_TIMEOUT]           <= ctr_timeout;
      o_ctr[CTR_RETRY_EXHAUSTED]   <= ctr_exhausted;
      o_ctr[CTR_STALE_INCARNATION] <= stale_inc;
      o_ctr[CTR_ANSWER_DROPPED]    <= ans_dropped;
      o_log_lost                   <= log_valid && !log_in_ready;
    end
  end

  // ECC REPORT
  // The pipeline names its error first, since a count error asks for a teardown, then the
  // free list, then the timer wheel. Reads beyond the 3-bit fields are carried into the
  // following cycles.
  localparam int unsigned ECC_FIELD_MAX = (1 << ECC_CNT_W) - 1;
  localparam int unsigned PIPE_READS = 13;  // count words, stage words and parked list words
  localparam int unsigned ECC_READS = PIPE_READS + 2;  // with the free list and the wheel
  localparam int unsigned ECC_CARRY_MAX = 15;
  localparam int unsigned ECC_CARRY_W = $clog2(ECC_CARRY_MAX + 1);
  localparam int unsigned ECC_SUM_W = $clog2(ECC_CARRY_MAX + ECC_READS + 1);

  logic [  ECC_SUM_W-1:0] sum_corrected;
  logic [  ECC_CNT_W-1:0] sent_corrected;
  logic [  ECC_SUM_W-1:0] carry_nxt;
  logic [ECC_CARRY_W-1:0] carry_r;

  assign sum_corrected = ECC_SUM_W'(ecc_corrected) + ECC_SUM_W'(free_ecc_corrected)
      + ECC_SUM_W'(wheel_ecc_corrected) + ECC_SUM_W'(carry_r);
  assign sent_corrected = (32'(sum_corrected) > ECC_FIELD_MAX) ? ECC_CNT_W'(ECC_FIELD_MAX)
      : ECC_CNT_W'(sum_corrected);
  assign carry_nxt = sum_corrected - ECC_SUM_W'(sent_corrected);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_r <= '0;
    end else begin
      carry_r <= ECC_CARRY_W'(carry_nxt);
    end
  end

  // Uncorrectable reads of this cycle
  localparam int unsigned LOST_SUM_W = $clog2(ECC_FIELD_MAX + ECC_READS + 1);

  logic [LOST_SUM_W-1:0] new_uncorrected;
  logic                  new_named;
  logic [           7:0] new_ram;
  logic [          15:0] new_index;
  logic                  new_second_valid;
  logic [           7:0] new_second_ram;
  logic [          15:0] new_second_index;

  assign new_uncorrected = LOST_SUM_W'(ecc_uncorrected) + LOST_SUM_W'(free_ecc_lost)
      + LOST_SUM_W'(wheel_ecc_lost);
  assign new_named = ecc_valid || free_ecc_lost || wheel_ecc_lost;

  always_comb begin
    if (ecc_valid) begin
      new_ram   = ecc_ram;
      new_index = ecc_index;
    end else if (free_ecc_lost) begin
      new_ram   = ECC_RAM_REL_FREE;
      new_index = free_ecc_addr;
    end else begin
      new_ram   = ECC_RAM_REL_NEXT;
      new_index = wheel_ecc_index;
    end
  end

  always_comb begin
    new_second_valid = 1'b1;
    if (ecc_second_valid) begin
      new_second_ram   = ecc_second_ram;
      new_second_index = ecc_second_index;
    end else if (ecc_valid && free_ecc_lost) begin
      new_second_ram   = ECC_RAM_REL_FREE;
      new_second_index = free_ecc_addr;
    end else if ((ecc_valid || free_ecc_lost) && wheel_ecc_lost) begin
      new_second_ram   = ECC_RAM_REL_NEXT;
      new_second_index = wheel_ecc_index;
    end else begin
      new_second_valid = 1'b0;
      new_second_ram   = '0;
      new_second_index = '0;
    end
  end

  // Uncorrectable carry
  // kh_err logs the named error of every report with a count, so a carried count must bring
  // the name of an error that no report has named yet, or the log would hold a duplicate.
  // The carry therefore keeps one such name. A cycle whose count passes seven always has a
  // second name, because no single source reports more than seven.
  logic [LOST_SUM_W-1:0] sum_uncorrected;
  logic [ ECC_CNT_W-1:0] sent_uncorrected;
  logic [LOST_SUM_W-1:0] lost_carry_nxt;
  logic [ ECC_CNT_W-1:0] lost_carry_r;
  logic [           7:0] lost_carry_ram_r;
  logic [          15:0] lost_carry_index_r;

  assign sum_uncorrected = new_uncorrected + LOST_SUM_W'(lost_carry_r);
  assign sent_uncorrected = (32'(sum_uncorrected) > ECC_FIELD_MAX) ? ECC_CNT_W'(ECC_FIELD_MAX)
      : ECC_CNT_W'(sum_uncorrected);
  assign lost_carry_nxt = sum_uncorrected - LOST_SUM_W'(sent_uncorrected);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_carry_r <= '0;
    end else begin
      lost_carry_r <= ECC_CNT_W'(lost_carry_nxt);
    end
  end

  // A carried name is replaced only when it was sent in this cycle
  always_ff @(posedge i_clk) begin
    if (lost_carry_r == '0 || !new_named) begin
      lost_carry_ram_r   <= new_second_ram;
      lost_carry_index_r <= new_second_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc <= '0;
    end else begin
      o_ecc.corrected   <= sent_corrected;
      o_ecc.uncorrected <= sent_uncorrected;
      o_ecc.disable_vi  <= ecc_valid && ecc_disable;
      if (new_named) begin
        o_ecc.ram   <= new_ram;
        o_ecc.index <= new_index;
      end else if (lost_carry_r != '0) begin
        o_ecc.ram   <= lost_carry_ram_r;
        o_ecc.index <= lost_carry_index_r;
      end else begin
        o_ecc.ram   <= '0;
        o_ecc.index <= '0;
      end
    end
  end

  // ASSERTIONS
  a_ecc_pipe_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(ecc_corrected) + 32'(ecc_uncorrected) <= PIPE_READS);
  a_ecc_carry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(carry_nxt) <= ECC_CARRY_MAX);
  a_ecc_lost_carry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(lost_carry_nxt) <= ECC_FIELD_MAX);
  a_ecc_lost_carry_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lost_carry_nxt != '0 |-> (lost_carry_r != '0 && new_named) || new_second_valid);
  a_ecc_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_named == (new_uncorrected != '0));
  a_pkt_resend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pkt_resend_push |-> pkt_resend_in_ready);
  a_tx_resend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_resend_push |-> tx_resend_in_ready);
  a_stop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_valid |-> stop_in_ready);
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid |-> done_in_ready);
  a_abort_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_valid |-> abort_in_ready);
  a_ans_drop_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ans_dropped |=> o_ctr[CTR_ANSWER_DROPPED]);
  a_ans_drop_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ans_dropped |-> ans_ok);
  a_chan_done_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chan_done_valid |-> 32'(o_chan_done.vi) < NUM_VI);
  a_resend_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pkt_resend_valid && !i_pkt_resend_ready |=> o_pkt_resend_valid && $stable(
      o_pkt_resend
  ));
  a_abort_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chunk_abort_valid && !i_chunk_abort_ready |=> o_chunk_abort_valid && $stable(
      o_chunk_abort
  ));
  a_msg_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msg_done_valid && !i_msg_done_ready |=> o_msg_done_valid && $stable(
      o_msg_done
  ));

endmodule
