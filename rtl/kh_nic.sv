// Khabarovsk-NIC top level.
module kh_nic
  import kh_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI,
    parameter int unsigned NUM_TRACK = LARGE_NUM_TRACK,
    parameter int unsigned NUM_PATH = LARGE_NUM_PATH,
    parameter int unsigned NUM_DEDUP = LARGE_NUM_DEDUP,
    parameter int unsigned NUM_MSG = LARGE_NUM_MSG,
    parameter int unsigned NUM_RCHUNK = LARGE_NUM_RCHUNK,
    parameter int unsigned NUM_SERVED = LARGE_NUM_SERVED
) (
    input logic i_clk,
    input logic i_rst_n,

    // HOST AXI4 SLAVE
    input  logic                   i_s_awvalid,
    output logic                   o_s_awready,
    input  logic [  HOST_ID_W-1:0] i_s_awid,
    input  logic [HOST_ADDR_W-1:0] i_s_awaddr,
    input  logic [            7:0] i_s_awlen,
    input  logic [            2:0] i_s_awsize,
    input  logic [            1:0] i_s_awburst,
    input  logic [            2:0] i_s_awprot,
    input  logic                   i_s_wvalid,
    output logic                   o_s_wready,
    input  logic [     DATA_W-1:0] i_s_wdata,
    input  logic [     STRB_W-1:0] i_s_wstrb,
    input  logic                   i_s_wlast,
    output logic                   o_s_bvalid,
    input  logic                   i_s_bready,
    output logic [  HOST_ID_W-1:0] o_s_bid,
    output logic [            1:0] o_s_bresp,
    input  logic                   i_s_arvalid,
    output logic                   o_s_arready,
    input  logic [  HOST_ID_W-1:0] i_s_arid,
    input  logic [HOST_ADDR_W-1:0] i_s_araddr,
    input  logic [            7:0] i_s_arlen,
    input  logic [            2:0] i_s_arsize,
    input  logic [            1:0] i_s_arburst,
    input  logic [            2:0] i_s_arprot,
    output logic                   o_s_rvalid,
    input  logic                   i_s_rready,
    output logic [  HOST_ID_W-1:0] o_s_rid,
    output logic [     DATA_W-1:0] o_s_rdata,
    output logic [            1:0] o_s_rresp,
    output logic                   o_s_rlast,

    // MEMORY AXI4 MASTER WITH ACE-LITE SIGNALS
    output logic                  o_m_awvalid,
    input  logic                  i_m_awready,
    output logic [  MEM_ID_W-1:0] o_m_awid,
    output logic [MEM_ADDR_W-1:0] o_m_awaddr,
    output logic [           7:0] o_m_awlen,
    output logic [           2:0] o_m_awsize,
    output logic [           1:0] o_m_awburst,
    output logic                  o_m_awlock,
    output logic [           3:0] o_m_awcache,
    output logic [           2:0] o_m_awprot,
    output logic [           3:0] o_m_awqos,
    output logic [           1:0] o_m_awdomain,
    output logic [           2:0] o_m_awsnoop,
    output logic [           1:0] o_m_awbar,
    output logic [    ASID_W-1:0] o_m_awuser,
    output logic                  o_m_wvalid,
    input  logic                  i_m_wready,
    output logic [    DATA_W-1:0] o_m_wdata,
    output logic [    STRB_W-1:0] o_m_wstrb,
    output logic                  o_m_wlast,
    input  logic                  i_m_bvalid,
    output logic                  o_m_bready,
    input  logic [  MEM_ID_W-1:0] i_m_bid,
    input  logic [           1:0] i_m_bresp,
    input  logic [           1:0] i_m_buser,
    output logic                  o_m_arvalid,
    input  logic                  i_m_arready,
    output logic [  MEM_ID_W-1:0] o_m_arid,
    output logic [MEM_ADDR_W-1:0] o_m_araddr,
    output logic [           7:0] o_m_arlen,
    output logic [           2:0] o_m_arsize,
    output logic [           1:0] o_m_arburst,
    output logic                  o_m_arlock,
    output logic [           3:0] o_m_arcache,
    output logic [           2:0] o_m_arprot,
    output logic [           3:0] o_m_arqos,
    output logic [           1:0] o_m_ardomain,
    output logic [           3:0] o_m_arsnoop,
    output logic [           1:0] o_m_arbar,
    output logic [    ASID_W-1:0] o_m_aruser,
    input  logic                  i_m_rvalid,
    output logic                  o_m_rready,
    input  logic [  MEM_ID_W-1:0] i_m_rid,
    input  logic [    DATA_W-1:0] i_m_rdata,
    input  logic [           1:0] i_m_rresp,
    input  logic                  i_m_rlast,
    input  logic [           1:0] i_m_ruser,

    // FABRIC PORT
    output logic              o_tx_valid,
    output logic              o_tx_vc,
    output logic              o_tx_head,
    output logic              o_tx_tail,
    output logic [DATA_W-1:0] o_tx_data,
    input  logic [NUM_VC-1:0] i_tx_credit,
    input  logic              i_rx_valid,
    input  logic              i_rx_vc,
    input  logic              i_rx_head,
    input  logic              i_rx_tail,
    input  logic [DATA_W-1:0] i_rx_data,
    output logic [NUM_VC-1:0] o_rx_credit
);

  localparam int unsigned NUM_LOG_SRC = 9;
  localparam int unsigned NUM_TD_SRC = 6;

  // RESET STAGE
  // i_rst_n is registered once per unit, so the port and each unit's reset tree are
  // separate timed paths. The units see reset as the port falls and leave it one cycle
  // after the port rises.
  localparam int unsigned RST_HOST_IF = 0;
  localparam int unsigned RST_ERR = 1;
  localparam int unsigned RST_PKT = 2;
  localparam int unsigned RST_FMT = 3;
  localparam int unsigned RST_NET = 4;
  localparam int unsigned RST_REL = 5;
  localparam int unsigned RST_RX = 6;
  localparam int unsigned RST_MBX = 7;
  localparam int unsigned RST_TX = 8;
  localparam int unsigned RST_CQ = 9;
  localparam int unsigned RST_AXI_M = 10;
  localparam int unsigned NUM_RST = 11;

  logic [NUM_RST-1:0] unit_rst_n;

  kh_rst_stage #(
      .NUM_COPY(NUM_RST)
  ) u_rst (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(unit_rst_n)
  );

  // Valid and ready outputs of the units, gated below with the port
  logic s_awready, s_wready, s_bvalid, s_arready, s_rvalid;
  logic m_awvalid, m_wvalid, m_bready, m_arvalid, m_rready;
  logic tx_valid;
  logic [NUM_VC-1:0] rx_credit;

  // SHARED NETS
  kh_rb_req_t rb_req;
  kh_rb_rsp_t rsp_pkt, rsp_mbx, rsp_rx, rsp_cq, rsp_tx, rsp_err;
  kh_rb_rsp_t rb_rsp;
  kh_cfg_t cfg;
  logic [TIME_W-1:0] now;
  kh_teardown_t teardown;
  kh_td_state_t td_state;
  logic [NUM_TD_SRC-1:0] td_busy;
  logic tx_td_hold;
  logic rb_hold;

  kh_ecc_rpt_t [NUM_ECC_SRC-1:0] ecc;
  logic vc1_hold;

  kh_ctr_vec_t ctr_host, ctr_pkt, ctr_fmt, ctr_net, ctr_rel, ctr_rx, ctr_mbx, ctr_cq, ctr_tx;
  logic [NUM_LOG_SRC-1:0] log_valid, log_ready, log_lost;
  kh_log_rec_t log_rec[NUM_LOG_SRC];

  // kh_host_if adds its own answer for contexts and globals
  assign rb_rsp = '{
          err: rsp_pkt.err | rsp_mbx.err | rsp_rx.err | rsp_cq.err | rsp_tx.err | rsp_err.err,
          rdata:
          rsp_pkt.rdata
          |
          rsp_mbx.rdata
          |
          rsp_rx.rdata
          |
          rsp_cq.rdata
          |
          rsp_tx.rdata
          |
          rsp_err.rdata
      };


  // TX path
  logic tag_pkt_valid, tag_pkt_ready, tag_tx_valid, tag_tx_ready;
  kh_tag_offer_t tag_pkt, tag_tx;
  logic tx_desc_valid, tx_desc_ready, tx_data_valid, tx_data_ready;
  kh_tx_desc_t tx_desc;
  kh_beat_t tx_data;
  logic [NUM_VC-1:0] tx_room;
  logic tx_claim_valid, tx_claim_vc;
  logic [FLIT_CNT_W-1:0] tx_claim_flits;
  logic tx_resend_valid, tx_resend_ready;
  kh_resend_t tx_resend;
  logic tx_cancel_valid, tx_cancel_ready;
  kh_cancel_t tx_cancel;
  logic final_valid, final_ready, msg_stop_valid, msg_stop_ready, msg_done_valid, msg_done_ready;
  kh_final_t final_count;
  kh_msg_ref_t msg_stop;
  kh_msg_done_t msg_done;
  logic pkt_desc_valid, pkt_desc_ready, pkt_data_valid, pkt_data_ready;
  kh_tx_desc_t pkt_desc;
  kh_beat_t pkt_data;
  logic pkt_resend_valid, pkt_resend_ready;
  kh_resend_t pkt_resend;
  logic pkt_cancel_valid, pkt_cancel_ready;
  kh_cancel_t pkt_cancel;
  logic chan_done_valid;
  kh_chan_done_t chan_done;

  logic launch_valid;
  kh_launch_t launch;
  logic path_req, path_avoid_valid;
  logic [PATH_W-1:0] path_avoid, path_id;
  logic [15:0] path_status;
  logic path_rpt_valid;
  kh_path_rpt_t path_rpt;
  logic depart_valid;
  kh_depart_t depart;

  logic ans_flit_valid, ans_flit_ready, vc0_valid, vc0_ready, vc1_valid, vc1_ready;
  kh_flit_t ans_flit, vc0_flit, vc1_flit;
  kh_tx_side_t ans_side, vc0_side, vc1_side;

  // RX path
  logic [NUM_VC-1:0] net_rx_valid, net_rx_ready;
  kh_rx_flit_t net_rx_flit[NUM_VC];
  logic [TIME_W-1:0] net_rx_arrival[NUM_VC];
  logic net_rx_answer_valid, net_rx_answer_ready;
  kh_rx_flit_t net_rx_answer_flit;

  logic rx0_valid, rx0_ready, rx0_verdict_valid, rx0_verdict_ok;
  logic rx1_valid, rx1_ready, rx1_verdict_valid, rx1_verdict_ok;
  logic mbx_valid, mbx_ready, mbx_verdict_valid, mbx_verdict_ok;
  kh_rx_flit_t rx0_flit, rx1_flit, mbx_flit;
  logic [TIME_W-1:0] rx0_arrival, rx1_arrival, mbx_arrival;
  logic rel_ans_valid;
  kh_answer_rx_t rel_ans;

  logic ans_rx_valid, ans_rx_ready, ans_mbx_valid, ans_mbx_ready;

  // RDMA read path between kh_rx, kh_tx and kh_rel
  logic job_valid, job_ready;
  kh_served_job_t job;
  logic chunk_offer_valid, chunk_offer_ready;
  kh_chunk_offer_t chunk_offer;
  logic chunk_open_valid, chunk_open_ready;
  kh_chunk_open_t chunk_open;
  logic cq_rsv_valid, cq_rsv_ready, cq_rec_valid, cq_rec_ready;
  logic [VI_W-1:0] cq_rsv_vi;
  kh_cq_rec_t cq_rec;
  logic chunk_done_valid, chunk_done_ready;
  kh_msg_done_t chunk_done;
  logic chunk_abort_valid, chunk_abort_ready;
  kh_chunk_abort_t chunk_abort;
  kh_answer_t ans_rx, ans_mbx;
  logic mbx_quiet;

  // Memory clients: reads 0 descriptor, 1 source; writes 0 mailbox, 1 CQ, 2 receive
  logic [1:0] rd_valid, rd_ready, r_valid;
  kh_mem_req_t   rd_req [2];
  kh_mem_rbeat_t r_beat;
  logic [2:0] aw_valid, aw_ready, aw_full, w_valid, w_ready, b_valid;
  kh_mem_req_t   aw_req [3];
  kh_mem_wbeat_t w_beat [3];
  kh_mem_bresp_t b_resp;


  // Every slot write is one beat with all strobes set
  assign aw_full[0] = 1'b1;

  // HOST INTERFACE
  kh_host_if #(
      .NUM_VI(NUM_VI),
      .NUM_TRACK(NUM_TRACK),
      .NUM_PATH(NUM_PATH),
      .NUM_DEDUP(NUM_DEDUP)
  ) u_host_if (
      .i_clk        (i_clk),
      .i_rst_n      (unit_rst_n[RST_HOST_IF]),
      .i_s_awvalid  (i_s_awvalid),
      .o_s_awready  (s_awready),
      .i_s_awid     (i_s_awid),
      .i_s_awaddr   (i_s_awaddr),
      .i_s_awlen    (i_s_awlen),
      .i_s_awsize   (i_s_awsize),
      .i_s_awburst  (i_s_awburst),
      .i_s_awprot   (i_s_awprot),
      .i_s_wvalid   (i_s_wvalid),
      .o_s_wready   (s_wready),
      .i_s_wdata    (i_s_wdata),
      .i_s_wstrb    (i_s_wstrb),
      .i_s_wlast    (i_s_wlast),
      .o_s_bvalid   (s_bvalid),
      .i_s_bready   (i_s_bready),
      .o_s_bid      (o_s_bid),
      .o_s_bresp    (o_s_bresp),
      .i_s_arvalid  (i_s_arvalid),
      .o_s_arready  (s_arready),
      .i_s_arid     (i_s_arid),
      .i_s_araddr   (i_s_araddr),
      .i_s_arlen    (i_s_arlen),
      .i_s_arsize   (i_s_arsize),
      .i_s_arburst  (i_s_arburst),
      .i_s_arprot   (i_s_arprot),
      .o_s_rvalid   (s_rvalid),
      .i_s_rready   (i_s_rready),
      .o_s_rid      (o_s_rid),
      .o_s_rdata    (o_s_rdata),
      .o_s_rresp    (o_s_rresp),
      .o_s_rlast    (o_s_rlast),
      .o_rb_req     (rb_req),
      .i_rb_rsp     (rb_rsp),
      .i_rb_hold    (rb_hold),
      .o_cfg        (cfg),
      .o_time       (now),
      .i_td_state   (td_state),
      .i_path_status(path_status),
      .i_mbx_quiet  (mbx_quiet),
      .i_teardown   (teardown),
      .o_ctr        (ctr_host),
      .o_log_valid  (log_valid[0]),
      .i_log_ready  (log_ready[0]),
      .o_log        (log_rec[0]),
      .o_log_lost   (log_lost[0]),
      .o_ecc(ecc[ECC_SRC_HOST])
  );

  // ERRORS, COUNTERS AND TEARDOWN
  kh_err #(
      .NUM_VI     (NUM_VI),
      .NUM_LOG_SRC(NUM_LOG_SRC),
      .NUM_TD_SRC (NUM_TD_SRC)
  ) u_err (
      .i_clk(i_clk),
      .i_rst_n(unit_rst_n[RST_ERR]),
      .i_node_id(cfg.node_id),
      .i_rb_req(rb_req),
      .o_rb_rsp(rsp_err),
      .i_ctr(ctr_host | ctr_pkt | ctr_fmt | ctr_net | ctr_rel | ctr_rx | ctr_mbx | ctr_cq | ctr_tx),
      .i_log_valid(log_valid),
      .o_log_ready(log_ready),
      .i_log(log_rec),
      .i_log_lost(log_lost),
      .i_td_busy(td_busy),
      .o_teardown(teardown),
      .o_td_state(td_state),
      .i_ecc(ecc)
  );

  // PACKETIZER
  kh_pkt #(
      .NUM_VI(NUM_VI)
  ) u_pkt (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n[RST_PKT]),
      .i_rb_req      (rb_req),
      .o_rb_rsp      (rsp_pkt),
      .o_rb_hold     (rb_hold),
      .i_cfg         (cfg),
      .i_time        (now),
      .i_teardown    (teardown),
      .o_td_busy     (td_busy[0]),
      .o_ctr         (ctr_pkt),
      .o_log_valid   (log_valid[1]),
      .i_log_ready   (log_ready[1]),
      .o_log         (log_rec[1]),
      .o_log_lost    (log_lost[1]),
      .i_tag_valid   (tag_pkt_valid),
      .o_tag_ready   (tag_pkt_ready),
      .i_tag         (tag_pkt),
      .o_desc_valid  (pkt_desc_valid),
      .i_desc_ready  (pkt_desc_ready),
      .o_desc        (pkt_desc),
      .o_data_valid  (pkt_data_valid),
      .i_data_ready  (pkt_data_ready),
      .o_data        (pkt_data),
      .i_resend_valid(pkt_resend_valid),
      .o_resend_ready(pkt_resend_ready),
      .i_resend      (pkt_resend),
      .o_cancel_valid(pkt_cancel_valid),
      .i_cancel_ready(pkt_cancel_ready),
      .o_cancel      (pkt_cancel),
      .i_done_valid  (chan_done_valid),
      .i_done        (chan_done),
      .o_ecc(ecc[ECC_SRC_PKT])
  );

  // PACKET FORMAT
  kh_fmt #(
      .NUM_VI  (NUM_VI),
      .NUM_PATH(NUM_PATH)
  ) u_fmt (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[RST_FMT]),
      .i_cfg              (cfg),
      .i_time             (now),
      .o_ctr              (ctr_fmt),
      .o_log_valid        (log_valid[2]),
      .i_log_ready        (log_ready[2]),
      .o_log              (log_rec[2]),
      .o_log_lost         (log_lost[2]),
      .i_pkt_desc_valid   (pkt_desc_valid),
      .o_pkt_desc_ready   (pkt_desc_ready),
      .i_pkt_desc         (pkt_desc),
      .i_pkt_data_valid   (pkt_data_valid),
      .o_pkt_data_ready   (pkt_data_ready),
      .i_pkt_data         (pkt_data),
      .i_tx_claim_valid   (tx_claim_valid),
      .i_tx_claim_vc      (tx_claim_vc),
      .i_tx_claim_flits   (tx_claim_flits),
      .o_tx_room          (tx_room),
      .i_tx_desc_valid    (tx_desc_valid),
      .o_tx_desc_ready    (tx_desc_ready),
      .i_tx_desc          (tx_desc),
      .i_tx_data_valid    (tx_data_valid),
      .o_tx_data_ready    (tx_data_ready),
      .i_tx_data          (tx_data),
      .i_ans_rx_valid     (ans_rx_valid),
      .o_ans_rx_ready     (ans_rx_ready),
      .i_ans_rx           (ans_rx),
      .i_ans_mbx_valid    (ans_mbx_valid),
      .o_ans_mbx_ready    (ans_mbx_ready),
      .i_ans_mbx          (ans_mbx),
      .o_launch_valid     (launch_valid),
      .o_launch           (launch),
      .o_rel_ans_valid    (rel_ans_valid),
      .o_rel_ans          (rel_ans),
      .o_path_req         (path_req),
      .o_path_avoid_valid (path_avoid_valid),
      .o_path_avoid       (path_avoid),
      .i_path_id          (path_id),
      .o_ans_valid        (ans_flit_valid),
      .i_ans_ready        (ans_flit_ready),
      .o_ans_flit         (ans_flit),
      .o_ans_side         (ans_side),
      .o_vc0_valid        (vc0_valid),
      .i_vc0_ready        (vc0_ready),
      .o_vc0_flit         (vc0_flit),
      .o_vc0_side         (vc0_side),
      .o_vc1_valid        (vc1_valid),
      .i_vc1_ready        (vc1_ready),
      .o_vc1_flit         (vc1_flit),
      .o_vc1_side         (vc1_side),
      .i_rx_valid         (net_rx_valid),
      .o_rx_ready         (net_rx_ready),
      .i_rx_flit          (net_rx_flit),
      .i_rx_arrival       (net_rx_arrival),
      .i_rx_answer_valid  (net_rx_answer_valid),
      .o_rx_answer_ready  (net_rx_answer_ready),
      .i_rx_answer_flit   (net_rx_answer_flit),
      .o_rx0_valid        (rx0_valid),
      .i_rx0_ready        (rx0_ready),
      .o_rx0_flit         (rx0_flit),
      .o_rx0_arrival      (rx0_arrival),
      .o_rx0_verdict_valid(rx0_verdict_valid),
      .o_rx0_verdict_ok   (rx0_verdict_ok),
      .o_rx1_valid        (rx1_valid),
      .i_rx1_ready        (rx1_ready),
      .o_rx1_flit         (rx1_flit),
      .o_rx1_arrival      (rx1_arrival),
      .o_rx1_verdict_valid(rx1_verdict_valid),
      .o_rx1_verdict_ok   (rx1_verdict_ok),
      .o_mbx_valid        (mbx_valid),
      .i_mbx_ready        (mbx_ready),
      .o_mbx_flit         (mbx_flit),
      .o_mbx_arrival      (mbx_arrival),
      .o_mbx_verdict_valid(mbx_verdict_valid),
      .o_mbx_verdict_ok   (mbx_verdict_ok)
  );

  // FABRIC PORT
  kh_net #(
      .NUM_PATH(NUM_PATH)
  ) u_net (
      .i_clk             (i_clk),
      .i_rst_n           (unit_rst_n[RST_NET]),
      .i_rx_rst_n        (i_rst_n),
      .i_cfg             (cfg),
      .i_time            (now),
      .o_ctr             (ctr_net),
      .o_log_valid       (log_valid[3]),
      .i_log_ready       (log_ready[3]),
      .o_log             (log_rec[3]),
      .o_log_lost        (log_lost[3]),
      .o_tx_valid        (tx_valid),
      .o_tx_vc           (o_tx_vc),
      .o_tx_head         (o_tx_head),
      .o_tx_tail         (o_tx_tail),
      .o_tx_data         (o_tx_data),
      .i_tx_credit       (i_tx_credit),
      .i_rx_valid        (i_rx_valid),
      .i_rx_vc           (i_rx_vc),
      .i_rx_head         (i_rx_head),
      .i_rx_tail         (i_rx_tail),
      .i_rx_data         (i_rx_data),
      .o_rx_credit       (rx_credit),
      .i_ans_valid       (ans_flit_valid),
      .o_ans_ready       (ans_flit_ready),
      .i_ans_flit        (ans_flit),
      .i_ans_side        (ans_side),
      .i_vc0_valid       (vc0_valid),
      .o_vc0_ready       (vc0_ready),
      .i_vc0_flit        (vc0_flit),
      .i_vc0_side        (vc0_side),
      .i_vc1_valid       (vc1_valid),
      .o_vc1_ready       (vc1_ready),
      .i_vc1_flit        (vc1_flit),
      .i_vc1_side        (vc1_side),
      .o_depart_valid    (depart_valid),
      .o_depart          (depart),
      .i_path_req        (path_req),
      .i_path_avoid_valid(path_avoid_valid),
      .i_path_avoid      (path_avoid),
      .o_path_id         (path_id),
      .i_path_rpt_valid  (path_rpt_valid),
      .i_path_rpt        (path_rpt),
      .o_path_status     (path_status),
      .o_rx_valid        (net_rx_valid),
      .i_rx_ready        (net_rx_ready),
      .o_rx_flit         (net_rx_flit),
      .o_rx_arrival      (net_rx_arrival),
      .o_rx_answer_valid (net_rx_answer_valid),
      .i_rx_answer_ready (net_rx_answer_ready),
      .o_rx_answer_flit  (net_rx_answer_flit),
      .i_vc1_hold(vc1_hold)
  );

  // RELIABILITY
  kh_rel #(
      .NUM_VI    (NUM_VI),
      .NUM_TRACK (NUM_TRACK),
      .NUM_MSG   (NUM_MSG),
      .NUM_SERVED(NUM_SERVED)
  ) u_rel (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[RST_REL]),
      .i_cfg              (cfg),
      .i_time             (now),
      .i_teardown         (teardown),
      .o_td_busy          (td_busy[1]),
      .i_td_hold          (td_busy[0] || tx_td_hold),
      .o_ctr              (ctr_rel),
      .o_log_valid        (log_valid[4]),
      .i_log_ready        (log_ready[4]),
      .o_log              (log_rec[4]),
      .o_log_lost         (log_lost[4]),
      .o_pkt_tag_valid    (tag_pkt_valid),
      .i_pkt_tag_ready    (tag_pkt_ready),
      .o_pkt_tag          (tag_pkt),
      .o_tx_tag_valid     (tag_tx_valid),
      .i_tx_tag_ready     (tag_tx_ready),
      .o_tx_tag           (tag_tx),
      .i_launch_valid     (launch_valid),
      .i_launch           (launch),
      .i_depart_valid     (depart_valid),
      .i_depart           (depart),
      .i_ans_valid        (rel_ans_valid),
      .i_ans              (rel_ans),
      .o_pkt_resend_valid (pkt_resend_valid),
      .i_pkt_resend_ready (pkt_resend_ready),
      .o_pkt_resend       (pkt_resend),
      .o_tx_resend_valid  (tx_resend_valid),
      .i_tx_resend_ready  (tx_resend_ready),
      .o_tx_resend        (tx_resend),
      .i_pkt_cancel_valid (pkt_cancel_valid),
      .o_pkt_cancel_ready (pkt_cancel_ready),
      .i_pkt_cancel       (pkt_cancel),
      .i_tx_cancel_valid  (tx_cancel_valid),
      .o_tx_cancel_ready  (tx_cancel_ready),
      .i_tx_cancel        (tx_cancel),
      .o_chan_done_valid  (chan_done_valid),
      .o_chan_done        (chan_done),
      .o_path_rpt_valid   (path_rpt_valid),
      .o_path_rpt         (path_rpt),
      .i_final_valid      (final_valid),
      .o_final_ready      (final_ready),
      .i_final            (final_count),
      .o_msg_stop_valid   (msg_stop_valid),
      .i_msg_stop_ready   (msg_stop_ready),
      .o_msg_stop         (msg_stop),
      .o_msg_done_valid   (msg_done_valid),
      .i_msg_done_ready   (msg_done_ready),
      .o_msg_done         (msg_done),
      .i_chunk_done_valid (chunk_done_valid),
      .o_chunk_done_ready (chunk_done_ready),
      .i_chunk_done       (chunk_done),
      .o_chunk_abort_valid(chunk_abort_valid),
      .i_chunk_abort_ready(chunk_abort_ready),
      .o_chunk_abort      (chunk_abort),
      .o_vc1_hold(vc1_hold),
      .o_ecc(ecc[ECC_SRC_REL])
  );

  // RECEIVE ENGINE
  kh_rx #(
      .NUM_VI    (NUM_VI),
      .NUM_RCHUNK(NUM_RCHUNK)
  ) u_rx (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[RST_RX]),
      .i_rb_req           (rb_req),
      .o_rb_rsp           (rsp_rx),
      .i_cfg              (cfg),
      .i_time             (now),
      .i_teardown         (teardown),
      .o_td_busy          (td_busy[2]),
      .o_ctr              (ctr_rx),
      .o_log_valid        (log_valid[5]),
      .i_log_ready        (log_ready[5]),
      .o_log              (log_rec[5]),
      .o_log_lost         (log_lost[5]),
      .i_rx0_valid        (rx0_valid),
      .o_rx0_ready        (rx0_ready),
      .i_rx0_flit         (rx0_flit),
      .i_rx0_arrival      (rx0_arrival),
      .i_rx0_verdict_valid(rx0_verdict_valid),
      .i_rx0_verdict_ok   (rx0_verdict_ok),
      .i_rx1_valid        (rx1_valid),
      .o_rx1_ready        (rx1_ready),
      .i_rx1_flit         (rx1_flit),
      .i_rx1_arrival      (rx1_arrival),
      .i_rx1_verdict_valid(rx1_verdict_valid),
      .i_rx1_verdict_ok   (rx1_verdict_ok),
      .o_ans_valid        (ans_rx_valid),
      .i_ans_ready        (ans_rx_ready),
      .o_ans              (ans_rx),
      .o_aw_valid         (aw_valid[2]),
      .i_aw_ready         (aw_ready[2]),
      .o_aw               (aw_req[2]),
      .o_aw_full          (aw_full[2]),
      .o_w_valid          (w_valid[2]),
      .i_w_ready          (w_ready[2]),
      .o_w                (w_beat[2]),
      .i_b_valid          (b_valid[2]),
      .i_b                (b_resp),
      .o_job_valid        (job_valid),
      .i_job_ready        (job_ready),
      .o_job              (job),
      .o_chunk_valid      (chunk_offer_valid),
      .i_chunk_ready      (chunk_offer_ready),
      .o_chunk            (chunk_offer),
      .i_open_valid       (chunk_open_valid),
      .o_open_ready       (chunk_open_ready),
      .i_open             (chunk_open),
      .o_chunk_done_valid (chunk_done_valid),
      .i_chunk_done_ready (chunk_done_ready),
      .o_chunk_done       (chunk_done),
      .i_chunk_abort_valid(chunk_abort_valid),
      .o_chunk_abort_ready(chunk_abort_ready),
      .i_chunk_abort      (chunk_abort),
      .o_ecc(ecc[ECC_SRC_RX])
  );

  // MAILBOX
  kh_mbx #(
      .NUM_VI   (NUM_VI),
      .NUM_DEDUP(NUM_DEDUP)
  ) u_mbx (
      .i_clk          (i_clk),
      .i_rst_n        (unit_rst_n[RST_MBX]),
      .i_rb_req       (rb_req),
      .o_rb_rsp       (rsp_mbx),
      .i_cfg          (cfg),
      .i_time         (now),
      .i_teardown     (teardown),
      .o_td_busy      (td_busy[3]),
      .o_ctr          (ctr_mbx),
      .o_log_valid    (log_valid[6]),
      .i_log_ready    (log_ready[6]),
      .o_log          (log_rec[6]),
      .o_log_lost     (log_lost[6]),
      .o_quiet        (mbx_quiet),
      .i_rx_valid     (mbx_valid),
      .o_rx_ready     (mbx_ready),
      .i_rx_flit      (mbx_flit),
      .i_rx_arrival   (mbx_arrival),
      .i_verdict_valid(mbx_verdict_valid),
      .i_verdict_ok   (mbx_verdict_ok),
      .o_ans_valid    (ans_mbx_valid),
      .i_ans_ready    (ans_mbx_ready),
      .o_ans          (ans_mbx),
      .o_aw_valid     (aw_valid[0]),
      .i_aw_ready     (aw_ready[0]),
      .o_aw           (aw_req[0]),
      .o_w_valid      (w_valid[0]),
      .i_w_ready      (w_ready[0]),
      .o_w            (w_beat[0]),
      .i_b_valid      (b_valid[0]),
      .i_b            (b_resp),
      .o_ecc(ecc[ECC_SRC_MBX])
  );

  // RDMA TRANSMIT
  kh_tx #(
      .NUM_VI    (NUM_VI),
      .NUM_MSG   (NUM_MSG),
      .NUM_SERVED(NUM_SERVED),
      .NUM_RCHUNK(NUM_RCHUNK)
  ) u_tx (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RST_TX]),
      .i_rb_req        (rb_req),
      .o_rb_rsp        (rsp_tx),
      .i_cfg           (cfg),
      .i_time          (now),
      .i_teardown      (teardown),
      .o_td_busy       (td_busy[5]),
      .o_td_hold       (tx_td_hold),
      .o_ctr           (ctr_tx),
      .o_log_valid     (log_valid[8]),
      .i_log_ready     (log_ready[8]),
      .o_log           (log_rec[8]),
      .o_log_lost      (log_lost[8]),
      .i_tag_valid     (tag_tx_valid),
      .o_tag_ready     (tag_tx_ready),
      .i_tag           (tag_tx),
      .i_vc_room       (tx_room),
      .o_claim_valid   (tx_claim_valid),
      .o_claim_vc      (tx_claim_vc),
      .o_claim_flits   (tx_claim_flits),
      .o_desc_valid    (tx_desc_valid),
      .i_desc_ready    (tx_desc_ready),
      .o_desc          (tx_desc),
      .o_data_valid    (tx_data_valid),
      .i_data_ready    (tx_data_ready),
      .o_data          (tx_data),
      .i_resend_valid  (tx_resend_valid),
      .o_resend_ready  (tx_resend_ready),
      .i_resend        (tx_resend),
      .o_cancel_valid  (tx_cancel_valid),
      .i_cancel_ready  (tx_cancel_ready),
      .o_cancel        (tx_cancel),
      .o_final_valid   (final_valid),
      .i_final_ready   (final_ready),
      .o_final         (final_count),
      .i_msg_stop_valid(msg_stop_valid),
      .o_msg_stop_ready(msg_stop_ready),
      .i_msg_stop      (msg_stop),
      .i_msg_done_valid(msg_done_valid),
      .o_msg_done_ready(msg_done_ready),
      .i_msg_done      (msg_done),
      .o_rsv_valid     (cq_rsv_valid),
      .o_rsv_vi        (cq_rsv_vi),
      .i_rsv_ready     (cq_rsv_ready),
      .o_rec_valid     (cq_rec_valid),
      .i_rec_ready     (cq_rec_ready),
      .o_rec           (cq_rec),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .i_chunk_valid   (chunk_offer_valid),
      .o_chunk_ready   (chunk_offer_ready),
      .i_chunk         (chunk_offer),
      .o_open_valid    (chunk_open_valid),
      .i_open_ready    (chunk_open_ready),
      .o_open          (chunk_open),
      .o_dr_valid      (rd_valid[0]),
      .i_dr_ready      (rd_ready[0]),
      .o_dr            (rd_req[0]),
      .i_dr_r_valid    (r_valid[0]),
      .i_r             (r_beat),
      .o_sr_valid      (rd_valid[1]),
      .i_sr_ready      (rd_ready[1]),
      .o_sr            (rd_req[1]),
      .i_sr_r_valid    (r_valid[1]),
      .o_ecc(ecc[ECC_SRC_TX])
  );

  // COMPLETION QUEUES
  kh_cq #(
      .NUM_VI(NUM_VI)
  ) u_cq (
      .i_clk      (i_clk),
      .i_rst_n    (unit_rst_n[RST_CQ]),
      .i_rb_req   (rb_req),
      .o_rb_rsp   (rsp_cq),
      .i_cfg      (cfg),
      .i_time     (now),
      .i_teardown (teardown),
      .o_td_busy  (td_busy[4]),
      .o_ctr      (ctr_cq),
      .o_log_valid(log_valid[7]),
      .i_log_ready(log_ready[7]),
      .o_log      (log_rec[7]),
      .o_log_lost (log_lost[7]),
      .i_rsv_valid(cq_rsv_valid),
      .i_rsv_vi   (cq_rsv_vi),
      .o_rsv_ready(cq_rsv_ready),
      .i_rec_valid(cq_rec_valid),
      .o_rec_ready(cq_rec_ready),
      .i_rec      (cq_rec),
      .o_aw_valid (aw_valid[1]),
      .i_aw_ready (aw_ready[1]),
      .o_aw       (aw_req[1]),
      .o_aw_full  (aw_full[1]),
      .o_w_valid  (w_valid[1]),
      .i_w_ready  (w_ready[1]),
      .o_w        (w_beat[1]),
      .i_b_valid  (b_valid[1]),
      .i_b        (b_resp),
      .o_ecc(ecc[ECC_SRC_CQ])
  );

  // MEMORY PORT
  kh_axi_m #(
      .NUM_RD    (2),
      .RD_CONTROL(2'b01),
      .NUM_WR    (3),
      .WR_CONTROL(3'b011)
  ) u_axi_m (
      .i_clk       (i_clk),
      .i_rst_n     (unit_rst_n[RST_AXI_M]),
      .o_m_awvalid (m_awvalid),
      .i_m_awready (i_m_awready),
      .o_m_awid    (o_m_awid),
      .o_m_awaddr  (o_m_awaddr),
      .o_m_awlen   (o_m_awlen),
      .o_m_awsize  (o_m_awsize),
      .o_m_awburst (o_m_awburst),
      .o_m_awlock  (o_m_awlock),
      .o_m_awcache (o_m_awcache),
      .o_m_awprot  (o_m_awprot),
      .o_m_awqos   (o_m_awqos),
      .o_m_awdomain(o_m_awdomain),
      .o_m_awsnoop (o_m_awsnoop),
      .o_m_awbar   (o_m_awbar),
      .o_m_awuser  (o_m_awuser),
      .o_m_wvalid  (m_wvalid),
      .i_m_wready  (i_m_wready),
      .o_m_wdata   (o_m_wdata),
      .o_m_wstrb   (o_m_wstrb),
      .o_m_wlast   (o_m_wlast),
      .i_m_bvalid  (i_m_bvalid),
      .o_m_bready  (m_bready),
      .i_m_bid     (i_m_bid),
      .i_m_bresp   (i_m_bresp),
      .i_m_buser   (i_m_buser),
      .o_m_arvalid (m_arvalid),
      .i_m_arready (i_m_arready),
      .o_m_arid    (o_m_arid),
      .o_m_araddr  (o_m_araddr),
      .o_m_arlen   (o_m_arlen),
      .o_m_arsize  (o_m_arsize),
      .o_m_arburst (o_m_arburst),
      .o_m_arlock  (o_m_arlock),
      .o_m_arcache (o_m_arcache),
      .o_m_arprot  (o_m_arprot),
      .o_m_arqos   (o_m_arqos),
      .o_m_ardomain(o_m_ardomain),
      .o_m_arsnoop (o_m_arsnoop),
      .o_m_arbar   (o_m_arbar),
      .o_m_aruser  (o_m_aruser),
      .i_m_rvalid  (i_m_rvalid),
      .o_m_rready  (m_rready),
      .i_m_rid     (i_m_rid),
      .i_m_rdata   (i_m_rdata),
      .i_m_rresp   (i_m_rresp),
      .i_m_rlast   (i_m_rlast),
      .i_m_ruser   (i_m_ruser),
      .i_rd_valid  (rd_valid),
      .o_rd_ready  (rd_ready),
      .i_rd_req    (rd_req),
      .o_r_valid   (r_valid),
      .o_r         (r_beat),
      .i_aw_valid  (aw_valid),
      .o_aw_ready  (aw_ready),
      .i_aw        (aw_req),
      .i_aw_full   (aw_full),
      .i_w_valid   (w_valid),
      .o_w_ready   (w_ready),
      .i_w         (w_beat),
      .o_b_valid   (b_valid),
      .o_b         (b_resp)
  );

  // PORT GATING
  // Valids and readys drop as the port falls, ahead of the first edge in reset, and the
  // readys stay low until the units behind them have left reset.
  assign o_s_awready = s_awready && i_rst_n;
  assign o_s_wready  = s_wready && i_rst_n;
  assign o_s_bvalid  = s_bvalid && i_rst_n;
  assign o_s_arready = s_arready && i_rst_n;
  assign o_s_rvalid  = s_rvalid && i_rst_n;
  assign o_m_awvalid = m_awvalid && i_rst_n;
  assign o_m_wvalid  = m_wvalid && i_rst_n;
  assign o_m_bready  = m_bready && i_rst_n;
  assign o_m_arvalid = m_arvalid && i_rst_n;
  assign o_m_rready  = m_rready && i_rst_n;
  assign o_tx_valid  = tx_valid && i_rst_n;
  assign o_rx_credit = rx_credit & {NUM_VC{i_rst_n}};

  // ASSERTIONS
  // Checked on both clock edges, so a valid left high by a fall of i_rst_n between
  // edges is seen within half a cycle
  a_rst_s_awready :
  assert property (@(i_clk) !i_rst_n |-> !o_s_awready);
  a_rst_s_wready :
  assert property (@(i_clk) !i_rst_n |-> !o_s_wready);
  a_rst_s_bvalid :
  assert property (@(i_clk) !i_rst_n |-> !o_s_bvalid);
  a_rst_s_arready :
  assert property (@(i_clk) !i_rst_n |-> !o_s_arready);
  a_rst_s_rvalid :
  assert property (@(i_clk) !i_rst_n |-> !o_s_rvalid);
  a_rst_m_awvalid :
  assert property (@(i_clk) !i_rst_n |-> !o_m_awvalid);
  a_rst_m_wvalid :
  assert property (@(i_clk) !i_rst_n |-> !o_m_wvalid);
  a_rst_m_bready :
  assert property (@(i_clk) !i_rst_n |-> !o_m_bready);
  a_rst_m_arvalid :
  assert property (@(i_clk) !i_rst_n |-> !o_m_arvalid);
  a_rst_m_rready :
  assert property (@(i_clk) !i_rst_n |-> !o_m_rready);
  a_rst_tx_valid :
  assert property (@(i_clk) !i_rst_n |-> !o_tx_valid);
  a_rst_rx_credit :
  assert property (@(i_clk) !i_rst_n |-> o_rx_credit == '0);

endmodule
