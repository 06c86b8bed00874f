// Testbench wrapper that gives kh_host_if AXI-style port names and flat fields.
module tb_host_if
  import kh_pkg::*;
#(
    parameter int unsigned NUM_VI = SMALL_NUM_VI,
    parameter int unsigned NUM_TRACK = SMALL_NUM_TRACK,
    parameter int unsigned NUM_PATH = SMALL_NUM_PATH,
    parameter int unsigned NUM_DEDUP = SMALL_NUM_DEDUP
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [  HOST_ID_W-1:0] s_axi_awid,
    input  logic [HOST_ADDR_W-1:0] s_axi_awaddr,
    input  logic [            7:0] s_axi_awlen,
    input  logic [            2:0] s_axi_awsize,
    input  logic [            1:0] s_axi_awburst,
    input  logic [            2:0] s_axi_awprot,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    input  logic [     DATA_W-1:0] s_axi_wdata,
    input  logic [     STRB_W-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,
    output logic                   s_axi_bvalid,
    input  logic                   s_axi_bready,
    output logic [  HOST_ID_W-1:0] s_axi_bid,
    output logic [            1:0] s_axi_bresp,
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    input  logic [  HOST_ID_W-1:0] s_axi_arid,
    input  logic [HOST_ADDR_W-1:0] s_axi_araddr,
    input  logic [            7:0] s_axi_arlen,
    input  logic [            2:0] s_axi_arsize,
    input  logic [            1:0] s_axi_arburst,
    input  logic [            2:0] s_axi_arprot,
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,
    output logic [  HOST_ID_W-1:0] s_axi_rid,
    output logic [     DATA_W-1:0] s_axi_rdata,
    output logic [            1:0] s_axi_rresp,
    output logic                   s_axi_rlast,

    output logic              rb_valid,
    output logic              rb_write,
    output logic              rb_priv,
    output logic [       3:0] rb_region,
    output logic [  VI_W-1:0] rb_vi,
    output logic [CHAN_W-1:0] rb_chan,
    output logic [       5:0] rb_line,
    output logic [DATA_W-1:0] rb_wdata,
    output logic [STRB_W-1:0] rb_wstrb,
    input  logic              rsp_err,
    input  logic [DATA_W-1:0] rsp_rdata,

    output logic [$bits(kh_cfg_t)-1:0] cfg,
    output logic [         TIME_W-1:0] time_now,
    input  logic                       td_busy,
    input  logic [           VI_W-1:0] td_busy_vi,
    input  logic [               15:0] path_status,
    input  logic                       mbx_quiet,
    input  logic                       td_valid,
    input  logic [           VI_W-1:0] td_vi,

    output logic [       NUM_COUNTERS-1:0] ctr,
    output logic                           log_valid,
    input  logic                           log_ready,
    output logic [$bits(kh_log_rec_t)-1:0] log_rec,
    output logic                           log_lost,
    output logic [$bits(kh_ecc_rpt_t)-1:0] ecc
);

  kh_rb_req_t   rb_req;
  kh_rb_rsp_t   rb_rsp;
  kh_cfg_t      cfg_struct;
  kh_log_rec_t  log_struct;
  kh_td_state_t td_state;
  kh_teardown_t teardown;
  kh_ecc_rpt_t  ecc_struct;

  assign rb_valid = rb_req.valid;
  assign rb_write = rb_req.write;
  assign rb_priv = rb_req.priv;
  assign rb_region = rb_req.region;
  assign rb_vi = rb_req.vi;
  assign rb_chan = rb_req.chan;
  assign rb_line = rb_req.line;
  assign rb_wdata = rb_req.wdata;
  assign rb_wstrb = rb_req.wstrb;
  assign rb_rsp = '{err: rsp_err, rdata: rsp_rdata};
  assign cfg = cfg_struct;
  assign log_rec = log_struct;
  assign td_state = '{busy: td_busy, vi: td_busy_vi};
  assign teardown = '{ecc: 1'b0, valid: td_valid, vi: td_vi};
  assign ecc = ecc_struct;

  kh_host_if #(
      .NUM_VI   (NUM_VI),
      .NUM_TRACK(NUM_TRACK),
      .NUM_PATH (NUM_PATH),
      .NUM_DEDUP(NUM_DEDUP)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_s_awvalid  (s_axi_awvalid),
      .o_s_awready  (s_axi_awready),
      .i_s_awid     (s_axi_awid),
      .i_s_awaddr   (s_axi_awaddr),
      .i_s_awlen    (s_axi_awlen),
      .i_s_awsize   (s_axi_awsize),
      .i_s_awburst  (s_axi_awburst),
      .i_s_awprot   (s_axi_awprot),
      .i_s_wvalid   (s_axi_wvalid),
      .o_s_wready   (s_axi_wready),
      .i_s_wdata    (s_axi_wdata),
      .i_s_wstrb    (s_axi_wstrb),
      .i_s_wlast    (s_axi_wlast),
      .o_s_bvalid   (s_axi_bvalid),
      .i_s_bready   (s_axi_bready),
      .o_s_bid      (s_axi_bid),
      .o_s_bresp    (s_axi_bresp),
      .i_s_arvalid  (s_axi_arvalid),
      .o_s_arready  (s_axi_arready),
      .i_s_arid     (s_axi_arid),
      .i_s_araddr   (s_axi_araddr),
      .i_s_arlen    (s_axi_arlen),
      .i_s_arsize   (s_axi_arsize),
      .i_s_arburst  (s_axi_arburst),
      .i_s_arprot   (s_axi_arprot),
      .o_s_rvalid   (s_axi_rvalid),
      .i_s_rready   (s_axi_rready),
      .o_s_rid      (s_axi_rid),
      .o_s_rdata    (s_axi_rdata),
      .o_s_rresp    (s_axi_rresp),
      .o_s_rlast    (s_axi_rlast),
      .o_rb_req     (rb_req),
      .i_rb_rsp     (rb_rsp),
      .i_rb_hold    (1'b0),
      .o_cfg        (cfg_struct),
      .o_time       (time_now),
      .i_td_state   (td_state),
      .i_path_status(path_status),
      .i_mbx_quiet  (mbx_quiet),
      .i_teardown   (teardown),
      .o_ctr        (ctr),
      .o_log_valid  (log_valid),
      .i_log_ready  (log_ready),
      .o_log        (log_struct),
      .o_log_lost   (log_lost),
      .o_ecc        (ecc_struct)
  );

endmodule
