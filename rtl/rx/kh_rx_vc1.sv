// VC1 receive: READ_RESP and READ_ERR intake, answer slot reservation, decision and VC1 answers.
module kh_rx_vc1
  import kh_pkg::*;
  import kh_rx_pkg::*;
#(
    parameter int unsigned NUM_RCHUNK = LARGE_NUM_RCHUNK,
    localparam int unsigned IDX_W = $clog2(NUM_RCHUNK)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [TIME_W-1:0] i_time,
    input logic [23:0] i_rx_hold,
    input logic [INC_W-1:0] i_incarnation,
    // VC1 packets from kh_fmt
    input logic i_rx1_valid,
    output logic o_rx1_ready,
    input kh_rx_flit_t i_rx1_flit,
    input logic [TIME_W-1:0] i_rx1_arrival,
    input logic i_rx1_verdict_valid,
    input logic i_rx1_verdict_ok,
    // Only the VI of a teardown pulse is looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input kh_teardown_t i_teardown,
    /* verilator lint_on UNUSEDSIGNAL */
    // Payload flits into the VC1 packet buffer
    output logic o_buf_wr,
    output logic [RX_BUF_ADDR_W-1:0] o_buf_addr,
    output logic [DATA_W-1:0] o_buf_data,
    // Read table check, asked at the head and answered one cycle later
    output logic o_look_valid,
    output logic [31:0] o_look_tag,
    output logic [VA_W-1:0] o_look_va,
    output logic [RX_LEN_W-1:0] o_look_len,
    input logic i_look_match,
    input logic [VI_W-1:0] i_look_vi,
    input logic [ASID_W-1:0] i_look_asid,
    input kh_rx_cover_t i_look_cover,
    // Decision against the read table
    output logic [31:0] o_dec_tag,
    input logic i_dec_open,  // READ_ERR only
    input logic [NUM_RCHUNK-1:0] i_live,
    output logic [RX_NUM_SLOT-1:0][VI_W-1:0] o_slot_vi,  // destination VI of each buffer slot
    output logic [RX_SLOT_W-1:0] o_dec_slot,
    output logic [VI_W-1:0] o_dec_vi,
    input logic i_dec_enable,  // destination VI enabled, cleared by a teardown of this cycle
    output logic o_err_valid,
    output kh_status_e o_err_status,
    output logic o_busy,  // answer, job, log or shared count now
    // Accepted READ_RESP to the write engine, taken whenever valid
    output logic o_job_valid,
    input logic i_job_ready,
    output kh_rx_job_t o_job,
    output kh_answer_t o_job_ans,
    output kh_rx_cover_t o_job_cover,
    input logic i_slot_done,
    input logic [RX_SLOT_W-1:0] i_slot_done_index,
    // READ_RESP answers from the write engine, never while o_busy
    input logic i_done_valid,
    input kh_answer_t i_done_ans,
    // VC1 answers
    output logic o_ans_valid,
    input logic i_ans_ready,
    output kh_answer_t o_ans,
    // Counter pulses and log records of this cycle
    output kh_ctr_vec_t o_ctr,
    output logic o_log_valid,
    output kh_log_rec_t o_log
);

  localparam int unsigned RESV_W = $clog2(RX_ANS1_DEPTH + 1);

  typedef enum logic [2:0] {
    V1_DISCARD,    // bad CRC, unknown opcode, or READ_ERR of another incarnation
    V1_HOLD,
    V1_NO_SLOT,
    V1_WRONG_INC,
    V1_PROT,
    V1_STALE,
    V1_ACCEPT,
    V1_CLOSE       // READ_ERR, closes its chunk if that is open
  } outcome_e;

  // ====================================================================
  // PACKET INTAKE
  // ====================================================================
  logic                       head_take;
  logic       [RX_SLOT_W-1:0] head_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rx_pkt_t                 head_pkt;  // only some head fields are used here
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       dec_valid;
  logic       [RX_SLOT_W-1:0] dec_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rx_pkt_t                 dec_pkt;  // READ_REQ fields and the arrival are not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       dec_ok;
  logic                       dec_late;
  logic                       dec_fire;
  logic                       dec_release;

  kh_rx_intake u_intake (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time           (i_time),
      .i_rx_hold        (i_rx_hold),
      .i_hold           (1'b0),
      .i_valid          (i_rx1_valid),
      .o_ready          (o_rx1_ready),
      .i_flit           (i_rx1_flit),
      .i_arrival        (i_rx1_arrival),
      .i_verdict_valid  (i_rx1_verdict_valid),
      .i_verdict_ok     (i_rx1_verdict_ok),
      .o_head_take      (head_take),
      .o_head_slot      (head_slot),
      .o_head_pkt       (head_pkt),
      .o_buf_wr         (o_buf_wr),
      .o_buf_addr       (o_buf_addr),
      .o_buf_data       (o_buf_data),
      .o_dec_valid      (dec_valid),
      .o_dec_slot       (dec_slot),
      .o_dec_pkt        (dec_pkt),
      .o_dec_ok         (dec_ok),
      .o_dec_late       (dec_late),
      .i_dec_fire       (dec_fire),
      .i_dec_release    (dec_release),
      .i_slot_done      (i_slot_done),
      .i_slot_done_index(i_slot_done_index)
  );

  // ====================================================================
  // CHUNK CHECK
  // ====================================================================
  // The table is read at the head and answers in the next cycle
  logic [VI_W-1:0] slot_vi_r[RX_NUM_SLOT];
  logic [ASID_W-1:0] slot_asid_r[RX_NUM_SLOT];
  kh_rx_cover_t slot_cover_r[RX_NUM_SLOT];
  logic [RX_NUM_SLOT-1:0] slot_match_r;  // matched at the check and open since
  logic [RX_NUM_SLOT-1:0] slot_live;
  logic [RX_NUM_SLOT-1:0] slot_resv_r;  // holds an answer slot
  logic check_r;
  logic [RX_SLOT_W-1:0] check_slot_r;
  logic [RESV_W-1:0] resv_r;  // answer slots reserved or queued
  logic reserve;

  assign reserve = head_take && head_pkt.opcode == OP_READ_RESP && 32'(resv_r) < RX_ANS1_DEPTH;
  assign o_look_valid = head_take && head_pkt.opcode == OP_READ_RESP;
  assign o_look_tag = head_pkt.read_tag;
  assign o_look_va = head_pkt.va;
  assign o_look_len = head_pkt.len;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= 1'b0;
    end else begin
      check_r <= head_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_take) begin
      check_slot_r <= head_slot;
      o_slot_vi[head_slot] <= head_pkt.dst_vi;
    end
    if (check_r) begin
      slot_vi_r[check_slot_r] <= i_look_vi;
      slot_asid_r[check_slot_r] <= i_look_asid;
      slot_cover_r[check_slot_r] <= i_look_cover;
    end
  end

  // The entry of a matched slot is checked every cycle up to the decision, rather than by tag
  // at the decision, to keep the table lookup off the path into the write engine. A closed
  // entry must pass through free before its generation changes, so this gives the same result.
  // A teardown of this cycle is compared with the slot's copy of the entry's VI rather than in
  // the table, which keeps the teardown input off the table's 64 compares on this path.
  always_comb begin
    for (int slot = 0; slot < RX_NUM_SLOT; slot++) begin
      slot_live[slot] = slot_match_r[slot] && i_live[IDX_W'(slot_cover_r[slot].index)]
          && !(i_teardown.valid && i_teardown.vi == slot_vi_r[slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_resv_r  <= '0;
      slot_match_r <= '0;
    end else begin
      slot_match_r <= slot_live;
      if (head_take) begin
        slot_resv_r[head_slot]  <= reserve;
        slot_match_r[head_slot] <= 1'b0;
      end
      if (check_r) begin
        slot_match_r[check_slot_r] <= i_look_match;
      end
    end
  end

  // ====================================================================
  // DECISION
  // ====================================================================
  logic     dec_resv;
  outcome_e outcome;

  assign dec_resv   = slot_resv_r[dec_slot];
  assign o_dec_tag  = dec_pkt.read_tag;
  assign o_dec_vi   = dec_pkt.dst_vi;
  assign o_dec_slot = dec_slot;

  always_comb begin
    if (!dec_ok) begin
      outcome = V1_DISCARD;
    end else if (dec_pkt.opcode == OP_READ_RESP) begin
      if (dec_late) begin
        outcome = V1_HOLD;
      end else if (!dec_resv) begin
        outcome = V1_NO_SLOT;
      end else if (dec_pkt.peer_inc != i_incarnation) begin
        outcome = V1_WRONG_INC;
      end else if (!i_dec_enable) begin
        outcome = V1_PROT;
      end else if (!slot_live[dec_slot]) begin
        outcome = V1_STALE;
      end else begin
        outcome = V1_ACCEPT;
      end
    end else if (dec_pkt.opcode == OP_READ_ERR) begin
      outcome = (dec_pkt.peer_inc == i_incarnation) ? V1_CLOSE : V1_DISCARD;
    end else begin
      outcome = V1_DISCARD;
    end
  end

  // Only an accepted READ_RESP waits, for a write engine entry
  assign dec_fire = dec_valid && (outcome != V1_ACCEPT || i_job_ready);
  assign dec_release = dec_fire && outcome != V1_ACCEPT;
  assign o_busy = dec_fire && outcome inside {V1_HOLD, V1_NO_SLOT, V1_PROT, V1_STALE, V1_ACCEPT};
  assign o_err_valid = dec_fire && outcome == V1_CLOSE && i_dec_open;
  assign o_err_status = kh_status_e'(dec_pkt.nack);

  kh_answer_t dec_ans;

  always_comb begin
    dec_ans = '0;
    dec_ans.nack = outcome != V1_ACCEPT;
    dec_ans.code = (outcome == V1_ACCEPT) ? NACK_NONE
        : ((outcome == V1_PROT) ? NACK_PROT : NACK_STALE);
    dec_ans.dst_node = dec_pkt.src_node;
    dec_ans.dst_vi = dec_pkt.src_vi;
    dec_ans.src_vi = (outcome == V1_ACCEPT) ? slot_vi_r[dec_slot] : dec_pkt.dst_vi;
    dec_ans.path = dec_pkt.path;
    dec_ans.tag = dec_pkt.tag;
    dec_ans.inc = dec_pkt.inc;
  end

  assign o_job_valid = dec_fire && outcome == V1_ACCEPT;
  assign o_job_ans   = dec_ans;
  assign o_job_cover = slot_cover_r[dec_slot];

  always_comb begin
    o_job.vc1 = 1'b1;
    o_job.slot = dec_slot;
    o_job.va = dec_pkt.va;
    o_job.beats = payload_flits(dec_pkt.va[5:0], LEN_W'(dec_pkt.len));
    o_job.end_lane = dec_pkt.va[5:0] + dec_pkt.len[5:0] - 6'd1;
    o_job.asid = slot_asid_r[dec_slot];
  end

  // ====================================================================
  // ANSWER SLOTS
  // ====================================================================
  // A READ_RESP holds one answer slot from its head until its answer leaves
  // the FIFO, or until it ends without an answer. So every push finds room,
  // and VC1 input never waits for VC1 output.
  logic [RESV_W-1:0] ans_count;
  logic ans_push;
  logic ans_pop;
  logic ans_push_ready;
  logic release_slot;
  kh_answer_t ans_in;

  logic dec_push;

  assign dec_push = dec_fire && outcome inside {V1_PROT, V1_STALE};
  assign ans_push = dec_push || i_done_valid;
  assign ans_in = dec_push ? dec_ans : i_done_ans;
  assign ans_pop = o_ans_valid && i_ans_ready;
  assign release_slot = dec_fire && dec_resv && outcome inside {V1_DISCARD, V1_HOLD, V1_WRONG_INC};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_r <= '0;
    end else begin
      resv_r <= resv_r + RESV_W'(reserve) - RESV_W'(ans_pop) - RESV_W'(release_slot);
    end
  end

  kh_fifo #(
      .WIDTH($bits(kh_answer_t)),
      .DEPTH(RX_ANS1_DEPTH)
  ) u_ans (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ans_push),
      .o_ready(ans_push_ready),
      .i_data (ans_in),
      .o_valid(o_ans_valid),
      .i_ready(i_ans_ready),
      .o_data (o_ans),
      .o_count(ans_count)
  );

  // ====================================================================
  // COUNTERS AND LOG
  // ====================================================================
  always_comb begin
    o_ctr = '0;
    if (dec_fire) begin
      o_ctr[CTR_RX_HOLD_DROP] = outcome == V1_HOLD;
      o_ctr[CTR_RESP_NO_ACK_SLOT] = outcome == V1_NO_SLOT;
      o_ctr[CTR_READ_STALE] = outcome inside {V1_WRONG_INC, V1_STALE};
      o_ctr[CTR_NACK_PROT_TX] = outcome == V1_PROT;
    end
  end

  always_comb begin
    o_log_valid = dec_fire && outcome inside {V1_HOLD, V1_NO_SLOT, V1_PROT};
    o_log = '0;
    o_log.kind = (outcome == V1_PROT) ? LOG_NACK_SENT : LOG_RX_DROP;
    o_log.vi = dec_pkt.dst_vi;
    o_log.node = dec_pkt.src_node;
    o_log.tag = dec_pkt.tag;
    case (outcome)
      V1_HOLD: o_log.code = 8'(CTR_RX_HOLD_DROP);
      V1_NO_SLOT: o_log.code = 8'(CTR_RESP_NO_ACK_SLOT);
      default: o_log.code = 8'(NACK_PROT);
    endcase
  end

  // ====================================================================
  // ASSERTIONS
  // ====================================================================
  a_checked_before_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_valid |-> !(check_r && check_slot_r == dec_slot));
  a_slot_vi :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_valid |-> o_slot_vi[dec_slot] == dec_pkt.dst_vi);
  a_live_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_valid && dec_pkt.opcode == OP_READ_RESP && slot_live[dec_slot] |-> i_dec_open);
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dec_push && i_done_valid));
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ans_push |-> ans_push_ready);
  a_resv_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(resv_r) <= RX_ANS1_DEPTH && 32'(ans_count) <= 32'(resv_r));
  a_ans_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ans_valid && !i_ans_ready |=> o_ans_valid && $stable(
      o_ans
  ));

endmodule
