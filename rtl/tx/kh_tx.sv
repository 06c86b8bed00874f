// RDMA transmit engine: descriptor rings, message segmentation, served reads.
module kh_tx
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int NUM_MSG = LARGE_NUM_MSG,
    parameter int NUM_SERVED = LARGE_NUM_SERVED,
    parameter int NUM_RCHUNK = LARGE_NUM_RCHUNK
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  kh_rb_req_t                i_rb_req,
    output kh_rb_rsp_t                o_rb_rsp,
    input  kh_cfg_t                   i_cfg,
    input  logic         [TIME_W-1:0] i_time,
    input  kh_teardown_t              i_teardown,
    output logic                      o_td_busy,
    output logic                      o_td_hold,    // launches from before the teardown not yet out
    output kh_ctr_vec_t               o_ctr,
    output logic                      o_log_valid,
    input  logic                      i_log_ready,
    output kh_log_rec_t               o_log,
    output logic                      o_log_lost,

    // Tags from kh_rel
    input  logic          i_tag_valid,
    output logic          o_tag_ready,
    input  kh_tag_offer_t i_tag,

    // Packets to kh_fmt
    input  logic        [    NUM_VC-1:0] i_vc_room,
    output logic                         o_claim_valid,
    output logic                         o_claim_vc,
    output logic        [FLIT_CNT_W-1:0] o_claim_flits,
    output logic                         o_desc_valid,
    input  logic                         i_desc_ready,
    output kh_tx_desc_t                  o_desc,
    output logic                         o_data_valid,
    input  logic                         i_data_ready,
    output kh_beat_t                     o_data,

    // Message events with kh_rel
    input  logic         i_resend_valid,
    output logic         o_resend_ready,
    input  kh_resend_t   i_resend,
    output logic         o_cancel_valid,
    input  logic         i_cancel_ready,
    output kh_cancel_t   o_cancel,
    output logic         o_final_valid,
    input  logic         i_final_ready,
    output kh_final_t    o_final,
    input  logic         i_msg_stop_valid,
    output logic         o_msg_stop_ready,
    input  kh_msg_ref_t  i_msg_stop,
    input  logic         i_msg_done_valid,
    output logic         o_msg_done_ready,
    input  kh_msg_done_t i_msg_done,

    // Completion queue slots and records
    output logic                  o_rsv_valid,
    output logic       [VI_W-1:0] o_rsv_vi,
    input  logic                  i_rsv_ready,
    output logic                  o_rec_valid,
    input  logic                  i_rec_ready,
    output kh_cq_rec_t            o_rec,

    // Served jobs and read chunks with kh_rx
    input  logic            i_job_valid,
    output logic            o_job_ready,
    input  kh_served_job_t  i_job,
    input  logic            i_chunk_valid,
    output logic            o_chunk_ready,
    input  kh_chunk_offer_t i_chunk,
    output logic            o_open_valid,
    input  logic            i_open_ready,
    output kh_chunk_open_t  o_open,

    // Memory clients
    output logic          o_dr_valid,
    input  logic          i_dr_ready,
    output kh_mem_req_t   o_dr,
    input  logic          i_dr_r_valid,
    input  kh_mem_rbeat_t i_r,
    output logic          o_sr_valid,
    input  logic          i_sr_ready,
    output kh_mem_req_t   o_sr,
    input  logic          i_sr_r_valid,

    // ECC REPORT
    output kh_ecc_rpt_t o_ecc
);

  localparam int NUM_ENT = NUM_MSG + NUM_SERVED;
  localparam int ERR_W = 8;  // covers the plan FIFO, the source queue and the descriptor FIFO

  // TEARDOWN TRACKING
  logic                    td_active_r;
  logic        [ VI_W-1:0] td_vi_r;
  logic                    db_td_busy;
  logic                    msg_td_busy;
  logic                    src_td_busy;
  logic                    err_issue;
  logic                    err_drop;
  kh_ecc_rpt_t             msg_ecc;
  logic                    err_out;
  logic        [ERR_W-1:0] err_left_r;  // READ_ERRs between the job table and kh_fmt

  // A torn-down served job sends its READ_ERR after the teardown started, so
  // busy also waits for every READ_ERR still inside kh_tx.
  assign err_out = o_desc_valid && i_desc_ready && o_desc.opcode == OP_READ_ERR;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_left_r <= '0;
    end else begin
      err_left_r <= err_left_r + ERR_W'(err_issue) - ERR_W'(err_out) - ERR_W'(err_drop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_active_r <= 1'b0;
      td_vi_r     <= '0;
    end else if (i_teardown.valid) begin
      td_active_r <= 1'b1;
      td_vi_r     <= i_teardown.vi;
    end else if (!db_td_busy && !msg_td_busy && !src_td_busy && err_left_r == '0) begin
      td_active_r <= 1'b0;
    end
  end

  assign o_td_busy = td_active_r;
  assign o_td_hold = src_td_busy;
  assign o_ctr = '0;

  // DOORBELLS AND FETCH
  logic           [           NUM_VI-1:0] enable;
  logic                                   look_valid;
  logic                                   look_ready;
  logic           [             VI_W-1:0] look_vi;
  logic                                   look_done;
  logic           [           ASID_W-1:0] look_asid;
  logic                                   look_bad;
  kh_ecc_rpt_t                            db_ecc;
  logic           [$clog2(NUM_MSG+1)-1:0] free_count;
  logic                                   fetch_valid;
  logic                                   fetch_ready;
  kh_tx_fetched_t                         fetch;

  kh_tx_db #(
      .NUM_VI (NUM_VI),
      .NUM_MSG(NUM_MSG)
  ) u_db (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rb_req     (i_rb_req),
      .o_rb_rsp     (o_rb_rsp),
      .i_teardown   (i_teardown),
      .i_td_vi      (td_vi_r),
      .o_td_busy    (db_td_busy),
      .o_enable     (enable),
      .i_look_valid (look_valid),
      .o_look_ready (look_ready),
      .i_look_vi    (look_vi),
      .o_look_done  (look_done),
      .o_look_asid  (look_asid),
      .o_look_bad   (look_bad),
      .i_free_count (free_count),
      .o_rsv_valid  (o_rsv_valid),
      .o_rsv_vi     (o_rsv_vi),
      .i_rsv_ready  (i_rsv_ready),
      .o_dr_valid   (o_dr_valid),
      .i_dr_ready   (i_dr_ready),
      .o_dr         (o_dr),
      .i_dr_r_valid (i_dr_r_valid),
      .i_r          (i_r),
      .o_fetch_valid(fetch_valid),
      .i_fetch_ready(fetch_ready),
      .o_fetch      (fetch),
      .o_ecc        (db_ecc)
  );

  // MESSAGE TABLE AND SCHEDULER
  logic                       plan_valid;
  logic                       plan_ready;
  kh_tx_plan_t                plan;
  logic         [ NUM_VC-1:0] resend_plan_valid;
  logic         [ NUM_VC-1:0] resend_plan_ready;
  kh_tx_plan_t  [ NUM_VC-1:0] resend_plan;
  logic         [NUM_ENT-1:0] stop;
  logic                       event_valid;
  kh_tx_event_t               event_rec;

  kh_tx_msg #(
      .NUM_VI    (NUM_VI),
      .NUM_MSG   (NUM_MSG),
      .NUM_SERVED(NUM_SERVED),
      .NUM_RCHUNK(NUM_RCHUNK)
  ) u_msg (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_time             (i_time),
      .i_deadline         (i_cfg.op_deadline),
      .i_teardown         (i_teardown),
      .i_td_vi            (td_vi_r),
      .o_td_busy          (msg_td_busy),
      .o_err_issue        (err_issue),
      .o_err_drop         (err_drop),
      .o_ecc              (msg_ecc),
      .i_enable           (enable),
      .o_free_count       (free_count),
      .i_fetch_valid      (fetch_valid),
      .o_fetch_ready      (fetch_ready),
      .i_fetch            (fetch),
      .i_job_valid        (i_job_valid),
      .o_job_ready        (o_job_ready),
      .i_job              (i_job),
      .o_look_valid       (look_valid),
      .i_look_ready       (look_ready),
      .o_look_vi          (look_vi),
      .i_look_done        (look_done),
      .i_look_asid        (look_asid),
      .i_look_bad         (look_bad),
      .i_resend_valid     (i_resend_valid),
      .o_resend_ready     (o_resend_ready),
      .i_resend           (i_resend),
      .o_final_valid      (o_final_valid),
      .i_final_ready      (i_final_ready),
      .o_final            (o_final),
      .i_msg_stop_valid   (i_msg_stop_valid),
      .o_msg_stop_ready   (o_msg_stop_ready),
      .i_msg_stop         (i_msg_stop),
      .i_msg_done_valid   (i_msg_done_valid),
      .o_msg_done_ready   (o_msg_done_ready),
      .i_msg_done         (i_msg_done),
      .o_rec_valid        (o_rec_valid),
      .i_rec_ready        (i_rec_ready),
      .o_rec              (o_rec),
      .o_plan_valid       (plan_valid),
      .i_plan_ready       (plan_ready),
      .o_plan             (plan),
      .o_resend_plan_valid(resend_plan_valid),
      .i_resend_plan_ready(resend_plan_ready),
      .o_resend_plan      (resend_plan),
      .o_stop             (stop),
      .i_event_valid      (event_valid),
      .i_event            (event_rec),
      .o_log_valid        (o_log_valid),
      .i_log_ready        (i_log_ready),
      .o_log              (o_log),
      .o_log_lost         (o_log_lost)
  );

  // SOURCE READS AND LAUNCH
  kh_tx_src #(
      .NUM_ENT(NUM_ENT)
  ) u_src (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (i_cfg),
      .i_time             (i_time),
      .i_td_start         (i_teardown.valid),
      .o_td_busy          (src_td_busy),
      .i_plan_valid       (plan_valid),
      .o_plan_ready       (plan_ready),
      .i_plan             (plan),
      .i_resend_plan_valid(resend_plan_valid),
      .o_resend_plan_ready(resend_plan_ready),
      .i_resend_plan      (resend_plan),
      .i_stop             (stop),
      .o_event_valid      (event_valid),
      .o_event            (event_rec),
      .i_tag_valid        (i_tag_valid),
      .o_tag_ready        (o_tag_ready),
      .i_tag              (i_tag),
      .i_chunk_valid      (i_chunk_valid),
      .o_chunk_ready      (o_chunk_ready),
      .i_chunk            (i_chunk),
      .o_open_valid       (o_open_valid),
      .i_open_ready       (i_open_ready),
      .o_open             (o_open),
      .i_vc_room          (i_vc_room),
      .o_claim_valid      (o_claim_valid),
      .o_claim_vc         (o_claim_vc),
      .o_claim_flits      (o_claim_flits),
      .o_desc_valid       (o_desc_valid),
      .i_desc_ready       (i_desc_ready),
      .o_desc             (o_desc),
      .o_data_valid       (o_data_valid),
      .i_data_ready       (i_data_ready),
      .o_data             (o_data),
      .o_cancel_valid     (o_cancel_valid),
      .i_cancel_ready     (i_cancel_ready),
      .o_cancel           (o_cancel),
      .o_sr_valid         (o_sr_valid),
      .i_sr_ready         (i_sr_ready),
      .o_sr               (o_sr),
      .i_sr_r_valid       (i_sr_r_valid),
      .i_r                (i_r)
  );

  // ECC REPORT
  always_comb begin
    o_ecc = db_ecc.uncorrected != '0 ? db_ecc : msg_ecc;
    o_ecc.corrected = db_ecc.corrected + msg_ecc.corrected;
    o_ecc.uncorrected = db_ecc.uncorrected + msg_ecc.uncorrected;
  end

  // ASSERTIONS
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));
  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_valid && !i_data_ready |=> o_data_valid && $stable(
      o_data
  ));
  a_cancel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cancel_valid && !i_cancel_ready |=> o_cancel_valid && $stable(
      o_cancel
  ));
  a_err_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_out |-> err_left_r != '0);
  a_tag_needs_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_ready |-> i_tag_valid);

endmodule
