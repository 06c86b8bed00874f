// Receive engine: WRITE and READ_REQ on VC0, READ_RESP and READ_ERR on VC1, writes, answers, read table.
module kh_rx
  import kh_pkg::*;
  import kh_rx_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI,
    parameter int unsigned NUM_RCHUNK = LARGE_NUM_RCHUNK
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  kh_rb_req_t                   i_rb_req,
    output kh_rb_rsp_t                   o_rb_rsp,
    // Only RX_HOLD, INCARNATION and READ_TIMEOUT are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_cfg_t                      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [TIME_W-1:0] i_time,
    input  kh_teardown_t                 i_teardown,
    output logic                         o_td_busy,
    output kh_ctr_vec_t                  o_ctr,
    output logic                         o_log_valid,
    input  logic                         i_log_ready,
    output kh_log_rec_t                  o_log,
    output logic                         o_log_lost,
    // VC0 packets from kh_fmt
    input  logic                         i_rx0_valid,
    output logic                         o_rx0_ready,
    input  kh_rx_flit_t                  i_rx0_flit,
    input  logic            [TIME_W-1:0] i_rx0_arrival,
    input  logic                         i_rx0_verdict_valid,
    input  logic                         i_rx0_verdict_ok,
    // VC1 packets from kh_fmt
    input  logic                         i_rx1_valid,
    output logic                         o_rx1_ready,
    input  kh_rx_flit_t                  i_rx1_flit,
    input  logic            [TIME_W-1:0] i_rx1_arrival,
    input  logic                         i_rx1_verdict_valid,
    input  logic                         i_rx1_verdict_ok,
    // Served read jobs to kh_tx
    output logic                         o_job_valid,
    input  logic                         i_job_ready,
    output kh_served_job_t               o_job,
    // Read table offers and opens with kh_tx
    output logic                         o_chunk_valid,
    input  logic                         i_chunk_ready,
    output kh_chunk_offer_t              o_chunk,
    input  logic                         i_open_valid,
    output logic                         o_open_ready,
    input  kh_chunk_open_t               i_open,
    // Closed read chunks to kh_rel
    output logic                         o_chunk_done_valid,
    input  logic                         i_chunk_done_ready,
    output kh_msg_done_t                 o_chunk_done,
    // Chunks of failed READ_REQs from kh_rel
    input  logic                         i_chunk_abort_valid,
    output logic                         o_chunk_abort_ready,
    input  kh_chunk_abort_t              i_chunk_abort,
    // Answers to kh_fmt
    output logic                         o_ans_valid,
    input  logic                         i_ans_ready,
    output kh_answer_t                   o_ans,
    // Receive writes to kh_axi_m
    output logic                         o_aw_valid,
    input  logic                         i_aw_ready,
    output kh_mem_req_t                  o_aw,
    output logic                         o_aw_full,
    output logic                         o_w_valid,
    input  logic                         i_w_ready,
    output kh_mem_wbeat_t                o_w,
    input  logic                         i_b_valid,
    input  kh_mem_bresp_t                i_b,

    // ECC REPORT
    output kh_ecc_rpt_t o_ecc
);

  localparam int unsigned ANS_DEPTH = 4;
  localparam int unsigned LOG_DEPTH = 4;

  typedef enum logic [2:0] {
    OUT_DISCARD,  // bad CRC or an opcode this unit does not serve
    OUT_HOLD,
    OUT_PROT,
    OUT_BUSY,
    OUT_SERVE,    // READ_REQ handed to kh_tx and ACKed
    OUT_ACCEPT
  } outcome_e;

  assign o_rb_rsp = '0;

  // ====================================================================
  // PACKET INTAKE
  // ====================================================================
  logic                           ctx_hold;
  logic                           head_take;
  logic       [    RX_SLOT_W-1:0] head_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rx_pkt_t                     head_pkt;  // only some head fields are used here
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           buf_wr;
  logic       [RX_BUF_ADDR_W-1:0] buf_addr;
  logic       [       DATA_W-1:0] buf_data;
  logic                           dec_valid;
  logic       [    RX_SLOT_W-1:0] dec_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rx_pkt_t                     dec_pkt;  // the arrival is judged in the intake
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           dec_ok;
  logic                           dec_late;
  logic                           dec_fire;
  logic                           dec_release;
  logic                           slot_done;
  logic                           slot_done_vc1;
  logic       [    RX_SLOT_W-1:0] slot_done_index;

  kh_rx_intake u_intake (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time           (i_time),
      .i_rx_hold        (i_cfg.rx_hold),
      .i_hold           (ctx_hold),
      .i_valid          (i_rx0_valid),
      .o_ready          (o_rx0_ready),
      .i_flit           (i_rx0_flit),
      .i_arrival        (i_rx0_arrival),
      .i_verdict_valid  (i_rx0_verdict_valid),
      .i_verdict_ok     (i_rx0_verdict_ok),
      .o_head_take      (head_take),
      .o_head_slot      (head_slot),
      .o_head_pkt       (head_pkt),
      .o_buf_wr         (buf_wr),
      .o_buf_addr       (buf_addr),
      .o_buf_data       (buf_data),
      .o_dec_valid      (dec_valid),
      .o_dec_slot       (dec_slot),
      .o_dec_pkt        (dec_pkt),
      .o_dec_ok         (dec_ok),
      .o_dec_late       (dec_late),
      .i_dec_fire       (dec_fire),
      .i_dec_release    (dec_release),
      .i_slot_done      (slot_done && !slot_done_vc1),
      .i_slot_done_index(slot_done_index)
  );

  // ====================================================================
  // CONTEXT COPY
  // ====================================================================
  logic                             dec_enable;
  logic [     PDID_W-1:0]           dec_pdid;
  logic [     ASID_W-1:0]           dec_asid;
  logic                             open_enable;
  logic [RX_NUM_SLOT-1:0][VI_W-1:0] vc1_slot_vi;
  logic [  RX_SLOT_W-1:0]           vc1_dec_slot;
  logic [       VI_W-1:0]           vc1_dec_vi;
  logic                             vc1_dec_enable;
  logic                             ctx_corrected;
  logic                             ctx_uncorrectable;
  logic [       VI_W-1:0]           ctx_ecc_vi;
  logic                             ctx_ecc_disable;

  kh_rx_ctx #(
      .NUM_VI(NUM_VI)
  ) u_ctx (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rb_req           (i_rb_req),
      .i_teardown         (i_teardown),
      .o_head_hold        (ctx_hold),
      .i_head_take        (head_take),
      .i_head_vi          (head_pkt.dst_vi),
      .i_head_slot        (head_slot),
      .i_dec_slot         (dec_slot),
      .i_dec_vi           (dec_pkt.dst_vi),
      .o_dec_enable       (dec_enable),
      .o_dec_pdid         (dec_pdid),
      .o_dec_asid         (dec_asid),
      .i_vc1_slot_vi      (vc1_slot_vi),
      .i_vc1_dec_slot     (vc1_dec_slot),
      .i_vc1_vi           (vc1_dec_vi),
      .o_vc1_enable       (vc1_dec_enable),
      .i_open_vi          (i_open.vi),
      .o_open_enable      (open_enable),
      .o_ecc_corrected    (ctx_corrected),
      .o_ecc_uncorrectable(ctx_uncorrectable),
      .o_ecc_vi           (ctx_ecc_vi),
      .o_ecc_disable      (ctx_ecc_disable)
  );

  // ====================================================================
  // ACCEPT DECISION
  // ====================================================================
  logic       dec_prot;
  outcome_e   outcome;
  logic       done_valid;
  logic       done_fire;
  kh_answer_t done_ans;
  logic       ans_push_ready;
  logic       job_ready;
  logic       dec_can;
  kh_answer_t dec_ans;
  kh_rx_job_t dec_job;
  logic       vc1_busy;

  assign dec_prot = !dec_enable || dec_pkt.pdid != dec_pdid;

  always_comb begin
    if (!dec_ok) begin
      outcome = OUT_DISCARD;
    end else if (dec_pkt.opcode == OP_WRITE) begin
      if (dec_late) begin
        outcome = OUT_HOLD;
      end else if (dec_prot) begin
        outcome = OUT_PROT;
      end else begin
        outcome = OUT_ACCEPT;
      end
    end else if (dec_pkt.opcode == OP_READ_REQ) begin
      if (dec_prot) begin
        outcome = OUT_PROT;
      end else begin
        outcome = i_job_ready ? OUT_SERVE : OUT_BUSY;
      end
    end else begin
      outcome = OUT_DISCARD;
    end
  end

  // A decision with an answer or a log record waits while a completion goes
  // out, and every VC0 decision with a side effect yields to a VC1 decision.
  always_comb begin
    case (outcome)
      OUT_ACCEPT: dec_can = job_ready && !vc1_busy;
      OUT_PROT, OUT_BUSY, OUT_SERVE: dec_can = !done_valid && ans_push_ready && !vc1_busy;
      OUT_HOLD: dec_can = !done_valid && !vc1_busy;
      default: dec_can = 1'b1;
    endcase
  end

  assign dec_fire = dec_valid && dec_can;
  assign dec_release = dec_fire && outcome != OUT_ACCEPT;

  always_comb begin
    dec_ans = '0;
    dec_ans.nack = !(outcome inside {OUT_ACCEPT, OUT_SERVE});
    dec_ans.code = (outcome == OUT_BUSY) ? NACK_BUSY
        : ((outcome == OUT_PROT) ? NACK_PROT : NACK_NONE);
    dec_ans.dst_node = dec_pkt.src_node;
    dec_ans.dst_vi = dec_pkt.src_vi;
    dec_ans.src_vi = dec_pkt.dst_vi;
    dec_ans.path = dec_pkt.path;
    dec_ans.tag = dec_pkt.tag;
    dec_ans.inc = dec_pkt.inc;
    if (outcome inside {OUT_ACCEPT, OUT_SERVE}) begin
      dec_ans.code = NACK_NONE;
    end
  end

  // READ_REQ served: the ACK and the job leave together
  assign o_job_valid = dec_fire && outcome == OUT_SERVE;

  always_comb begin
    o_job.src_va = dec_pkt.va;
    o_job.dst_va = dec_pkt.aux_va;
    o_job.len = LEN_W'(dec_pkt.len);
    o_job.peer_node = dec_pkt.src_node;
    o_job.peer_vi = dec_pkt.src_vi;
    o_job.vi = dec_pkt.dst_vi;
    o_job.pdid = dec_pkt.pdid;
    o_job.peer_inc = dec_pkt.inc;
    o_job.read_tag = dec_pkt.read_tag;
    o_job.path = dec_pkt.path;
  end

  always_comb begin
    dec_job.vc1 = 1'b0;
    dec_job.slot = dec_slot;
    dec_job.va = dec_pkt.va;
    dec_job.beats = payload_flits(dec_pkt.va[5:0], LEN_W'(dec_pkt.len));
    dec_job.end_lane = dec_pkt.va[5:0] + dec_pkt.len[5:0] - 6'd1;
    dec_job.asid = dec_asid;
  end

  // ====================================================================
  // VC1 RECEIVE AND READ TABLE
  // ====================================================================
  logic                             buf1_wr;
  logic         [RX_BUF_ADDR_W-1:0] buf1_addr;
  logic         [       DATA_W-1:0] buf1_data;
  logic                             look_valid;
  logic         [             31:0] look_tag;
  logic         [         VA_W-1:0] look_va;
  logic         [     RX_LEN_W-1:0] look_len;
  logic                             look_match;
  logic         [         VI_W-1:0] look_vi;
  logic         [       ASID_W-1:0] look_asid;
  kh_rx_cover_t                     look_cover;
  logic         [             31:0] vc1_dec_tag;
  logic                             vc1_dec_open;
  logic         [   NUM_RCHUNK-1:0] rtab_live;
  logic                             vc1_err_valid;
  kh_status_e                       vc1_err_status;
  logic                             vc1_job_valid;
  kh_rx_job_t                       vc1_job;
  kh_answer_t                       vc1_job_ans;
  kh_rx_cover_t                     vc1_job_cover;
  logic                             job1_ready;
  logic                             done_vc1;
  kh_rx_cover_t                     done_cover;
  logic                             ans1_valid;
  logic                             ans1_pop;
  kh_answer_t                       ans1;
  kh_ctr_vec_t                      vc1_ctr;
  logic                             vc1_log_valid;
  kh_log_rec_t                      vc1_log;
  logic                             wr_td_busy;
  logic                             rtab_td_busy;

  kh_rx_vc1 #(
      .NUM_RCHUNK(NUM_RCHUNK)
  ) u_vc1 (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_time             (i_time),
      .i_rx_hold          (i_cfg.rx_hold),
      .i_incarnation      (i_cfg.incarnation),
      .i_rx1_valid        (i_rx1_valid),
      .o_rx1_ready        (o_rx1_ready),
      .i_rx1_flit         (i_rx1_flit),
      .i_rx1_arrival      (i_rx1_arrival),
      .i_rx1_verdict_valid(i_rx1_verdict_valid),
      .i_rx1_verdict_ok   (i_rx1_verdict_ok),
      .i_teardown         (i_teardown),
      .o_buf_wr           (buf1_wr),
      .o_buf_addr         (buf1_addr),
      .o_buf_data         (buf1_data),
      .o_look_valid       (look_valid),
      .o_look_tag         (look_tag),
      .o_look_va          (look_va),
      .o_look_len         (look_len),
      .i_look_match       (look_match),
      .i_look_vi          (look_vi),
      .i_look_asid        (look_asid),
      .i_look_cover       (look_cover),
      .o_dec_tag          (vc1_dec_tag),
      .i_dec_open         (vc1_dec_open),
      .i_live             (rtab_live),
      .o_slot_vi          (vc1_slot_vi),
      .o_dec_slot         (vc1_dec_slot),
      .o_dec_vi           (vc1_dec_vi),
      .i_dec_enable       (vc1_dec_enable),
      .o_err_valid        (vc1_err_valid),
      .o_err_status       (vc1_err_status),
      .o_busy             (vc1_busy),
      .o_job_valid        (vc1_job_valid),
      .i_job_ready        (job1_ready),
      .o_job              (vc1_job),
      .o_job_ans          (vc1_job_ans),
      .o_job_cover        (vc1_job_cover),
      .i_slot_done        (slot_done && slot_done_vc1),
      .i_slot_done_index  (slot_done_index),
      .i_done_valid       (done_valid && done_vc1),
      .i_done_ans         (done_ans),
      .o_ans_valid        (ans1_valid),
      .i_ans_ready        (ans1_pop),
      .o_ans              (ans1),
      .o_ctr              (vc1_ctr),
      .o_log_valid        (vc1_log_valid),
      .o_log              (vc1_log)
  );

  logic                          rtab_corrected;
  logic                          rtab_uncorrectable;
  logic [$clog2(NUM_RCHUNK)-1:0] rtab_ecc_index;

  // An abort is applied in the cycle it arrives, so it never waits
  assign o_chunk_abort_ready = i_rst_n;

  kh_rx_rtab #(
      .NUM_RCHUNK(NUM_RCHUNK)
  ) u_rtab (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_time             (i_time),
      .i_read_timeout     (i_cfg.read_timeout),
      .i_teardown         (i_teardown),
      .o_td_busy          (rtab_td_busy),
      .o_chunk_valid      (o_chunk_valid),
      .i_chunk_ready      (i_chunk_ready),
      .o_chunk            (o_chunk),
      .i_open_valid       (i_open_valid),
      .o_open_ready       (o_open_ready),
      .i_open             (i_open),
      .i_open_enable      (open_enable),
      .i_look_valid       (look_valid),
      .i_look_tag         (look_tag),
      .i_look_va          (look_va),
      .i_look_len         (look_len),
      .o_look_match       (look_match),
      .o_look_vi          (look_vi),
      .o_look_asid        (look_asid),
      .o_look_cover       (look_cover),
      .i_dec_tag          (vc1_dec_tag),
      .o_dec_open         (vc1_dec_open),
      .o_live             (rtab_live),
      .i_accept           (vc1_job_valid),
      .i_err_valid        (vc1_err_valid),
      .i_err_status       (vc1_err_status),
      .i_wdone_valid      (done_valid && done_vc1),
      .i_wdone_ok         (!done_ans.nack),
      .i_wdone_cover      (done_cover),
      .i_abort_valid      (i_chunk_abort_valid && o_chunk_abort_ready),
      .i_abort            (i_chunk_abort),
      .o_chunk_done_valid (o_chunk_done_valid),
      .i_chunk_done_ready (i_chunk_done_ready),
      .o_chunk_done       (o_chunk_done),
      .o_ecc_corrected    (rtab_corrected),
      .o_ecc_uncorrectable(rtab_uncorrectable),
      .o_ecc_index        (rtab_ecc_index)
  );

  // ====================================================================
  // WRITE ENGINE
  // ====================================================================
  // A VC1 job wins the port, and the VC0 decision waits on vc1_busy
  logic         wr_job_valid;
  kh_rx_job_t   wr_job;
  kh_answer_t   wr_job_ans;
  kh_rx_cover_t wr_job_cover;

  assign wr_job_valid = vc1_job_valid || (dec_fire && outcome == OUT_ACCEPT);
  assign wr_job = vc1_job_valid ? vc1_job : dec_job;
  assign wr_job_ans = vc1_job_valid ? vc1_job_ans : dec_ans;
  assign wr_job_cover = vc1_job_valid ? vc1_job_cover : '0;

  kh_rx_wr u_wr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_buf_wr         (buf_wr),
      .i_buf_addr       (buf_addr),
      .i_buf_data       (buf_data),
      .i_buf1_wr        (buf1_wr),
      .i_buf1_addr      (buf1_addr),
      .i_buf1_data      (buf1_data),
      .i_job_valid      (wr_job_valid),
      .o_job_ready      (job_ready),
      .o_job1_ready     (job1_ready),
      .i_job            (wr_job),
      .i_job_ans        (wr_job_ans),
      .i_job_cover      (wr_job_cover),
      .o_slot_done      (slot_done),
      .o_slot_done_vc1  (slot_done_vc1),
      .o_slot_done_index(slot_done_index),
      .i_done_ready     (ans_push_ready && !vc1_busy),
      .i_done1_ready    (!vc1_busy),
      .o_done_valid     (done_valid),
      .o_done           (done_ans),
      .o_done_vc1       (done_vc1),
      .o_done_cover     (done_cover),
      .i_teardown       (i_teardown),
      .o_td_busy        (wr_td_busy),
      .o_aw_valid       (o_aw_valid),
      .i_aw_ready       (i_aw_ready),
      .o_aw             (o_aw),
      .o_aw_full        (o_aw_full),
      .o_w_valid        (o_w_valid),
      .i_w_ready        (i_w_ready),
      .o_w              (o_w),
      .i_b_valid        (i_b_valid),
      .i_b              (i_b)
  );

  assign done_fire = done_valid && !done_vc1;
  assign o_td_busy = wr_td_busy || rtab_td_busy;

  // ====================================================================
  // ANSWERS
  // ====================================================================
  logic                                 ans_push;
  kh_answer_t                           ans_in;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(ANS_DEPTH+1)-1:0] ans_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 ans0_valid;
  logic                                 ans0_pop;
  kh_answer_t                           ans0;
  logic                                 ans_load;
  logic                                 pick1;
  logic                                 last1_r;

  assign ans_push = done_fire || (dec_fire && outcome inside {OUT_PROT, OUT_BUSY, OUT_SERVE});
  assign ans_in   = done_fire ? done_ans : dec_ans;

  kh_fifo #(
      .WIDTH($bits(kh_answer_t)),
      .DEPTH(ANS_DEPTH)
  ) u_ans (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ans_push),
      .o_ready(ans_push_ready),
      .i_data (ans_in),
      .o_valid(ans0_valid),
      .i_ready(ans0_pop),
      .o_data (ans0),
      .o_count(ans_count)
  );

  // Output register, alternating between the VC0 and VC1 answer FIFOs
  assign ans_load = !o_ans_valid || i_ans_ready;
  assign pick1 = ans1_valid && (!ans0_valid || !last1_r);
  assign ans0_pop = ans_load && ans0_valid && !pick1;
  assign ans1_pop = ans_load && pick1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ans_valid <= 1'b0;
      last1_r <= 1'b0;
    end else if (ans_load) begin
      o_ans_valid <= ans0_valid || ans1_valid;
      if (ans0_valid || ans1_valid) begin
        last1_r <= pick1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ans_load && (ans0_valid || ans1_valid)) begin
      o_ans <= pick1 ? ans1 : ans0;
    end
  end

  // ====================================================================
  // COUNTERS AND LOG
  // ====================================================================
  kh_ctr_vec_t                           ctr_nxt;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(LOG_DEPTH+1)-1:0] log_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  log_push;
  logic                                  log_ready;
  kh_log_rec_t                           log_in;

  // Sources never count the same event in one cycle: completions wait for a
  // busy VC1 decision, and VC0 decisions wait for both.
  always_comb begin
    ctr_nxt = vc1_ctr;
    if (done_valid) begin
      ctr_nxt[CTR_WRITE_RX] = !done_ans.nack && !done_vc1;
      ctr_nxt[CTR_NACK_PROT_TX] = done_ans.nack && done_ans.code == NACK_PROT;
      ctr_nxt[CTR_NACK_FAULT_TX] = done_ans.nack && done_ans.code == NACK_FAULT;
    end
    if (dec_fire) begin
      if (outcome == OUT_HOLD) begin
        ctr_nxt[CTR_RX_HOLD_DROP] = 1'b1;
      end
      ctr_nxt[CTR_SERVED_BUSY] = outcome == OUT_BUSY;
      if (outcome == OUT_PROT) begin
        ctr_nxt[CTR_NACK_PROT_TX] = 1'b1;
      end
    end
  end

  always_comb begin
    log_push = 1'b0;
    log_in   = '0;
    if (vc1_log_valid) begin
      log_push = 1'b1;
      log_in   = vc1_log;
    end else if (done_valid && done_ans.nack) begin
      log_push = 1'b1;
      log_in.kind = LOG_NACK_SENT;
      log_in.vi = done_ans.src_vi;
      log_in.node = done_ans.dst_node;
      log_in.tag = done_ans.tag;
      log_in.code = 8'(done_ans.code);
    end else if (dec_fire && outcome inside {OUT_HOLD, OUT_PROT}) begin
      log_push = 1'b1;
      log_in.kind = (outcome == OUT_HOLD) ? LOG_RX_DROP : LOG_NACK_SENT;
      log_in.vi = dec_pkt.dst_vi;
      log_in.node = dec_pkt.src_node;
      log_in.tag = dec_pkt.tag;
      log_in.code = (outcome == OUT_HOLD) ? 8'(CTR_RX_HOLD_DROP) : 8'(NACK_PROT);
    end
  end

  kh_fifo #(
      .WIDTH($bits(kh_log_rec_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_push),
      .o_ready(log_ready),
      .i_data (log_in),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(log_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctr <= '0;
      o_log_lost <= 1'b0;
    end else begin
      o_ctr <= ctr_nxt;
      o_log_lost <= log_push && !log_ready;
    end
  end

  // ====================================================================
  // ECC REPORT
  // ====================================================================
  // A context error names the VI and asks for its teardown, so it is the one
  // logged when both RAMs fail in one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc <= '0;
    end else begin
      o_ecc.corrected   <= ECC_CNT_W'(ctx_corrected) + ECC_CNT_W'(rtab_corrected);
      o_ecc.uncorrected <= ECC_CNT_W'(ctx_uncorrectable) + ECC_CNT_W'(rtab_uncorrectable);
      o_ecc.disable_vi  <= ctx_uncorrectable && ctx_ecc_disable;
      if (ctx_uncorrectable) begin
        o_ecc.ram   <= ECC_RAM_RX_CTX;
        o_ecc.index <= ECC_INDEX_W'(ctx_ecc_vi);
      end else begin
        o_ecc.ram   <= rtab_uncorrectable ? ECC_RAM_RX_RTAB : 8'd0;
        o_ecc.index <= ECC_INDEX_W'(rtab_uncorrectable ? rtab_ecc_index : '0);
      end
    end
  end

  // ====================================================================
  // ASSERTIONS
  // ====================================================================
  a_copy_before_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_valid |-> !($past(
      head_take
  ) && $past(
      head_slot
  ) == dec_slot));
  a_ans_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ans_push |-> ans_push_ready);
  a_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(vc1_job_valid && dec_fire && outcome == OUT_ACCEPT));
  a_job_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> i_job_ready);
  a_ans_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ans_valid && !i_ans_ready |=> o_ans_valid && $stable(
      o_ans
  ));

endmodule
