// Pass-through stand-in for kh_nic ports, driven and observed by the model self-tests.
module kh_env_loop
  import kh_pkg::*;
(
    // The clock and resets only pace the models, and the NIC inputs are read back by Python
    // verilator lint_off UNUSEDSIGNAL
    input logic i_clk,
    input logic nic0_i_rst_n,
    input logic nic1_i_rst_n,
    input logic nic2_i_rst_n,
    input logic nic0_i_s_awvalid,
    input logic nic0_o_s_awready_drv,
    output logic nic0_o_s_awready,
    input logic [HOST_ID_W-1:0] nic0_i_s_awid,
    input logic [HOST_ADDR_W-1:0] nic0_i_s_awaddr,
    input logic [7:0] nic0_i_s_awlen,
    input logic [2:0] nic0_i_s_awsize,
    input logic [1:0] nic0_i_s_awburst,
    input logic [2:0] nic0_i_s_awprot,
    input logic nic0_i_s_wvalid,
    input logic nic0_o_s_wready_drv,
    output logic nic0_o_s_wready,
    input logic [DATA_W-1:0] nic0_i_s_wdata,
    input logic [STRB_W-1:0] nic0_i_s_wstrb,
    input logic nic0_i_s_wlast,
    input logic nic0_o_s_bvalid_drv,
    output logic nic0_o_s_bvalid,
    input logic nic0_i_s_bready,
    input logic [HOST_ID_W-1:0] nic0_o_s_bid_drv,
    output logic [HOST_ID_W-1:0] nic0_o_s_bid,
    input logic [1:0] nic0_o_s_bresp_drv,
    output logic [1:0] nic0_o_s_bresp,
    input logic nic0_i_s_arvalid,
    input logic nic0_o_s_arready_drv,
    output logic nic0_o_s_arready,
    input logic [HOST_ID_W-1:0] nic0_i_s_arid,
    input logic [HOST_ADDR_W-1:0] nic0_i_s_araddr,
    input logic [7:0] nic0_i_s_arlen,
    input logic [2:0] nic0_i_s_arsize,
    input logic [1:0] nic0_i_s_arburst,
    input logic [2:0] nic0_i_s_arprot,
    input logic nic0_o_s_rvalid_drv,
    output logic nic0_o_s_rvalid,
    input logic nic0_i_s_rready,
    input logic [HOST_ID_W-1:0] nic0_o_s_rid_drv,
    output logic [HOST_ID_W-1:0] nic0_o_s_rid,
    input logic [DATA_W-1:0] nic0_o_s_rdata_drv,
    output logic [DATA_W-1:0] nic0_o_s_rdata,
    input logic [1:0] nic0_o_s_rresp_drv,
    output logic [1:0] nic0_o_s_rresp,
    input logic nic0_o_s_rlast_drv,
    output logic nic0_o_s_rlast,
    input logic nic0_o_m_awvalid_drv,
    output logic nic0_o_m_awvalid,
    input logic nic0_i_m_awready,
    input logic [MEM_ID_W-1:0] nic0_o_m_awid_drv,
    output logic [MEM_ID_W-1:0] nic0_o_m_awid,
    input logic [MEM_ADDR_W-1:0] nic0_o_m_awaddr_drv,
    output logic [MEM_ADDR_W-1:0] nic0_o_m_awaddr,
    input logic [7:0] nic0_o_m_awlen_drv,
    output logic [7:0] nic0_o_m_awlen,
    input logic [2:0] nic0_o_m_awsize_drv,
    output logic [2:0] nic0_o_m_awsize,
    input logic [1:0] nic0_o_m_awburst_drv,
    output logic [1:0] nic0_o_m_awburst,
    input logic nic0_o_m_awlock_drv,
    output logic nic0_o_m_awlock,
    input logic [3:0] nic0_o_m_awcache_drv,
    output logic [3:0] nic0_o_m_awcache,
    input logic [2:0] nic0_o_m_awprot_drv,
    output logic [2:0] nic0_o_m_awprot,
    input logic [3:0] nic0_o_m_awqos_drv,
    output logic [3:0] nic0_o_m_awqos,
    input logic [1:0] nic0_o_m_awdomain_drv,
    output logic [1:0] nic0_o_m_awdomain,
    input logic [2:0] nic0_o_m_awsnoop_drv,
    output logic [2:0] nic0_o_m_awsnoop,
    input logic [1:0] nic0_o_m_awbar_drv,
    output logic [1:0] nic0_o_m_awbar,
    input logic [ASID_W-1:0] nic0_o_m_awuser_drv,
    output logic [ASID_W-1:0] nic0_o_m_awuser,
    input logic nic0_o_m_wvalid_drv,
    output logic nic0_o_m_wvalid,
    input logic nic0_i_m_wready,
    input logic [DATA_W-1:0] nic0_o_m_wdata_drv,
    output logic [DATA_W-1:0] nic0_o_m_wdata,
    input logic [STRB_W-1:0] nic0_o_m_wstrb_drv,
    output logic [STRB_W-1:0] nic0_o_m_wstrb,
    input logic nic0_o_m_wlast_drv,
    output logic nic0_o_m_wlast,
    input logic nic0_i_m_bvalid,
    input logic nic0_o_m_bready_drv,
    output logic nic0_o_m_bready,
    input logic [MEM_ID_W-1:0] nic0_i_m_bid,
    input logic [1:0] nic0_i_m_bresp,
    input logic [1:0] nic0_i_m_buser,
    input logic nic0_o_m_arvalid_drv,
    output logic nic0_o_m_arvalid,
    input logic nic0_i_m_arready,
    input logic [MEM_ID_W-1:0] nic0_o_m_arid_drv,
    output logic [MEM_ID_W-1:0] nic0_o_m_arid,
    input logic [MEM_ADDR_W-1:0] nic0_o_m_araddr_drv,
    output logic [MEM_ADDR_W-1:0] nic0_o_m_araddr,
    input logic [7:0] nic0_o_m_arlen_drv,
    output logic [7:0] nic0_o_m_arlen,
    input logic [2:0] nic0_o_m_arsize_drv,
    output logic [2:0] nic0_o_m_arsize,
    input logic [1:0] nic0_o_m_arburst_drv,
    output logic [1:0] nic0_o_m_arburst,
    input logic nic0_o_m_arlock_drv,
    output logic nic0_o_m_arlock,
    input logic [3:0] nic0_o_m_arcache_drv,
    output logic [3:0] nic0_o_m_arcache,
    input logic [2:0] nic0_o_m_arprot_drv,
    output logic [2:0] nic0_o_m_arprot,
    input logic [3:0] nic0_o_m_arqos_drv,
    output logic [3:0] nic0_o_m_arqos,
    input logic [1:0] nic0_o_m_ardomain_drv,
    output logic [1:0] nic0_o_m_ardomain,
    input logic [3:0] nic0_o_m_arsnoop_drv,
    output logic [3:0] nic0_o_m_arsnoop,
    input logic [1:0] nic0_o_m_arbar_drv,
    output logic [1:0] nic0_o_m_arbar,
    input logic [ASID_W-1:0] nic0_o_m_aruser_drv,
    output logic [ASID_W-1:0] nic0_o_m_aruser,
    input logic nic0_i_m_rvalid,
    input logic nic0_o_m_rready_drv,
    output logic nic0_o_m_rready,
    input logic [MEM_ID_W-1:0] nic0_i_m_rid,
    input logic [DATA_W-1:0] nic0_i_m_rdata,
    input logic [1:0] nic0_i_m_rresp,
    input logic nic0_i_m_rlast,
    input logic [1:0] nic0_i_m_ruser,
    input logic nic0_o_tx_valid_drv,
    output logic nic0_o_tx_valid,
    input logic nic0_o_tx_vc_drv,
    output logic nic0_o_tx_vc,
    input logic nic0_o_tx_head_drv,
    output logic nic0_o_tx_head,
    input logic nic0_o_tx_tail_drv,
    output logic nic0_o_tx_tail,
    input logic [DATA_W-1:0] nic0_o_tx_data_drv,
    output logic [DATA_W-1:0] nic0_o_tx_data,
    input logic [NUM_VC-1:0] nic0_i_tx_credit,
    input logic nic0_i_rx_valid,
    input logic nic0_i_rx_vc,
    input logic nic0_i_rx_head,
    input logic nic0_i_rx_tail,
    input logic [DATA_W-1:0] nic0_i_rx_data,
    input logic [NUM_VC-1:0] nic0_o_rx_credit_drv,
    output logic [NUM_VC-1:0] nic0_o_rx_credit,
    input logic nic1_o_tx_valid_drv,
    output logic nic1_o_tx_valid,
    input logic nic1_o_tx_vc_drv,
    output logic nic1_o_tx_vc,
    input logic nic1_o_tx_head_drv,
    output logic nic1_o_tx_head,
    input logic nic1_o_tx_tail_drv,
    output logic nic1_o_tx_tail,
    input logic [DATA_W-1:0] nic1_o_tx_data_drv,
    output logic [DATA_W-1:0] nic1_o_tx_data,
    input logic [NUM_VC-1:0] nic1_i_tx_credit,
    input logic nic1_i_rx_valid,
    input logic nic1_i_rx_vc,
    input logic nic1_i_rx_head,
    input logic nic1_i_rx_tail,
    input logic [DATA_W-1:0] nic1_i_rx_data,
    input logic [NUM_VC-1:0] nic1_o_rx_credit_drv,
    output logic [NUM_VC-1:0] nic1_o_rx_credit,
    input logic nic2_o_tx_valid_drv,
    output logic nic2_o_tx_valid,
    input logic nic2_o_tx_vc_drv,
    output logic nic2_o_tx_vc,
    input logic nic2_o_tx_head_drv,
    output logic nic2_o_tx_head,
    input logic nic2_o_tx_tail_drv,
    output logic nic2_o_tx_tail,
    input logic [DATA_W-1:0] nic2_o_tx_data_drv,
    output logic [DATA_W-1:0] nic2_o_tx_data,
    input logic [NUM_VC-1:0] nic2_i_tx_credit,
    input logic nic2_i_rx_valid,
    input logic nic2_i_rx_vc,
    input logic nic2_i_rx_head,
    input logic nic2_i_rx_tail,
    input logic [DATA_W-1:0] nic2_i_rx_data,
    input logic [NUM_VC-1:0] nic2_o_rx_credit_drv,
    output logic [NUM_VC-1:0] nic2_o_rx_credit
    // verilator lint_on UNUSEDSIGNAL
);

  assign nic0_o_s_awready = nic0_o_s_awready_drv;
  assign nic0_o_s_wready = nic0_o_s_wready_drv;
  assign nic0_o_s_bvalid = nic0_o_s_bvalid_drv;
  assign nic0_o_s_bid = nic0_o_s_bid_drv;
  assign nic0_o_s_bresp = nic0_o_s_bresp_drv;
  assign nic0_o_s_arready = nic0_o_s_arready_drv;
  assign nic0_o_s_rvalid = nic0_o_s_rvalid_drv;
  assign nic0_o_s_rid = nic0_o_s_rid_drv;
  assign nic0_o_s_rdata = nic0_o_s_rdata_drv;
  assign nic0_o_s_rresp = nic0_o_s_rresp_drv;
  assign nic0_o_s_rlast = nic0_o_s_rlast_drv;
  assign nic0_o_m_awvalid = nic0_o_m_awvalid_drv;
  assign nic0_o_m_awid = nic0_o_m_awid_drv;
  assign nic0_o_m_awaddr = nic0_o_m_awaddr_drv;
  assign nic0_o_m_awlen = nic0_o_m_awlen_drv;
  assign nic0_o_m_awsize = nic0_o_m_awsize_drv;
  assign nic0_o_m_awburst = nic0_o_m_awburst_drv;
  assign nic0_o_m_awlock = nic0_o_m_awlock_drv;
  assign nic0_o_m_awcache = nic0_o_m_awcache_drv;
  assign nic0_o_m_awprot = nic0_o_m_awprot_drv;
  assign nic0_o_m_awqos = nic0_o_m_awqos_drv;
  assign nic0_o_m_awdomain = nic0_o_m_awdomain_drv;
  assign nic0_o_m_awsnoop = nic0_o_m_awsnoop_drv;
  assign nic0_o_m_awbar = nic0_o_m_awbar_drv;
  assign nic0_o_m_awuser = nic0_o_m_awuser_drv;
  assign nic0_o_m_wvalid = nic0_o_m_wvalid_drv;
  assign nic0_o_m_wdata = nic0_o_m_wdata_drv;
  assign nic0_o_m_wstrb = nic0_o_m_wstrb_drv;
  assign nic0_o_m_wlast = nic0_o_m_wlast_drv;
  assign nic0_o_m_bready = nic0_o_m_bready_drv;
  assign nic0_o_m_arvalid = nic0_o_m_arvalid_drv;
  assign nic0_o_m_arid = nic0_o_m_arid_drv;
  assign nic0_o_m_araddr = nic0_o_m_araddr_drv;
  assign nic0_o_m_arlen = nic0_o_m_arlen_drv;
  assign nic0_o_m_arsize = nic0_o_m_arsize_drv;
  assign nic0_o_m_arburst = nic0_o_m_arburst_drv;
  assign nic0_o_m_arlock = nic0_o_m_arlock_drv;
  assign nic0_o_m_arcache = nic0_o_m_arcache_drv;
  assign nic0_o_m_arprot = nic0_o_m_arprot_drv;
  assign nic0_o_m_arqos = nic0_o_m_arqos_drv;
  assign nic0_o_m_ardomain = nic0_o_m_ardomain_drv;
  assign nic0_o_m_arsnoop = nic0_o_m_arsnoop_drv;
  assign nic0_o_m_arbar = nic0_o_m_arbar_drv;
  assign nic0_o_m_aruser = nic0_o_m_aruser_drv;
  assign nic0_o_m_rready = nic0_o_m_rready_drv;
  assign nic0_o_tx_valid = nic0_o_tx_valid_drv;
  assign nic0_o_tx_vc = nic0_o_tx_vc_drv;
  assign nic0_o_tx_head = nic0_o_tx_head_drv;
  assign nic0_o_tx_tail = nic0_o_tx_tail_drv;
  assign nic0_o_tx_data = nic0_o_tx_data_drv;
  assign nic0_o_rx_credit = nic0_o_rx_credit_drv;
  assign nic1_o_tx_valid = nic1_o_tx_valid_drv;
  assign nic1_o_tx_vc = nic1_o_tx_vc_drv;
  assign nic1_o_tx_head = nic1_o_tx_head_drv;
  assign nic1_o_tx_tail = nic1_o_tx_tail_drv;
  assign nic1_o_tx_data = nic1_o_tx_data_drv;
  assign nic1_o_rx_credit = nic1_o_rx_credit_drv;
  assign nic2_o_tx_valid = nic2_o_tx_valid_drv;
  assign nic2_o_tx_vc = nic2_o_tx_vc_drv;
  assign nic2_o_tx_head = nic2_o_tx_head_drv;
  assign nic2_o_tx_tail = nic2_o_tx_tail_drv;
  assign nic2_o_tx_data = nic2_o_tx_data_drv;
  assign nic2_o_rx_credit = nic2_o_rx_credit_drv;

endmodule
