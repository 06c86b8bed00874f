// Mailbox answers, fault log records and event counters.
module kh_mbx_ans
  import kh_pkg::*;
  import kh_mbx_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    // Decision
    input  logic            i_decide,
    input  logic            i_wants_answer,   // a decision waits for room
    input  kh_mbx_outcome_e i_outcome,
    input  kh_mbx_msg_t     i_dec_msg,
    output logic            o_room,
    // Publication and rollback
    output logic            o_publish_ready,
    input  logic            i_publish_any,
    input  logic            i_publish_valid,
    input  kh_mbx_msg_t     i_publish_msg,
    output logic            o_nack_ready,
    input  logic            i_nack_valid,
    input  logic            i_nack_prot,
    input  kh_mbx_msg_t     i_nack_msg,
    // Faulted slot writes
    input  logic            i_fault_valid,
    // The log record takes the key, VI and attempt of the faulting message
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_mbx_msg_t     i_fault_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kh_mem_fault_e   i_fault_code,
    // Ports
    output logic            o_ans_valid,
    input  logic            i_ans_ready,
    output kh_answer_t      o_ans,
    output logic            o_log_valid,
    input  logic            i_log_ready,
    output kh_log_rec_t     o_log,
    output logic            o_log_lost,
    output kh_ctr_vec_t     o_ctr
);

  localparam int unsigned ANS_W = $bits(kh_answer_t);
  localparam int unsigned LOG_W = $bits(kh_log_rec_t);
  localparam int unsigned FIFO_DEPTH = 4;

  // ANSWERS
  // Decision answers go first, then publication ACKs, then rollback NACKs
  logic                                  needs_answer;
  logic                                  ans_push;
  kh_answer_t                            ans_push_data;
  kh_answer_t                            ans_pop_data;
  // FIFO fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(FIFO_DEPTH+1)-1:0] ans_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign needs_answer = i_outcome inside {OUT_PROT, OUT_POISON, OUT_DUP_ACK, OUT_BUSY, OUT_FULL};
  assign o_publish_ready = o_room && !i_wants_answer;
  assign o_nack_ready = o_room && !i_wants_answer && !i_publish_any;

  always_comb begin
    ans_push = 1'b0;
    ans_push_data = '0;
    if (i_decide && needs_answer) begin
      ans_push = 1'b1;
      unique case (i_outcome)
        OUT_PROT: ans_push_data = mbx_answer(i_dec_msg, 1'b1, NACK_PROT);
        OUT_POISON, OUT_BUSY: ans_push_data = mbx_answer(i_dec_msg, 1'b1, NACK_BUSY);
        OUT_FULL: ans_push_data = mbx_answer(i_dec_msg, 1'b1, NACK_FULL);
        default: ans_push_data = mbx_answer(i_dec_msg, 1'b0, NACK_NONE);
      endcase
    end else if (i_publish_valid) begin
      ans_push = 1'b1;
      ans_push_data = mbx_answer(i_publish_msg, 1'b0, NACK_NONE);
    end else if (i_nack_valid) begin
      ans_push = 1'b1;
      ans_push_data = mbx_answer(i_nack_msg, 1'b1, i_nack_prot ? NACK_PROT : NACK_FAULT);
    end
  end

  kh_fifo #(
      .WIDTH(ANS_W),
      .DEPTH(FIFO_DEPTH)
  ) u_ans_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ans_push),
      .o_ready(o_room),
      .i_data (ans_push_data),
      .o_valid(o_ans_valid),
      .i_ready(i_ans_ready),
      .o_data (ans_pop_data),
      .o_count(ans_count)
  );

  assign o_ans = ans_pop_data;

  // ERROR LOG
  logic                                   log_in_ready;
  kh_log_rec_t                            log_push_data;
  // FIFO fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(FIFO_DEPTH+1)-1:0] log_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [               LOG_W-1:0] log_pop_data;

  always_comb begin
    log_push_data.kind = LOG_MBX_FAULT;
    log_push_data.vi   = i_fault_msg.vi;
    log_push_data.node = i_fault_msg.key.src_node;
    log_push_data.tag  = {i_fault_msg.attempt, i_fault_msg.key.gen, i_fault_msg.key.index};
    log_push_data.code = 8'(i_fault_code);
  end

  kh_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(FIFO_DEPTH)
  ) u_log_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_fault_valid),
      .o_ready(log_in_ready),
      .i_data (log_push_data),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (log_pop_data),
      .o_count(log_count)
  );

  assign o_log = kh_log_rec_t'(log_pop_data);

  // COUNTERS
  logic counted;

  assign counted = i_decide && i_outcome != OUT_DISCARD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctr <= '0;
      o_log_lost <= 1'b0;
    end else begin
      o_ctr <= '0;
      o_ctr[CTR_MBX_RX] <= counted;
      o_ctr[CTR_MBX_QUIET_DROP] <= counted && i_outcome == OUT_QUIET;
      o_ctr[CTR_MBX_HOLD_DROP] <= counted && i_outcome == OUT_HOLD;
      o_ctr[CTR_MBX_NACK_PROT] <= (counted && i_outcome == OUT_PROT) ||
          (i_nack_valid && i_nack_prot);
      o_ctr[CTR_MBX_DUP] <= counted && i_outcome inside {OUT_DUP_ACK, OUT_DUP_DROP};
      o_ctr[CTR_MBX_NACK_BUSY] <= counted && i_outcome inside {OUT_BUSY, OUT_POISON};
      o_ctr[CTR_MBX_NACK_FULL] <= counted && i_outcome == OUT_FULL;
      o_ctr[CTR_MBX_DELIVERED] <= i_publish_valid;
      o_ctr[CTR_MBX_NACK_FAULT] <= i_nack_valid && !i_nack_prot;
      o_log_lost <= i_fault_valid && !log_in_ready;
    end
  end

  // ASSERTIONS
  a_answer_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ans_push |-> o_room);
  a_one_answer_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_publish_valid && i_nack_valid));

endmodule
