// Testbench top: up to three NICs of one build, each with its own reset.
module kh_tb_top
  import kh_pkg::*;
#(
    parameter int unsigned NUM_NICS = 2,
    parameter int unsigned NUM_VI = SMALL_NUM_VI,
    parameter int unsigned NUM_TRACK = SMALL_NUM_TRACK,
    parameter int unsigned NUM_PATH = SMALL_NUM_PATH,
    parameter int unsigned NUM_DEDUP = SMALL_NUM_DEDUP,
    parameter int unsigned NUM_MSG = SMALL_NUM_MSG,
    parameter int unsigned NUM_RCHUNK = SMALL_NUM_RCHUNK,
    parameter int unsigned NUM_SERVED = SMALL_NUM_SERVED
) (
    input logic i_clk
);

  // Every port of NIC k is the signal n<k>_<port>, driven and read by cocotb.
  `define KH_TB_NIC(p, k) \
  logic p``_i_rst_n; \
  logic p``_i_s_awvalid; \
  logic p``_o_s_awready; \
  logic [HOST_ID_W-1:0] p``_i_s_awid; \
  logic [HOST_ADDR_W-1:0] p``_i_s_awaddr; \
  logic [7:0] p``_i_s_awlen; \
  logic [2:0] p``_i_s_awsize; \
  logic [1:0] p``_i_s_awburst; \
  logic [2:0] p``_i_s_awprot; \
  logic p``_i_s_wvalid; \
  logic p``_o_s_wready; \
  logic [DATA_W-1:0] p``_i_s_wdata; \
  logic [STRB_W-1:0] p``_i_s_wstrb; \
  logic p``_i_s_wlast; \
  logic p``_o_s_bvalid; \
  logic p``_i_s_bready; \
  logic [HOST_ID_W-1:0] p``_o_s_bid; \
  logic [1:0] p``_o_s_bresp; \
  logic p``_i_s_arvalid; \
  logic p``_o_s_arready; \
  logic [HOST_ID_W-1:0] p``_i_s_arid; \
  logic [HOST_ADDR_W-1:0] p``_i_s_araddr; \
  logic [7:0] p``_i_s_arlen; \
  logic [2:0] p``_i_s_arsize; \
  logic [1:0] p``_i_s_arburst; \
  logic [2:0] p``_i_s_arprot; \
  logic p``_o_s_rvalid; \
  logic p``_i_s_rready; \
  logic [HOST_ID_W-1:0] p``_o_s_rid; \
  logic [DATA_W-1:0] p``_o_s_rdata; \
  logic [1:0] p``_o_s_rresp; \
  logic p``_o_s_rlast; \
  logic p``_o_m_awvalid; \
  logic p``_i_m_awready; \
  logic [MEM_ID_W-1:0] p``_o_m_awid; \
  logic [MEM_ADDR_W-1:0] p``_o_m_awaddr; \
  logic [7:0] p``_o_m_awlen; \
  logic [2:0] p``_o_m_awsize; \
  logic [1:0] p``_o_m_awburst; \
  logic p``_o_m_awlock; \
  logic [3:0] p``_o_m_awcache; \
  logic [2:0] p``_o_m_awprot; \
  logic [3:0] p``_o_m_awqos; \
  logic [1:0] p``_o_m_awdomain; \
  logic [2:0] p``_o_m_awsnoop; \
  logic [1:0] p``_o_m_awbar; \
  logic [ASID_W-1:0] p``_o_m_awuser; \
  logic p``_o_m_wvalid; \
  logic p``_i_m_wready; \
  logic [DATA_W-1:0] p``_o_m_wdata; \
  logic [STRB_W-1:0] p``_o_m_wstrb; \
  logic p``_o_m_wlast; \
  logic p``_i_m_bvalid; \
  logic p``_o_m_bready; \
  logic [MEM_ID_W-1:0] p``_i_m_bid; \
  logic [1:0] p``_i_m_bresp; \
  logic [1:0] p``_i_m_buser; \
  logic p``_o_m_arvalid; \
  logic p``_i_m_arready; \
  logic [MEM_ID_W-1:0] p``_o_m_arid; \
  logic [MEM_ADDR_W-1:0] p``_o_m_araddr; \
  logic [7:0] p``_o_m_arlen; \
  logic [2:0] p``_o_m_arsize; \
  logic [1:0] p``_o_m_arburst; \
  logic p``_o_m_arlock; \
  logic [3:0] p``_o_m_arcache; \
  logic [2:0] p``_o_m_arprot; \
  logic [3:0] p``_o_m_arqos; \
  logic [1:0] p``_o_m_ardomain; \
  logic [3:0] p``_o_m_arsnoop; \
  logic [1:0] p``_o_m_arbar; \
  logic [ASID_W-1:0] p``_o_m_aruser; \
  logic p``_i_m_rvalid; \
  logic p``_o_m_rready; \
  logic [MEM_ID_W-1:0] p``_i_m_rid; \
  logic [DATA_W-1:0] p``_i_m_rdata; \
  logic [1:0] p``_i_m_rresp; \
  logic p``_i_m_rlast; \
  logic [1:0] p``_i_m_ruser; \
  logic p``_o_tx_valid; \
  logic p``_o_tx_vc; \
  logic p``_o_tx_head; \
  logic p``_o_tx_tail; \
  logic [DATA_W-1:0] p``_o_tx_data; \
  logic [NUM_VC-1:0] p``_i_tx_credit; \
  logic p``_i_rx_valid; \
  logic p``_i_rx_vc; \
  logic p``_i_rx_head; \
  logic p``_i_rx_tail; \
  logic [DATA_W-1:0] p``_i_rx_data; \
  logic [NUM_VC-1:0] p``_o_rx_credit; \
  if (NUM_NICS > k) begin : g_``p \
  kh_nic #( \
    .NUM_VI(NUM_VI), \
    .NUM_TRACK(NUM_TRACK), \
    .NUM_PATH(NUM_PATH), \
    .NUM_DEDUP(NUM_DEDUP), \
    .NUM_MSG(NUM_MSG), \
    .NUM_RCHUNK(NUM_RCHUNK), \
    .NUM_SERVED(NUM_SERVED) \
  ) u_nic ( \
    .i_clk(i_clk), \
    .i_rst_n(p``_i_rst_n), \
    .i_s_awvalid(p``_i_s_awvalid), \
    .o_s_awready(p``_o_s_awready), \
    .i_s_awid(p``_i_s_awid), \
    .i_s_awaddr(p``_i_s_awaddr), \
    .i_s_awlen(p``_i_s_awlen), \
    .i_s_awsize(p``_i_s_awsize), \
    .i_s_awburst(p``_i_s_awburst), \
    .i_s_awprot(p``_i_s_awprot), \
    .i_s_wvalid(p``_i_s_wvalid), \
    .o_s_wready(p``_o_s_wready), \
    .i_s_wdata(p``_i_s_wdata), \
    .i_s_wstrb(p``_i_s_wstrb), \
    .i_s_wlast(p``_i_s_wlast), \
    .o_s_bvalid(p``_o_s_bvalid), \
    .i_s_bready(p``_i_s_bready), \
    .o_s_bid(p``_o_s_bid), \
    .o_s_bresp(p``_o_s_bresp), \
    .i_s_arvalid(p``_i_s_arvalid), \
    .o_s_arready(p``_o_s_arready), \
    .i_s_arid(p``_i_s_arid), \
    .i_s_araddr(p``_i_s_araddr), \
    .i_s_arlen(p``_i_s_arlen), \
    .i_s_arsize(p``_i_s_arsize), \
    .i_s_arburst(p``_i_s_arburst), \
    .i_s_arprot(p``_i_s_arprot), \
    .o_s_rvalid(p``_o_s_rvalid), \
    .i_s_rready(p``_i_s_rready), \
    .o_s_rid(p``_o_s_rid), \
    .o_s_rdata(p``_o_s_rdata), \
    .o_s_rresp(p``_o_s_rresp), \
    .o_s_rlast(p``_o_s_rlast), \
    .o_m_awvalid(p``_o_m_awvalid), \
    .i_m_awready(p``_i_m_awready), \
    .o_m_awid(p``_o_m_awid), \
    .o_m_awaddr(p``_o_m_awaddr), \
    .o_m_awlen(p``_o_m_awlen), \
    .o_m_awsize(p``_o_m_awsize), \
    .o_m_awburst(p``_o_m_awburst), \
    .o_m_awlock(p``_o_m_awlock), \
    .o_m_awcache(p``_o_m_awcache), \
    .o_m_awprot(p``_o_m_awprot), \
    .o_m_awqos(p``_o_m_awqos), \
    .o_m_awdomain(p``_o_m_awdomain), \
    .o_m_awsnoop(p``_o_m_awsnoop), \
    .o_m_awbar(p``_o_m_awbar), \
    .o_m_awuser(p``_o_m_awuser), \
    .o_m_wvalid(p``_o_m_wvalid), \
    .i_m_wready(p``_i_m_wready), \
    .o_m_wdata(p``_o_m_wdata), \
    .o_m_wstrb(p``_o_m_wstrb), \
    .o_m_wlast(p``_o_m_wlast), \
    .i_m_bvalid(p``_i_m_bvalid), \
    .o_m_bready(p``_o_m_bready), \
    .i_m_bid(p``_i_m_bid), \
    .i_m_bresp(p``_i_m_bresp), \
    .i_m_buser(p``_i_m_buser), \
    .o_m_arvalid(p``_o_m_arvalid), \
    .i_m_arready(p``_i_m_arready), \
    .o_m_arid(p``_o_m_arid), \
    .o_m_araddr(p``_o_m_araddr), \
    .o_m_arlen(p``_o_m_arlen), \
    .o_m_arsize(p``_o_m_arsize), \
    .o_m_arburst(p``_o_m_arburst), \
    .o_m_arlock(p``_o_m_arlock), \
    .o_m_arcache(p``_o_m_arcache), \
    .o_m_arprot(p``_o_m_arprot), \
    .o_m_arqos(p``_o_m_arqos), \
    .o_m_ardomain(p``_o_m_ardomain), \
    .o_m_arsnoop(p``_o_m_arsnoop), \
    .o_m_arbar(p``_o_m_arbar), \
    .o_m_aruser(p``_o_m_aruser), \
    .i_m_rvalid(p``_i_m_rvalid), \
    .o_m_rready(p``_o_m_rready), \
    .i_m_rid(p``_i_m_rid), \
    .i_m_rdata(p``_i_m_rdata), \
    .i_m_rresp(p``_i_m_rresp), \
    .i_m_rlast(p``_i_m_rlast), \
    .i_m_ruser(p``_i_m_ruser), \
    .o_tx_valid(p``_o_tx_valid), \
    .o_tx_vc(p``_o_tx_vc), \
    .o_tx_head(p``_o_tx_head), \
    .o_tx_tail(p``_o_tx_tail), \
    .o_tx_data(p``_o_tx_data), \
    .i_tx_credit(p``_i_tx_credit), \
    .i_rx_valid(p``_i_rx_valid), \
    .i_rx_vc(p``_i_rx_vc), \
    .i_rx_head(p``_i_rx_head), \
    .i_rx_tail(p``_i_rx_tail), \
    .i_rx_data(p``_i_rx_data), \
    .o_rx_credit(p``_o_rx_credit) \
  ); \
  end

  `KH_TB_NIC(n0, 0)
  `KH_TB_NIC(n1, 1)
  `KH_TB_NIC(n2, 2)

  `undef KH_TB_NIC

endmodule
