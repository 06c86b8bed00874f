// Mailbox receive unit: packet buffer, accept decision, slot writes and answers.
module kh_mbx
  import kh_pkg::*;
  import kh_mbx_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI,
    parameter int unsigned NUM_DEDUP = LARGE_NUM_DEDUP
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  kh_rb_req_t                 i_rb_req,
    output kh_rb_rsp_t                 o_rb_rsp,
    // Only LIFETIME, RX_HOLD and the lifetime-written flag matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [TIME_W-1:0] i_time,
    input  kh_teardown_t               i_teardown,
    output logic                       o_td_busy,
    output kh_ctr_vec_t                o_ctr,
    output logic                       o_log_valid,
    input  logic                       i_log_ready,
    output kh_log_rec_t                o_log,
    output logic                       o_log_lost,
    output logic                       o_quiet,
    // Packets from kh_fmt
    input  logic                       i_rx_valid,
    output logic                       o_rx_ready,
    input  kh_rx_flit_t                i_rx_flit,
    input  logic          [TIME_W-1:0] i_rx_arrival,
    input  logic                       i_verdict_valid,
    input  logic                       i_verdict_ok,
    // Answers to kh_fmt
    output logic                       o_ans_valid,
    input  logic                       i_ans_ready,
    output kh_answer_t                 o_ans,
    // Slot writes to kh_axi_m
    output logic                       o_aw_valid,
    input  logic                       i_aw_ready,
    output kh_mem_req_t                o_aw,
    output logic                       o_w_valid,
    input  logic                       i_w_ready,
    output kh_mem_wbeat_t              o_w,
    input  logic                       i_b_valid,
    input  kh_mem_bresp_t              i_b,

    // ECC REPORT
    output kh_ecc_rpt_t o_ecc
);

  localparam int unsigned NUM_SETS = NUM_DEDUP / DEDUP_WAYS;
  localparam int unsigned SET_W = $clog2(NUM_SETS);
  localparam int unsigned NUM_SLOT = MBX_NUM_SLOT;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOT);
  localparam int unsigned NUM_PEND = MBX_NUM_PEND;
  localparam int unsigned PEND_W = $clog2(NUM_PEND);
  localparam int unsigned PEND_COUNT_W = $clog2(NUM_PEND + 1);
  localparam int unsigned SLOT_COUNT_W = $clog2(NUM_SLOT + 1);
  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);

  // PACKET BUFFER
  kh_mbx_msg_t slot_msg_r[NUM_SLOT];
  logic [PDID_W-1:0] slot_pdid_r[NUM_SLOT];
  logic [SET_W-1:0] slot_set_r[NUM_SLOT];
  logic [DEDUP_WAYS-1:0] slot_held_r[NUM_SLOT];
  logic [DEDUP_WAYS-1:0] slot_match_r[NUM_SLOT];
  kh_mbx_ctx_t slot_ctx_r[NUM_SLOT];  // context of the VI, read at the head flit
  logic [PTR_W-1:0] slot_head_r[NUM_SLOT];  // pointers of the VI, kept current until decided
  logic [PTR_W-1:0] slot_rtail_r[NUM_SLOT];
  logic [2:0] slot_word_corr_r[NUM_SLOT];  // {rtail, head, context}
  logic [2:0] slot_word_bad_r[NUM_SLOT];
  logic [DEDUP_WAYS-1:0] slot_way_corr_r[NUM_SLOT];
  logic [DEDUP_WAYS-1:0] slot_way_bad_r[NUM_SLOT];

  logic [NUM_SLOT-1:0] slot_quiet_r;  // looked up while the table was clearing
  logic [NUM_SLOT-1:0] slot_looked_r;
  logic [NUM_SLOT-1:0] slot_verdict_r;
  logic [NUM_SLOT-1:0] slot_ok_r;
  logic [NUM_SLOT-1:0] lookup_open_r;  // lookup issued, decision not yet made

  logic [SLOT_W-1:0] rx_ptr_r;
  logic [SLOT_W-1:0] fill_ptr_r;
  logic [SLOT_W-1:0] verdict_ptr_r;
  logic [SLOT_W-1:0] dec_ptr_r;
  logic [SLOT_COUNT_W-1:0] used_r;
  logic [SLOT_COUNT_W-1:0] undecided_r;
  logic in_packet_r;

  // Sub-block wires
  logic ctx_block;
  kh_mbx_ctx_t look_ctx;
  logic look_ctx_corrected;
  logic look_ctx_uncorrectable;
  logic fwd_valid;
  logic [VI_W-1:0] fwd_vi;
  kh_mbx_ctx_t fwd_ctx;
  logic zero_valid;
  logic merge_corrected;
  logic merge_uncorrectable;
  logic [NUM_VI-1:0] vi_enable;
  logic [NUM_VI-1:0] vi_written;

  logic [PTR_W-1:0] look_head;
  logic [PTR_W-1:0] look_rtail;
  logic [1:0] look_ptr_corrected;
  logic [1:0] look_ptr_uncorrectable;
  kh_mbx_ptr_evt_t head_evt;
  kh_mbx_ptr_evt_t rtail_evt;
  kh_mbx_ptr_evt_t reserve_evt;
  kh_mbx_ptr_evt_t rollback_evt;
  kh_mbx_ptr_evt_t publish_evt;
  logic [1:0] rb_corrected;
  logic rb_uncorrectable;
  logic [VI_W-1:0] rb_vi;

  logic ret_valid;
  logic [DEDUP_WAYS-1:0] ret_held;
  logic [DEDUP_WAYS-1:0] ret_match;
  logic [DEDUP_WAYS-1:0] ret_corrected;
  logic [DEDUP_WAYS-1:0] ret_uncorrectable;
  logic [TIME_W:0] margin_limit;
  logic poison_hit;
  logic poison_clear_valid;
  logic [SET_W-1:0] poison_clear_set;
  logic [DEDUP_WAYS-1:0] poison_clear_ways;
  logic poison_clear_done;
  logic [SET_W-1:0] sweep_set;
  logic [DEDUP_WAYS-1:0] sweep_reserved;
  logic clearing;

  logic [PEND_W-1:0] alloc_index;
  logic [PEND_COUNT_W-1:0] pend_count;
  logic query_hit_pending;
  logic query_hit_delivered;
  logic [DEDUP_WAYS-1:0] query_ways;
  logic query_recovering;
  logic fault_valid;
  kh_mbx_msg_t fault_msg;
  logic publish_ready;
  logic publish_any;
  logic publish_valid;
  kh_mbx_msg_t publish_msg;
  logic [SET_W-1:0] publish_set;
  logic [MBX_WAY_W-1:0] publish_way;
  logic [PTR_W-1:0] publish_seq;
  logic nack_ready;
  logic nack_valid;
  kh_mbx_msg_t nack_msg;
  logic nack_prot;
  logic rollback_valid;
  logic [PTR_W-1:0] rollback_seq;
  logic vi_busy;
  logic ans_room;
  logic ans_publish_ready;
  logic ans_nack_ready;
  logic quiet_r;

  // RX INTAKE
  // kh_fmt has checked the remaining head fields
  /* verilator lint_off UNUSEDSIGNAL */
  kh_head_t rx_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rx_take;
  logic head_take;
  logic [SET_W-1:0] rx_set;
  kh_mbx_msg_t rx_msg;

  assign rx_head = kh_head_t'(i_rx_flit.data);
  assign rx_take = i_rx_valid && o_rx_ready;
  assign head_take = rx_take && i_rx_flit.head;

  // A whole packet needs a buffer slot and, should it be accepted, a pending entry. A head
  // also waits while a context write holds the context RAM read port.
  assign o_rx_ready = i_rst_n && (in_packet_r || (!ctx_block && 32'(used_r) < NUM_SLOT &&
      32'(pend_count) + 32'(undecided_r) < NUM_PEND));

  always_comb begin
    // Set index uses the low bits of the hash
    /* verilator lint_off UNUSEDSIGNAL */
    logic [15:0] set_hash;
    /* verilator lint_on UNUSEDSIGNAL */
    set_hash = 16'(rx_head.tag.index) ^ rx_head.tag.gen ^ rx_head.src_node ^ rx_head.inc;
    rx_set = set_hash[SET_W-1:0];
    rx_msg.key.src_node = rx_head.src_node;
    rx_msg.key.inc = rx_head.inc;
    rx_msg.key.index = rx_head.tag.index;
    rx_msg.key.gen = rx_head.tag.gen;
    rx_msg.attempt = rx_head.tag.attempt;
    rx_msg.vi = rx_head.dst_vi;
    rx_msg.src_vi = rx_head.src_vi;
    rx_msg.path = rx_head.path[PATH_W-1:0];
    rx_msg.arrival = i_rx_arrival;
  end

  // DECISION
  logic            [   SLOT_W-1:0] dec_slot;
  logic                            have_undecided;
  logic                            have_verdict;
  logic                            verdict_ok;
  logic                            cand_ok_r;
  logic                            cand_disabled_r;
  logic                            cand_pdid_bad_r;
  logic                            cand_full_r;
  logic                            cand_late_r;
  logic                            cand_recovering_r;
  logic                            cand_hit_delivered_r;
  logic                            cand_hit_pending_r;
  logic                            cand_set_full_r;
  logic                            cand_poisoned_r;
  logic            [MBX_WAY_W-1:0] cand_way_r;
  logic            [    PTR_W-1:0] cand_rtail_r;
  // The teardown cause does not matter here
  /* verilator lint_off UNUSEDSIGNAL */
  kh_teardown_t                    teardown_prev_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            ecc_prev_valid_r;
  logic            [     VI_W-1:0] ecc_prev_vi_r;
  logic                            rb_disable_r;
  logic            [     VI_W-1:0] rb_vi_r;
  logic            [          1:0] rb_corrected_r;
  logic                            disable_hit;
  logic                            words_bad;
  logic                            ways_bad;
  kh_mbx_outcome_e                 outcome;
  logic                            needs_answer;
  logic                            can_decide;
  logic                            decide;
  logic                            accept;
  logic                            words_used;
  logic                            ways_used;
  logic                            ecc_disable;
  logic            [ NUM_SLOT-1:0] decided_onehot;

  assign dec_slot = dec_ptr_r;
  assign have_undecided = undecided_r != '0;
  assign have_verdict = have_undecided && (slot_verdict_r[dec_slot] ||
      (i_verdict_valid && verdict_ptr_r == dec_slot));
  assign verdict_ok = slot_verdict_r[dec_slot] ? slot_ok_r[dec_slot] : i_verdict_ok;
  assign words_bad = slot_word_bad_r[dec_slot] != '0;
  assign ways_bad = slot_way_bad_r[dec_slot] != '0;

  // A teardown or an ECC disable wins from its own cycle, before the candidate has seen it
  assign disable_hit = (i_teardown.valid && i_teardown.vi == slot_msg_r[dec_slot].vi) ||
      (teardown_prev_r.valid && teardown_prev_r.vi == slot_msg_r[dec_slot].vi) ||
      (ecc_prev_valid_r && ecc_prev_vi_r == slot_msg_r[dec_slot].vi);

  always_comb begin
    if (!verdict_ok) begin
      outcome = OUT_DISCARD;
    end else if (quiet_r || slot_quiet_r[dec_slot]) begin
      outcome = OUT_QUIET;
    end else if (cand_late_r) begin
      outcome = OUT_HOLD;
    end else if (cand_disabled_r || disable_hit || words_bad || cand_pdid_bad_r) begin
      outcome = OUT_PROT;
    end else if (cand_poisoned_r || ways_bad) begin
      outcome = OUT_POISON;
    end else if (cand_hit_delivered_r) begin
      outcome = OUT_DUP_ACK;
    end else if (cand_hit_pending_r) begin
      outcome = OUT_DUP_DROP;
    end else if (cand_recovering_r || cand_set_full_r) begin
      outcome = OUT_BUSY;
    end else if (cand_full_r) begin
      outcome = OUT_FULL;
    end else begin
      outcome = OUT_ACCEPT;
    end
  end

  // Decisions wait while a register access disables a VI, so one VI is disabled per cycle, and
  // while a context write zeroes pointer words, so the reserved tail has one writer.
  assign needs_answer = outcome inside {OUT_PROT, OUT_POISON, OUT_DUP_ACK, OUT_BUSY, OUT_FULL};
  assign can_decide = have_verdict && (!verdict_ok || cand_ok_r) && !rb_disable_r && !zero_valid;
  assign decide = can_decide && (!needs_answer || ans_room);
  assign accept = decide && outcome == OUT_ACCEPT;
  assign decided_onehot = decide ? (NUM_SLOT'(1) << dec_slot) : '0;

  // Words read for a disabled VI are not trusted and report nothing
  assign words_used = decide && verdict_ok && !quiet_r && !slot_quiet_r[dec_slot] &&
      !cand_late_r && !cand_disabled_r && !disable_hit;
  assign ways_used = words_used && !words_bad && !cand_pdid_bad_r;
  assign ecc_disable = words_used && words_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_disable_r     <= 1'b0;
      rb_corrected_r   <= '0;
      rb_vi_r          <= '0;
      ecc_prev_valid_r <= 1'b0;
      ecc_prev_vi_r    <= '0;
    end else begin
      rb_disable_r     <= rb_uncorrectable;
      rb_corrected_r   <= rb_corrected;
      rb_vi_r          <= rb_vi;
      ecc_prev_valid_r <= rb_disable_r || ecc_disable;
      ecc_prev_vi_r    <= rb_disable_r ? rb_vi_r : slot_msg_r[dec_slot].vi;
    end
  end

  // CANDIDATE STAGE
  // Loads the next packet to decide from committed state. After an accept it waits one
  // cycle, so the next decision sees the new reserved tail and pending entry without
  // forwarding. That spacing is the unit's rate of one packet every two cycles. A head write
  // lands in the load cycle, so it is taken from the write itself.
  logic [    SLOT_W-1:0] next_slot;
  logic                  next_present;
  logic                  next_looked;
  logic [DEDUP_WAYS-1:0] next_taken;
  logic [DEDUP_WAYS-1:0] next_free;
  logic [    SLOT_W-1:0] look_slot_r;
  logic [     PTR_W-1:0] next_head;
  logic [     PTR_W-1:0] next_rtail;
  logic [          31:0] ring_size;
  logic                  ctx_enable;

  assign next_slot = decide ? dec_slot + 1'b1 : dec_slot;
  assign next_present = 32'(undecided_r) > 32'(decide);
  assign next_looked = slot_looked_r[next_slot];
  assign next_taken = slot_held_r[next_slot] | query_ways;
  assign next_free = ~next_taken & (~(~next_taken) + 1'b1);
  assign next_head = (head_evt.valid && head_evt.vi == slot_msg_r[next_slot].vi) ?
      head_evt.value : slot_head_r[next_slot];
  assign next_rtail = slot_rtail_r[next_slot];
  assign ring_size = 32'd1 << slot_ctx_r[next_slot].log2;
  assign ctx_enable = vi_enable[VI_IDX_W'(slot_msg_r[next_slot].vi)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_ok_r <= 1'b0;
      teardown_prev_r <= '0;
    end else begin
      cand_ok_r <= next_present && next_looked && !accept;
      teardown_prev_r <= i_teardown;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_disabled_r <= !ctx_enable || 32'(slot_msg_r[next_slot].vi) >= NUM_VI;
    cand_pdid_bad_r <= slot_ctx_r[next_slot].pdid != slot_pdid_r[next_slot];
    cand_full_r <= (next_rtail - next_head) == ring_size;
    cand_late_r <= (i_time - slot_msg_r[next_slot].arrival) >= TIME_W'(i_cfg.rx_hold);
    cand_recovering_r <= query_recovering;
    cand_hit_delivered_r <= slot_match_r[next_slot] != '0 || query_hit_delivered;
    cand_hit_pending_r <= query_hit_pending;
    cand_set_full_r <= &next_taken;
    cand_poisoned_r <= poison_hit;
    cand_way_r <= '0;
    for (int way = DEDUP_WAYS - 1; way >= 0; way--) begin
      if (next_free[way]) begin
        cand_way_r <= MBX_WAY_W'(way);
      end
    end
    cand_rtail_r <= next_rtail;
  end

  // POINTER UPDATES
  // The rollback yields to an accept for the reserved tail's write port
  assign reserve_evt = '{valid: accept, vi: slot_msg_r[dec_slot].vi, value: cand_rtail_r + 1'b1};
  assign rollback_evt = '{valid: rollback_valid, vi: nack_msg.vi, value: rollback_seq};
  assign publish_evt = '{valid: publish_valid, vi: publish_msg.vi, value: publish_seq + 1'b1};
  assign publish_ready = ans_publish_ready && !zero_valid;
  assign nack_ready = ans_nack_ready && !zero_valid && !accept;

  // SLOT WRITES
  logic release_slot;

  kh_mbx_wr u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_head_take  (head_take),
      .i_head_slot  (rx_ptr_r),
      .i_head_len   ((rx_head.len > 32'd64) ? 7'd64 : rx_head.len[6:0]),
      .i_beat_take  (rx_take),
      .i_beat_slot  (fill_ptr_r),
      .i_beat       (i_rx_flit.data),
      .i_accept     (accept),
      .i_accept_slot(dec_slot),
      .i_accept_tag (alloc_index),
      .i_accept_seq (cand_rtail_r),
      .i_slot_ctx   (slot_ctx_r),
      .i_decided    (used_r - undecided_r),
      .o_release    (release_slot),
      .o_aw_valid   (o_aw_valid),
      .i_aw_ready   (i_aw_ready),
      .o_aw         (o_aw),
      .o_w_valid    (o_w_valid),
      .i_w_ready    (i_w_ready),
      .o_w          (o_w)
  );

  // BUFFER CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_ptr_r <= '0;
      fill_ptr_r <= '0;
      verdict_ptr_r <= '0;
      dec_ptr_r <= '0;
      used_r <= '0;
      undecided_r <= '0;
      in_packet_r <= 1'b0;
      look_slot_r <= '0;
      slot_quiet_r <= '0;
      slot_looked_r <= '0;
      slot_verdict_r <= '0;
      slot_ok_r <= '0;
      lookup_open_r <= '0;
    end else begin
      if (head_take) begin
        rx_ptr_r <= rx_ptr_r + 1'b1;
        fill_ptr_r <= rx_ptr_r;
        look_slot_r <= rx_ptr_r;
        slot_quiet_r[rx_ptr_r] <= clearing;
        slot_looked_r[rx_ptr_r] <= 1'b0;
        slot_verdict_r[rx_ptr_r] <= 1'b0;
      end
      if (rx_take) begin
        in_packet_r <= !i_rx_flit.tail;
      end

      if (ret_valid) begin
        slot_looked_r[look_slot_r] <= 1'b1;
      end

      if (i_verdict_valid) begin
        verdict_ptr_r <= verdict_ptr_r + 1'b1;
        slot_verdict_r[verdict_ptr_r] <= 1'b1;
        slot_ok_r[verdict_ptr_r] <= i_verdict_ok;
      end

      lookup_open_r <= (lookup_open_r & ~decided_onehot) |
          (head_take ? (NUM_SLOT'(1) << rx_ptr_r) : '0);

      if (decide) begin
        dec_ptr_r <= dec_ptr_r + 1'b1;
      end
      used_r <= used_r + SLOT_COUNT_W'(head_take) - SLOT_COUNT_W'(release_slot);
      undecided_r <= undecided_r + SLOT_COUNT_W'(head_take) - SLOT_COUNT_W'(decide);
    end
  end

  // BUFFER DATA
  logic [NUM_SLOT-1:0] fwd_open;

  assign fwd_open = lookup_open_r & ~decided_onehot;

  always_ff @(posedge i_clk) begin
    if (head_take) begin
      slot_msg_r[rx_ptr_r]  <= rx_msg;
      slot_pdid_r[rx_ptr_r] <= rx_head.pdid;
      slot_set_r[rx_ptr_r]  <= rx_set;
    end
    if (ret_valid) begin
      slot_held_r[look_slot_r] <= ret_held;
      slot_match_r[look_slot_r] <= ret_match;
      slot_way_corr_r[look_slot_r] <= ret_corrected;
      slot_way_bad_r[look_slot_r] <= ret_uncorrectable;
      slot_ctx_r[look_slot_r] <= look_ctx;
      slot_head_r[look_slot_r] <= look_head;
      slot_rtail_r[look_slot_r] <= look_rtail;
      slot_word_corr_r[look_slot_r] <= {look_ptr_corrected, look_ctx_corrected};
      slot_word_bad_r[look_slot_r] <= {look_ptr_uncorrectable, look_ctx_uncorrectable};
    end

    // Writes reach the packets of their VI that are still undecided, and replace a bad word
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      if (fwd_valid && fwd_open[slot] && slot_msg_r[slot].vi == fwd_vi) begin
        slot_ctx_r[slot] <= fwd_ctx;
        slot_word_corr_r[slot][0] <= 1'b0;
        slot_word_bad_r[slot][0] <= 1'b0;
      end
      if (head_evt.valid && fwd_open[slot] && slot_msg_r[slot].vi == head_evt.vi) begin
        slot_head_r[slot] <= head_evt.value;
        slot_word_corr_r[slot][1] <= 1'b0;
        slot_word_bad_r[slot][1] <= 1'b0;
      end
      if (rtail_evt.valid && fwd_open[slot] && slot_msg_r[slot].vi == rtail_evt.vi) begin
        slot_rtail_r[slot] <= rtail_evt.value;
        slot_word_corr_r[slot][2] <= 1'b0;
        slot_word_bad_r[slot][2] <= 1'b0;
      end
    end
  end

  // ANSWERS, LOG AND COUNTERS
  kh_mbx_ans u_ans (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_decide       (decide),
      .i_wants_answer (can_decide && needs_answer),
      .i_outcome      (outcome),
      .i_dec_msg      (slot_msg_r[dec_slot]),
      .o_room         (ans_room),
      .o_publish_ready(ans_publish_ready),
      .i_publish_any  (publish_any),
      .i_publish_valid(publish_valid),
      .i_publish_msg  (publish_msg),
      .o_nack_ready   (ans_nack_ready),
      .i_nack_valid   (nack_valid),
      .i_nack_prot    (nack_prot),
      .i_nack_msg     (nack_msg),
      .i_fault_valid  (fault_valid),
      .i_fault_msg    (fault_msg),
      .i_fault_code   (i_b.fault),
      .o_ans_valid    (o_ans_valid),
      .i_ans_ready    (i_ans_ready),
      .o_ans          (o_ans),
      .o_log_valid    (o_log_valid),
      .i_log_ready    (i_log_ready),
      .o_log          (o_log),
      .o_log_lost     (o_log_lost),
      .o_ctr          (o_ctr)
  );

  // QUIET PERIOD
  kh_mbx_quiet u_quiet (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lifetime        (i_cfg.lifetime),
      .i_lifetime_written(i_cfg.lifetime_written),
      .i_clearing        (clearing),
      .o_quiet           (quiet_r)
  );

  assign o_quiet = quiet_r;

  // TEARDOWN
  logic            teardown_active_r;
  logic [VI_W-1:0] teardown_vi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      teardown_active_r <= 1'b0;
      teardown_vi_r <= '0;
    end else if (i_teardown.valid) begin
      teardown_active_r <= 1'b1;
      teardown_vi_r <= i_teardown.vi;
    end else if (!vi_busy) begin
      teardown_active_r <= 1'b0;
    end
  end

  assign o_td_busy = teardown_active_r && vi_busy;

  // ECC
  logic            kill_valid;
  logic [VI_W-1:0] kill_vi;

  assign kill_valid = rb_disable_r || ecc_disable;
  assign kill_vi = rb_disable_r ? rb_vi_r : slot_msg_r[dec_slot].vi;

  kh_mbx_ecc #(
      .NUM_SETS(NUM_SETS)
  ) u_ecc (
      .i_clk                    (i_clk),
      .i_rst_n                  (i_rst_n),
      .i_rb_corrected           (rb_corrected_r),
      .i_rb_uncorrectable       (rb_disable_r),
      .i_rb_vi                  (rb_vi_r),
      .i_dec_words_used         (words_used),
      .i_dec_words_corrected    (slot_word_corr_r[dec_slot]),
      .i_dec_words_uncorrectable(slot_word_bad_r[dec_slot]),
      .i_dec_vi                 (slot_msg_r[dec_slot].vi),
      .i_dec_ways_used          (ways_used),
      .i_dec_ways_corrected     (slot_way_corr_r[dec_slot]),
      .i_dec_ways_uncorrectable (slot_way_bad_r[dec_slot]),
      .i_dec_set                (slot_set_r[dec_slot]),
      .i_merge_corrected        (merge_corrected),
      .i_merge_uncorrectable    (merge_uncorrectable),
      .i_merge_vi               (fwd_vi),
      .o_ecc                    (o_ecc)
  );

  kh_mbx_poison #(
      .NUM_SETS(NUM_SETS)
  ) u_poison (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time        (i_time),
      .i_margin_limit(margin_limit),
      .i_query_set   (slot_set_r[next_slot]),
      .o_query_hit   (poison_hit),
      .i_insert_valid(ways_used && ways_bad),
      .i_insert_set  (slot_set_r[dec_slot]),
      .i_insert_ways (slot_way_bad_r[dec_slot]),
      .i_wr_valid    (publish_valid),
      .i_wr_set      (publish_set),
      .i_wr_way      (publish_way),
      .o_clear_valid (poison_clear_valid),
      .o_clear_set   (poison_clear_set),
      .o_clear_ways  (poison_clear_ways),
      .i_clear_done  (poison_clear_done)
  );

  // SUB-BLOCKS
  kh_mbx_ctx #(
      .NUM_VI(NUM_VI)
  ) u_ctx (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_rb_req             (i_rb_req),
      .i_teardown           (i_teardown),
      .o_look_block         (ctx_block),
      .i_look_valid         (head_take),
      .i_look_vi            (rx_head.dst_vi),
      .o_look_ctx           (look_ctx),
      .o_look_corrected     (look_ctx_corrected),
      .o_look_uncorrectable (look_ctx_uncorrectable),
      .o_fwd_valid          (fwd_valid),
      .o_fwd_vi             (fwd_vi),
      .o_fwd_ctx            (fwd_ctx),
      .o_zero_valid         (zero_valid),
      .o_merge_corrected    (merge_corrected),
      .o_merge_uncorrectable(merge_uncorrectable),
      .i_disable_valid      (kill_valid),
      .i_disable_vi         (kill_vi),
      .o_enable             (vi_enable),
      .o_written            (vi_written)
  );

  kh_mbx_ptr #(
      .NUM_VI(NUM_VI)
  ) u_ptr (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rb_req            (i_rb_req),
      .o_rb_rsp            (o_rb_rsp),
      .i_enable            (vi_enable),
      .i_written           (vi_written),
      .i_zero_valid        (zero_valid),
      .i_zero_vi           (fwd_vi),
      .i_look_valid        (head_take),
      .i_look_vi           (rx_head.dst_vi),
      .o_look_head         (look_head),
      .o_look_rtail        (look_rtail),
      .o_look_corrected    (look_ptr_corrected),
      .o_look_uncorrectable(look_ptr_uncorrectable),
      .o_head_evt          (head_evt),
      .o_rtail_evt         (rtail_evt),
      .i_reserve           (reserve_evt),
      .i_rollback          (rollback_evt),
      .i_publish           (publish_evt),
      .o_rb_corrected      (rb_corrected),
      .o_rb_uncorrectable  (rb_uncorrectable),
      .o_rb_vi             (rb_vi)
  );

  kh_mbx_dedup #(
      .NUM_SETS(NUM_SETS)
  ) u_dedup (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_time              (i_time),
      .i_lifetime          (i_cfg.lifetime),
      .i_rx_hold           (i_cfg.rx_hold),
      .i_lookup_shown      (i_rx_valid && i_rx_flit.head),
      .i_lookup_valid      (head_take),
      .i_lookup_set        (rx_set),
      .i_lookup_key        (rx_msg.key),
      .i_lookup_arrival    (i_rx_arrival),
      .o_ret_valid         (ret_valid),
      .o_ret_held          (ret_held),
      .o_ret_match         (ret_match),
      .o_ret_corrected     (ret_corrected),
      .o_ret_uncorrectable (ret_uncorrectable),
      .i_wr_valid          (publish_valid),
      .i_wr_set            (publish_set),
      .i_wr_way            (publish_way),
      .i_wr_entry          ({1'b1, publish_msg.key, publish_msg.arrival}),
      .i_poison_clear_valid(poison_clear_valid),
      .i_poison_clear_set  (poison_clear_set),
      .i_poison_clear_ways (poison_clear_ways),
      .o_poison_clear_done (poison_clear_done),
      .o_margin_limit      (margin_limit),
      .o_sweep_set         (sweep_set),
      .i_sweep_reserved    (sweep_reserved),
      .o_clearing          (clearing)
  );

  kh_mbx_pend #(
      .NUM_SETS(NUM_SETS),
      .NUM_PEND(NUM_PEND),
      .NUM_SLOT(NUM_SLOT)
  ) u_pend (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc_valid(accept),
      .i_alloc_msg(slot_msg_r[dec_slot]),
      .i_alloc_set(slot_set_r[dec_slot]),
      .i_alloc_way(cand_way_r),
      .i_alloc_seq(cand_rtail_r),
      .o_alloc_index(alloc_index),
      .o_count(pend_count),
      .i_query_key(slot_msg_r[next_slot].key),
      .i_query_set(slot_set_r[next_slot]),
      .i_query_vi(slot_msg_r[next_slot].vi),
      .o_query_hit_pending(query_hit_pending),
      .o_query_hit_delivered(query_hit_delivered),
      .o_query_ways(query_ways),
      .o_query_recovering(query_recovering),
      .i_sweep_set(sweep_set),
      .o_sweep_reserved(sweep_reserved),
      .i_b_valid(i_b_valid),
      .i_b(i_b),
      .o_fault_valid(fault_valid),
      .o_fault_msg(fault_msg),
      .i_publish_ready(publish_ready),
      .o_publish_any(publish_any),
      .o_publish_valid(publish_valid),
      .o_publish_msg(publish_msg),
      .o_publish_set(publish_set),
      .o_publish_way(publish_way),
      .o_publish_seq(publish_seq),
      .i_nack_ready(nack_ready),
      .o_nack_valid(nack_valid),
      .o_nack_msg(nack_msg),
      .o_nack_prot(nack_prot),
      .o_rollback_valid(rollback_valid),
      .o_rollback_seq(rollback_seq),
      .i_teardown(i_teardown),
      .i_kill_valid(kill_valid),
      .i_kill_vi(kill_vi),
      .i_lookups(fwd_open | (head_take ? (NUM_SLOT'(1) << rx_ptr_r) : '0)),
      .i_decided(decided_onehot),
      .i_busy_vi(teardown_vi_r),
      .o_vi_busy(vi_busy)
  );

  // ASSERTIONS
  a_rx_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rx_ready);
  a_rx_ready_held_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_packet_r |-> o_rx_ready);
  a_head_only_between_packets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_valid && o_rx_ready |-> i_rx_flit.head == !in_packet_r);
  a_verdict_for_buffered_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_verdict_valid |-> used_r != '0 && !slot_verdict_r[verdict_ptr_r]);
  a_accepts_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> !accept);
  a_no_accept_on_bad_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !words_bad && !ways_bad);
  a_slot_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      undecided_r <= used_r && 32'(used_r) <= NUM_SLOT);
  a_outputs_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !i_rst_n ||
      (!o_aw_valid && !o_w_valid && !o_ans_valid && !o_log_valid));

endmodule
