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
  localparam int unsigned BASE_W = VA_W - 6;
  localparam int unsigned ANS_W = $bits(kh_answer_t);
  localparam int unsigned LOG_W = $bits(kh_log_rec_t);

  typedef enum logic [3:0] {
    OUT_DISCARD,
    OUT_QUIET,
    OUT_HOLD,
    OUT_PROT,
    OUT_DUP_ACK,
    OUT_DUP_DROP,
    OUT_BUSY,
    OUT_FULL,
    OUT_ACCEPT
  } kh_mbx_outcome_e;

  // PACKET BUFFER
  kh_mbx_msg_t slot_msg_r[NUM_SLOT];
  logic [PDID_W-1:0] slot_pdid_r[NUM_SLOT];
  logic [SET_W-1:0] slot_set_r[NUM_SLOT];
  logic [6:0] slot_len_r[NUM_SLOT];
  logic [DATA_W-1:0] slot_payload_r[NUM_SLOT];
  logic [DEDUP_WAYS-1:0] slot_held_r[NUM_SLOT];
  logic [DEDUP_WAYS-1:0] slot_match_r[NUM_SLOT];
  logic [PEND_W-1:0] slot_pend_r[NUM_SLOT];
  logic [31:0] slot_seq_r[NUM_SLOT];
  kh_mbx_ctx_t slot_ctx_r[NUM_SLOT];  // context of the VI, read at the head flit
  logic [BASE_W-1:0] slot_line_r[NUM_SLOT];  // slot address, 64-byte units

  logic [NUM_SLOT-1:0] slot_quiet_r;  // looked up while the table was clearing
  logic [NUM_SLOT-1:0] slot_looked_r;
  logic [NUM_SLOT-1:0] slot_verdict_r;
  logic [NUM_SLOT-1:0] slot_ok_r;
  logic [NUM_SLOT-1:0] slot_accept_r;
  logic [NUM_SLOT-1:0] slot_addr_ok_r;
  logic [NUM_SLOT-1:0] slot_aw_done_r;
  logic [NUM_SLOT-1:0] slot_w_done_r;
  logic [NUM_SLOT-1:0] lookup_open_r;  // lookup issued, decision not yet made

  logic [SLOT_W-1:0] rx_ptr_r;
  logic [SLOT_W-1:0] fill_ptr_r;
  logic [SLOT_W-1:0] verdict_ptr_r;
  logic [SLOT_W-1:0] dec_ptr_r;
  logic [SLOT_W-1:0] out_ptr_r;
  logic [SLOT_COUNT_W-1:0] used_r;
  logic [SLOT_COUNT_W-1:0] undecided_r;
  logic in_packet_r;

  // Sub-block wires
  logic ctx_block;
  kh_mbx_ctx_t look_ctx;
  logic fwd_valid;
  logic [VI_W-1:0] fwd_vi;
  kh_mbx_ctx_t fwd_ctx;
  logic ctx_enable;
  logic [31:0] ctx_head;
  logic [31:0] ctx_rtail;

  logic ret_valid;
  logic [DEDUP_WAYS-1:0] ret_held;
  logic [DEDUP_WAYS-1:0] ret_match;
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
  // The log record takes the key, VI and attempt of the faulting message
  /* verilator lint_off UNUSEDSIGNAL */
  kh_mbx_msg_t fault_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic publish_ready;
  logic publish_any;
  logic publish_valid;
  kh_mbx_msg_t publish_msg;
  logic [SET_W-1:0] publish_set;
  logic [MBX_WAY_W-1:0] publish_way;
  logic nack_ready;
  logic nack_valid;
  kh_mbx_msg_t nack_msg;
  logic rollback_valid;
  logic vi_busy;

  // RX INTAKE
  // kh_fmt has checked the remaining head fields
  /* verilator lint_off UNUSEDSIGNAL */
  kh_head_t rx_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rx_take;
  logic head_take;
  logic [SET_W-1:0] rx_set;
  kh_mbx_msg_t rx_msg;
  logic [DATA_W-1:0] rx_byte_mask;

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

  // Pad bytes past the length go out as zeros
  always_comb begin
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      rx_byte_mask[byte_index*8+:8] = {8{32'(byte_index) < 32'(slot_len_r[fill_ptr_r])}};
    end
  end

  // DECISION
  logic            [   SLOT_W-1:0] dec_slot;
  logic                            have_undecided;
  logic                            have_verdict;
  logic                            verdict_ok;
  logic                            cand_ok_r;
  logic                            cand_prot_r;
  logic                            cand_full_r;
  logic                            cand_late_r;
  logic                            cand_recovering_r;
  logic                            cand_hit_delivered_r;
  logic                            cand_hit_pending_r;
  logic                            cand_set_full_r;
  logic            [MBX_WAY_W-1:0] cand_way_r;
  logic            [         31:0] cand_rtail_r;
  kh_teardown_t                    teardown_prev_r;
  logic                            teardown_hit;
  logic                            quiet_r;
  kh_mbx_outcome_e                 outcome;
  logic                            needs_answer;
  logic                            can_decide;
  logic                            decide;
  logic                            accept;
  logic            [ NUM_SLOT-1:0] decided_onehot;
  logic                            ans_in_ready;

  assign dec_slot = dec_ptr_r;
  assign have_undecided = undecided_r != '0;
  assign have_verdict = have_undecided && (slot_verdict_r[dec_slot] ||
      (i_verdict_valid && verdict_ptr_r == dec_slot));
  assign verdict_ok = slot_verdict_r[dec_slot] ? slot_ok_r[dec_slot] : i_verdict_ok;

  // Teardown wins from its own cycle, before the context copy has seen it
  assign teardown_hit = (i_teardown.valid && i_teardown.vi == slot_msg_r[dec_slot].vi) ||
      (teardown_prev_r.valid && teardown_prev_r.vi == slot_msg_r[dec_slot].vi);

  always_comb begin
    if (!verdict_ok) begin
      outcome = OUT_DISCARD;
    end else if (quiet_r || slot_quiet_r[dec_slot]) begin
      outcome = OUT_QUIET;
    end else if (cand_late_r) begin
      outcome = OUT_HOLD;
    end else if (cand_prot_r || teardown_hit) begin
      outcome = OUT_PROT;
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

  assign needs_answer = outcome inside {OUT_PROT, OUT_DUP_ACK, OUT_BUSY, OUT_FULL};
  assign can_decide = have_verdict && (!verdict_ok || cand_ok_r);
  assign decide = can_decide && (!needs_answer || ans_in_ready);
  assign accept = decide && outcome == OUT_ACCEPT;
  assign decided_onehot = decide ? (NUM_SLOT'(1) << dec_slot) : '0;

  // CANDIDATE STAGE
  // Loads the next packet to decide from committed state. After an accept it waits one
  // cycle, so the next decision sees the new reserved tail and pending entry without
  // forwarding. That spacing is the unit's rate of one packet every two cycles.
  logic [    SLOT_W-1:0] next_slot;
  logic                  next_present;
  logic                  next_looked;
  logic [DEDUP_WAYS-1:0] next_held;
  logic [DEDUP_WAYS-1:0] next_match;
  logic [DEDUP_WAYS-1:0] next_taken;
  logic [DEDUP_WAYS-1:0] next_free;
  logic [    SLOT_W-1:0] look_slot_r;
  logic [    PDID_W-1:0] next_pdid;
  logic [           4:0] next_log2;
  logic [          31:0] ring_size;

  assign next_slot = decide ? dec_slot + 1'b1 : dec_slot;
  assign next_present = 32'(undecided_r) > 32'(decide);
  assign next_looked = slot_looked_r[next_slot] || (ret_valid && look_slot_r == next_slot);
  assign next_held = slot_looked_r[next_slot] ? slot_held_r[next_slot] : ret_held;
  assign next_match = slot_looked_r[next_slot] ? slot_match_r[next_slot] : ret_match;
  assign next_taken = next_held | query_ways;
  assign next_free = ~next_taken & (~(~next_taken) + 1'b1);
  assign next_pdid = slot_looked_r[next_slot] ? slot_ctx_r[next_slot].pdid : look_ctx.pdid;
  assign next_log2 = slot_looked_r[next_slot] ? slot_ctx_r[next_slot].log2 : look_ctx.log2;
  assign ring_size = 32'd1 << next_log2;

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
    cand_prot_r <= !ctx_enable || next_pdid != slot_pdid_r[next_slot] ||
        32'(slot_msg_r[next_slot].vi) >= NUM_VI;
    cand_full_r <= (ctx_rtail - ctx_head) == ring_size;
    cand_late_r <= (i_time - slot_msg_r[next_slot].arrival) >= TIME_W'(i_cfg.rx_hold);
    cand_recovering_r <= query_recovering;
    cand_hit_delivered_r <= next_match != '0 || query_hit_delivered;
    cand_hit_pending_r <= query_hit_pending;
    cand_set_full_r <= &next_taken;
    cand_way_r <= '0;
    for (int way = DEDUP_WAYS - 1; way >= 0; way--) begin
      if (next_free[way]) begin
        cand_way_r <= MBX_WAY_W'(way);
      end
    end
    cand_rtail_r <= ctx_rtail;
  end

  // SLOT ADDRESS STAGE
  logic              addr_valid_r;
  logic [SLOT_W-1:0] addr_slot_r;
  logic [      31:0] slot_index;

  assign slot_index = slot_seq_r[addr_slot_r] & ((32'd1 << slot_ctx_r[addr_slot_r].log2) - 32'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_valid_r <= 1'b0;
      addr_slot_r  <= '0;
    end else begin
      addr_valid_r <= accept;
      addr_slot_r  <= dec_slot;
    end
  end

  // WRITE OUT
  logic [SLOT_W-1:0] out_slot;
  logic              out_have;
  logic              out_accept;
  logic              aw_fire;
  logic              w_fire;
  logic              release_slot;

  assign out_slot = out_ptr_r;
  assign out_have = used_r != undecided_r;
  assign out_accept = out_have && slot_accept_r[out_slot];
  assign o_aw_valid = out_accept && slot_addr_ok_r[out_slot] && !slot_aw_done_r[out_slot];
  assign o_w_valid = out_accept && slot_addr_ok_r[out_slot] && !slot_w_done_r[out_slot];
  assign aw_fire = o_aw_valid && i_aw_ready;
  assign w_fire = o_w_valid && i_w_ready;
  assign release_slot = out_have && (!slot_accept_r[out_slot] ||
      ((slot_aw_done_r[out_slot] || aw_fire) && (slot_w_done_r[out_slot] || w_fire)));

  always_comb begin
    o_aw = '0;
    o_aw.addr = {slot_line_r[out_slot], 6'b0};
    o_aw.len = '0;
    o_aw.asid = slot_ctx_r[out_slot].asid;
    o_aw.tag = MEM_CLIENT_TAG_W'(slot_pend_r[out_slot]);
    o_w.data = slot_payload_r[out_slot];
    o_w.strb = '1;
    o_w.last = 1'b1;
  end

  // BUFFER CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_ptr_r <= '0;
      fill_ptr_r <= '0;
      verdict_ptr_r <= '0;
      dec_ptr_r <= '0;
      out_ptr_r <= '0;
      used_r <= '0;
      undecided_r <= '0;
      in_packet_r <= 1'b0;
      look_slot_r <= '0;
      slot_quiet_r <= '0;
      slot_looked_r <= '0;
      slot_verdict_r <= '0;
      slot_ok_r <= '0;
      slot_accept_r <= '0;
      slot_addr_ok_r <= '0;
      slot_aw_done_r <= '0;
      slot_w_done_r <= '0;
      lookup_open_r <= '0;
    end else begin
      if (head_take) begin
        rx_ptr_r <= rx_ptr_r + 1'b1;
        fill_ptr_r <= rx_ptr_r;
        look_slot_r <= rx_ptr_r;
        slot_quiet_r[rx_ptr_r] <= clearing;
        slot_looked_r[rx_ptr_r] <= 1'b0;
        slot_verdict_r[rx_ptr_r] <= 1'b0;
        slot_accept_r[rx_ptr_r] <= 1'b0;
        slot_addr_ok_r[rx_ptr_r] <= 1'b0;
        slot_aw_done_r[rx_ptr_r] <= 1'b0;
        slot_w_done_r[rx_ptr_r] <= 1'b0;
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
      if (accept) begin
        slot_accept_r[dec_slot] <= 1'b1;
      end
      if (addr_valid_r) begin
        slot_addr_ok_r[addr_slot_r] <= 1'b1;
      end
      if (aw_fire) begin
        slot_aw_done_r[out_slot] <= 1'b1;
      end
      if (w_fire) begin
        slot_w_done_r[out_slot] <= 1'b1;
      end
      if (release_slot) begin
        out_ptr_r <= out_ptr_r + 1'b1;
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
      slot_msg_r[rx_ptr_r] <= rx_msg;
      slot_pdid_r[rx_ptr_r] <= rx_head.pdid;
      slot_set_r[rx_ptr_r] <= rx_set;
      slot_len_r[rx_ptr_r] <= (rx_head.len > 32'd64) ? 7'd64 : rx_head.len[6:0];
      slot_payload_r[rx_ptr_r] <= '0;
    end else if (rx_take) begin
      slot_payload_r[fill_ptr_r] <= i_rx_flit.data & rx_byte_mask;
    end
    if (ret_valid) begin
      slot_held_r[look_slot_r]  <= ret_held;
      slot_match_r[look_slot_r] <= ret_match;
      slot_ctx_r[look_slot_r]   <= look_ctx;
    end
    // A context write reaches the packets of its VI that are still undecided
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      if (fwd_valid && fwd_open[slot] && slot_msg_r[slot].vi == fwd_vi) begin
        slot_ctx_r[slot] <= fwd_ctx;
      end
    end
    if (accept) begin
      slot_pend_r[dec_slot] <= alloc_index;
      slot_seq_r[dec_slot]  <= cand_rtail_r;
    end
    if (addr_valid_r) begin
      slot_line_r[addr_slot_r] <= slot_ctx_r[addr_slot_r].base + BASE_W'(slot_index);
    end
  end

  // ANSWERS
  logic                         decision_wants_answer;
  logic                         ans_push;
  kh_answer_t                   ans_push_data;
  kh_answer_t                   ans_pop_data;
  // FIFO fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(4+1)-1:0] ans_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign decision_wants_answer = can_decide && needs_answer;
  assign publish_ready = ans_in_ready && !decision_wants_answer;
  assign nack_ready = ans_in_ready && !decision_wants_answer && !publish_any;

  always_comb begin
    ans_push = 1'b0;
    ans_push_data = '0;
    if (decide && needs_answer) begin
      ans_push = 1'b1;
      unique case (outcome)
        OUT_PROT: ans_push_data = mbx_answer(slot_msg_r[dec_slot], 1'b1, NACK_PROT);
        OUT_BUSY: ans_push_data = mbx_answer(slot_msg_r[dec_slot], 1'b1, NACK_BUSY);
        OUT_FULL: ans_push_data = mbx_answer(slot_msg_r[dec_slot], 1'b1, NACK_FULL);
        default:  ans_push_data = mbx_answer(slot_msg_r[dec_slot], 1'b0, NACK_NONE);
      endcase
    end else if (publish_valid) begin
      ans_push = 1'b1;
      ans_push_data = mbx_answer(publish_msg, 1'b0, NACK_NONE);
    end else if (nack_valid) begin
      ans_push = 1'b1;
      ans_push_data = mbx_answer(nack_msg, 1'b1, NACK_FAULT);
    end
  end

  kh_fifo #(
      .WIDTH(ANS_W),
      .DEPTH(4)
  ) u_ans_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ans_push),
      .o_ready(ans_in_ready),
      .i_data (ans_push_data),
      .o_valid(o_ans_valid),
      .i_ready(i_ans_ready),
      .o_data (ans_pop_data),
      .o_count(ans_count)
  );

  assign o_ans = ans_pop_data;

  // QUIET PERIOD
  typedef enum logic [1:0] {
    QUIET_WAIT,
    QUIET_COUNT,
    QUIET_DONE
  } kh_quiet_e;

  kh_quiet_e              quiet_state_r;
  logic      [TIME_W-1:0] quiet_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_state_r <= QUIET_WAIT;
      quiet_left_r  <= '0;
      quiet_r       <= 1'b1;
    end else begin
      unique case (quiet_state_r)
        QUIET_WAIT: begin
          if (i_cfg.lifetime_written) begin
            quiet_state_r <= (i_cfg.lifetime == '0) ? QUIET_DONE : QUIET_COUNT;
            quiet_left_r  <= i_cfg.lifetime;
          end
        end
        QUIET_COUNT: begin
          quiet_left_r <= quiet_left_r - 1'b1;
          if (quiet_left_r == TIME_W'(1)) begin
            quiet_state_r <= QUIET_DONE;
          end
        end
        default: ;
      endcase
      quiet_r <= clearing || quiet_state_r != QUIET_DONE;
    end
  end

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

  // ERROR LOG
  logic                          log_in_ready;
  kh_log_rec_t                   log_push_data;
  // FIFO fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(4+1)-1:0] log_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      LOG_W-1:0] log_pop_data;

  always_comb begin
    log_push_data.kind = LOG_MBX_FAULT;
    log_push_data.vi   = fault_msg.vi;
    log_push_data.node = fault_msg.key.src_node;
    log_push_data.tag  = {fault_msg.attempt, fault_msg.key.gen, fault_msg.key.index};
    log_push_data.code = 8'(i_b.fault);
  end

  kh_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(4)
  ) u_log_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fault_valid),
      .o_ready(log_in_ready),
      .i_data (log_push_data),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (log_pop_data),
      .o_count(log_count)
  );

  assign o_log = kh_log_rec_t'(log_pop_data);

  // COUNTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctr <= '0;
      o_log_lost <= 1'b0;
    end else begin
      o_ctr <= '0;
      o_ctr[CTR_MBX_RX] <= decide && verdict_ok;
      o_ctr[CTR_MBX_QUIET_DROP] <= decide && outcome == OUT_QUIET;
      o_ctr[CTR_MBX_HOLD_DROP] <= decide && outcome == OUT_HOLD;
      o_ctr[CTR_MBX_NACK_PROT] <= decide && outcome == OUT_PROT;
      o_ctr[CTR_MBX_DUP] <= decide && outcome inside {OUT_DUP_ACK, OUT_DUP_DROP};
      o_ctr[CTR_MBX_NACK_BUSY] <= decide && outcome == OUT_BUSY;
      o_ctr[CTR_MBX_NACK_FULL] <= decide && outcome == OUT_FULL;
      o_ctr[CTR_MBX_DELIVERED] <= publish_valid;
      o_ctr[CTR_MBX_NACK_FAULT] <= nack_valid;
      o_log_lost <= fault_valid && !log_in_ready;
    end
  end

  // SUB-BLOCKS
  kh_mbx_ctx #(
      .NUM_VI(NUM_VI)
  ) u_ctx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rb_req        (i_rb_req),
      .o_rb_rsp        (o_rb_rsp),
      .i_teardown      (i_teardown),
      .o_look_block    (ctx_block),
      .i_look_valid    (head_take),
      .i_look_vi       (rx_head.dst_vi),
      .o_look_ctx      (look_ctx),
      .o_fwd_valid     (fwd_valid),
      .o_fwd_vi        (fwd_vi),
      .o_fwd_ctx       (fwd_ctx),
      .i_rd_vi         (slot_msg_r[next_slot].vi),
      .o_rd_enable     (ctx_enable),
      .o_rd_head       (ctx_head),
      .o_rd_rtail      (ctx_rtail),
      .i_reserve_valid (accept),
      .i_reserve_vi    (slot_msg_r[dec_slot].vi),
      .i_publish_valid (publish_valid),
      .i_publish_vi    (publish_msg.vi),
      .i_rollback_valid(rollback_valid),
      .i_rollback_vi   (nack_msg.vi)
  );

  kh_mbx_dedup #(
      .NUM_SETS(NUM_SETS)
  ) u_dedup (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_time          (i_time),
      .i_lifetime      (i_cfg.lifetime),
      .i_rx_hold       (i_cfg.rx_hold),
      .i_lookup_valid  (head_take),
      .i_lookup_set    (rx_set),
      .i_lookup_key    (rx_msg.key),
      .i_lookup_arrival(i_rx_arrival),
      .o_ret_valid     (ret_valid),
      .o_ret_held      (ret_held),
      .o_ret_match     (ret_match),
      .i_wr_valid      (publish_valid),
      .i_wr_set        (publish_set),
      .i_wr_way        (publish_way),
      .i_wr_entry      ({1'b1, publish_msg.key, publish_msg.arrival}),
      .o_sweep_set     (sweep_set),
      .i_sweep_reserved(sweep_reserved),
      .o_clearing      (clearing)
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
      .i_nack_ready(nack_ready),
      .o_nack_valid(nack_valid),
      .o_nack_msg(nack_msg),
      .o_rollback_valid(rollback_valid),
      .i_lookups((lookup_open_r & ~decided_onehot) | (head_take ? (NUM_SLOT'(1) << rx_ptr_r) : '0)),
      .i_decided(decided_onehot),
      .i_busy_vi(teardown_vi_r),
      .o_vi_busy(vi_busy)
  );

  // ECC (not yet built)
  assign o_ecc = '0;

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
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));
  a_slot_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      undecided_r <= used_r && 32'(used_r) <= NUM_SLOT);
  a_outputs_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !i_rst_n ||
      (!o_aw_valid && !o_w_valid && !o_ans_valid && !o_log_valid));

endmodule
