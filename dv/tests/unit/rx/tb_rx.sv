// Testbench top for kh_rx: the receive engine behind the real memory master.
module tb_rx
  import kh_pkg::*;
#(
    parameter int unsigned NUM_VI = SMALL_NUM_VI
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  kh_rb_req_t                    i_rb_req,
    output kh_rb_rsp_t                    o_rb_rsp,
    input  kh_cfg_t                       i_cfg,
    input  logic         [    TIME_W-1:0] i_time,
    input  kh_teardown_t                  i_teardown,
    output logic                          o_td_busy,
    output kh_ctr_vec_t                   o_ctr,
    output logic                          o_log_valid,
    input  logic                          i_log_ready,
    output kh_log_rec_t                   o_log,
    output logic                          o_log_lost,
    input  logic                          i_rx0_valid,
    output logic                          o_rx0_ready,
    input  kh_rx_flit_t                   i_rx0_flit,
    input  logic         [    TIME_W-1:0] i_rx0_arrival,
    input  logic                          i_rx0_verdict_valid,
    input  logic                          i_rx0_verdict_ok,
    input  logic                          i_rx1_valid,
    output logic                          o_rx1_ready,
    input  kh_rx_flit_t                   i_rx1_flit,
    input  logic         [    TIME_W-1:0] i_rx1_arrival,
    input  logic                          i_rx1_verdict_valid,
    input  logic                          i_rx1_verdict_ok,
    output logic                          o_ans_valid,
    input  logic                          i_ans_ready,
    output kh_answer_t                    o_ans,
    output logic                          o_m_awvalid,
    input  logic                          i_m_awready,
    output logic         [  MEM_ID_W-1:0] o_m_awid,
    output logic         [MEM_ADDR_W-1:0] o_m_awaddr,
    output logic         [           7:0] o_m_awlen,
    output logic         [           2:0] o_m_awsize,
    output logic         [           1:0] o_m_awburst,
    output logic                          o_m_awlock,
    output logic         [           3:0] o_m_awcache,
    output logic         [           2:0] o_m_awprot,
    output logic         [           3:0] o_m_awqos,
    output logic         [           1:0] o_m_awdomain,
    output logic         [           2:0] o_m_awsnoop,
    output logic         [           1:0] o_m_awbar,
    output logic         [    ASID_W-1:0] o_m_awuser,
    output logic                          o_m_wvalid,
    input  logic                          i_m_wready,
    output logic         [    DATA_W-1:0] o_m_wdata,
    output logic         [    STRB_W-1:0] o_m_wstrb,
    output logic                          o_m_wlast,
    input  logic                          i_m_bvalid,
    output logic                          o_m_bready,
    input  logic         [  MEM_ID_W-1:0] i_m_bid,
    input  logic         [           1:0] i_m_bresp,
    input  logic         [           1:0] i_m_buser,
    output logic                          o_m_arvalid,
    input  logic                          i_m_arready,
    output logic         [  MEM_ID_W-1:0] o_m_arid,
    output logic         [MEM_ADDR_W-1:0] o_m_araddr,
    output logic         [           7:0] o_m_arlen,
    output logic         [           2:0] o_m_arsize,
    output logic         [           1:0] o_m_arburst,
    output logic                          o_m_arlock,
    output logic         [           3:0] o_m_arcache,
    output logic         [           2:0] o_m_arprot,
    output logic         [           3:0] o_m_arqos,
    output logic         [           1:0] o_m_ardomain,
    output logic         [           3:0] o_m_arsnoop,
    output logic         [           1:0] o_m_arbar,
    output logic         [    ASID_W-1:0] o_m_aruser,
    input  logic                          i_m_rvalid,
    output logic                          o_m_rready,
    input  logic         [  MEM_ID_W-1:0] i_m_rid,
    input  logic         [    DATA_W-1:0] i_m_rdata,
    input  logic         [           1:0] i_m_rresp,
    input  logic                          i_m_rlast,
    input  logic         [           1:0] i_m_ruser
);

  localparam int unsigned NUM_RD = 2;
  localparam int unsigned NUM_WR = 3;
  localparam int unsigned RXW = 2;

  logic                       aw_valid;
  logic                       aw_ready;
  kh_mem_req_t                aw;
  logic                       aw_full;
  logic                       w_valid;
  logic                       w_ready;
  kh_mem_wbeat_t              w;
  logic          [NUM_WR-1:0] b_valid;
  kh_mem_bresp_t              b;
  logic          [NUM_WR-1:0] aw_ready_all;
  logic          [NUM_WR-1:0] w_ready_all;
  kh_mem_req_t                rd_req       [NUM_RD];
  kh_mem_req_t                aw_all       [NUM_WR];
  kh_mem_wbeat_t              w_all        [NUM_WR];
  logic          [NUM_RD-1:0] rd_ready;
  logic          [NUM_RD-1:0] r_valid;
  kh_mem_rbeat_t              r;

  assign rd_req = '{default: '0};
  assign aw_all = '{'0, '0, aw};
  assign w_all = '{'0, '0, w};
  assign aw_ready = aw_ready_all[RXW];
  assign w_ready = w_ready_all[RXW];

  kh_rx #(
      .NUM_VI(NUM_VI)
  ) u_rx (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rb_req           (i_rb_req),
      .o_rb_rsp           (o_rb_rsp),
      .i_cfg              (i_cfg),
      .i_time             (i_time),
      .i_teardown         (i_teardown),
      .o_td_busy          (o_td_busy),
      .o_ctr              (o_ctr),
      .o_log_valid        (o_log_valid),
      .i_log_ready        (i_log_ready),
      .o_log              (o_log),
      .o_log_lost         (o_log_lost),
      .i_rx0_valid        (i_rx0_valid),
      .o_rx0_ready        (o_rx0_ready),
      .i_rx0_flit         (i_rx0_flit),
      .i_rx0_arrival      (i_rx0_arrival),
      .i_rx0_verdict_valid(i_rx0_verdict_valid),
      .i_rx0_verdict_ok   (i_rx0_verdict_ok),
      .i_rx1_valid        (i_rx1_valid),
      .o_rx1_ready        (o_rx1_ready),
      .i_rx1_flit         (i_rx1_flit),
      .i_rx1_arrival      (i_rx1_arrival),
      .i_rx1_verdict_valid(i_rx1_verdict_valid),
      .i_rx1_verdict_ok   (i_rx1_verdict_ok),
      .o_ans_valid        (o_ans_valid),
      .i_ans_ready        (i_ans_ready),
      .o_ans              (o_ans),
      .o_aw_valid         (aw_valid),
      .i_aw_ready         (aw_ready),
      .o_aw               (aw),
      .o_aw_full          (aw_full),
      .o_w_valid          (w_valid),
      .i_w_ready          (w_ready),
      .o_w                (w),
      .i_b_valid          (b_valid[RXW]),
      .i_b                (b)
  );

  kh_axi_m u_axi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_m_awvalid (o_m_awvalid),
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
      .o_m_wvalid  (o_m_wvalid),
      .i_m_wready  (i_m_wready),
      .o_m_wdata   (o_m_wdata),
      .o_m_wstrb   (o_m_wstrb),
      .o_m_wlast   (o_m_wlast),
      .i_m_bvalid  (i_m_bvalid),
      .o_m_bready  (o_m_bready),
      .i_m_bid     (i_m_bid),
      .i_m_bresp   (i_m_bresp),
      .i_m_buser   (i_m_buser),
      .o_m_arvalid (o_m_arvalid),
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
      .o_m_rready  (o_m_rready),
      .i_m_rid     (i_m_rid),
      .i_m_rdata   (i_m_rdata),
      .i_m_rresp   (i_m_rresp),
      .i_m_rlast   (i_m_rlast),
      .i_m_ruser   (i_m_ruser),
      .i_rd_valid  ('0),
      .o_rd_ready  (rd_ready),
      .i_rd_req    (rd_req),
      .o_r_valid   (r_valid),
      .o_r         (r),
      .i_aw_valid  ({aw_valid, 2'b00}),
      .o_aw_ready  (aw_ready_all),
      .i_aw        (aw_all),
      .i_aw_full   ({aw_full, 2'b00}),
      .i_w_valid   ({w_valid, 2'b00}),
      .o_w_ready   (w_ready_all),
      .i_w         (w_all),
      .o_b_valid   (b_valid),
      .o_b         (b)
  );

endmodule
