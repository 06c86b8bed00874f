// Reset check of the gate netlist started from an unknown state.
`timescale 1ns / 1ps
module kh_reset_x_tb
  import kh_pkg::*;
#(
    parameter int RESET_CYCLES = 8,
    parameter int CHECK_CYCLES = 64
);

  logic clk = 1'b0;
  logic rst_n;

  // HOST PORT
  logic s_awready, s_wready, s_bvalid, s_arready, s_rvalid, s_rlast;
  logic [HOST_ID_W-1:0] s_bid, s_rid;
  logic [1:0] s_bresp, s_rresp;
  logic [DATA_W-1:0] s_rdata;

  // MEMORY PORT
  logic m_awvalid, m_awlock, m_wvalid, m_wlast, m_bready, m_arvalid, m_arlock, m_rready;
  logic [MEM_ID_W-1:0] m_awid, m_arid;
  logic [MEM_ADDR_W-1:0] m_awaddr, m_araddr;
  logic [7:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize, m_awprot, m_arprot, m_awsnoop;
  logic [1:0] m_awburst, m_arburst, m_awdomain, m_ardomain, m_awbar, m_arbar;
  logic [3:0] m_awcache, m_arcache, m_awqos, m_arqos, m_arsnoop;
  logic [ASID_W-1:0] m_awuser, m_aruser;
  logic [DATA_W-1:0] m_wdata;
  logic [STRB_W-1:0] m_wstrb;

  // FABRIC PORT
  logic tx_valid, tx_vc, tx_head, tx_tail;
  logic [DATA_W-1:0] tx_data;
  logic [NUM_VC-1:0] rx_credit;

  always #1.25 clk = ~clk;

  // Every input is idle and known, and the netlist's flops and macros start at X
  kh_nic u_nic (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_s_awvalid (1'b0),
      .o_s_awready (s_awready),
      .i_s_awid    ('0),
      .i_s_awaddr  ('0),
      .i_s_awlen   ('0),
      .i_s_awsize  ('0),
      .i_s_awburst ('0),
      .i_s_awprot  ('0),
      .i_s_wvalid  (1'b0),
      .o_s_wready  (s_wready),
      .i_s_wdata   ('0),
      .i_s_wstrb   ('0),
      .i_s_wlast   (1'b0),
      .o_s_bvalid  (s_bvalid),
      .i_s_bready  (1'b1),
      .o_s_bid     (s_bid),
      .o_s_bresp   (s_bresp),
      .i_s_arvalid (1'b0),
      .o_s_arready (s_arready),
      .i_s_arid    ('0),
      .i_s_araddr  ('0),
      .i_s_arlen   ('0),
      .i_s_arsize  ('0),
      .i_s_arburst ('0),
      .i_s_arprot  ('0),
      .o_s_rvalid  (s_rvalid),
      .i_s_rready  (1'b1),
      .o_s_rid     (s_rid),
      .o_s_rdata   (s_rdata),
      .o_s_rresp   (s_rresp),
      .o_s_rlast   (s_rlast),
      .o_m_awvalid (m_awvalid),
      .i_m_awready (1'b1),
      .o_m_awid    (m_awid),
      .o_m_awaddr  (m_awaddr),
      .o_m_awlen   (m_awlen),
      .o_m_awsize  (m_awsize),
      .o_m_awburst (m_awburst),
      .o_m_awlock  (m_awlock),
      .o_m_awcache (m_awcache),
      .o_m_awprot  (m_awprot),
      .o_m_awqos   (m_awqos),
      .o_m_awdomain(m_awdomain),
      .o_m_awsnoop (m_awsnoop),
      .o_m_awbar   (m_awbar),
      .o_m_awuser  (m_awuser),
      .o_m_wvalid  (m_wvalid),
      .i_m_wready  (1'b1),
      .o_m_wdata   (m_wdata),
      .o_m_wstrb   (m_wstrb),
      .o_m_wlast   (m_wlast),
      .i_m_bvalid  (1'b0),
      .o_m_bready  (m_bready),
      .i_m_bid     ('0),
      .i_m_bresp   ('0),
      .i_m_buser   ('0),
      .o_m_arvalid (m_arvalid),
      .i_m_arready (1'b1),
      .o_m_arid    (m_arid),
      .o_m_araddr  (m_araddr),
      .o_m_arlen   (m_arlen),
      .o_m_arsize  (m_arsize),
      .o_m_arburst (m_arburst),
      .o_m_arlock  (m_arlock),
      .o_m_arcache (m_arcache),
      .o_m_arprot  (m_arprot),
      .o_m_arqos   (m_arqos),
      .o_m_ardomain(m_ardomain),
      .o_m_arsnoop (m_arsnoop),
      .o_m_arbar   (m_arbar),
      .o_m_aruser  (m_aruser),
      .i_m_rvalid  (1'b0),
      .o_m_rready  (m_rready),
      .i_m_rid     ('0),
      .i_m_rdata   ('0),
      .i_m_rresp   ('0),
      .i_m_rlast   (1'b0),
      .i_m_ruser   ('0),
      .o_tx_valid  (tx_valid),
      .o_tx_vc     (tx_vc),
      .o_tx_head   (tx_head),
      .o_tx_tail   (tx_tail),
      .o_tx_data   (tx_data),
      .i_tx_credit ('0),
      .i_rx_valid  (1'b0),
      .i_rx_vc     (1'b0),
      .i_rx_head   (1'b0),
      .i_rx_tail   (1'b0),
      .i_rx_data   ('0),
      .o_rx_credit (rx_credit)
  );

  // CONTROL OUTPUTS
  int errors = 0;

  task automatic expect_known(input string name, input logic [1:0] value, input int cycle);
    if ($isunknown(value)) begin
      if (errors < 40) begin
        $display("unknown: %s = %b, cycle %0d after reset", name, value, cycle);
      end
      errors++;
    end
  endtask

  task automatic check_known(input int cycle);
    expect_known("o_s_awready", {1'b0, s_awready}, cycle);
    expect_known("o_s_wready", {1'b0, s_wready}, cycle);
    expect_known("o_s_bvalid", {1'b0, s_bvalid}, cycle);
    expect_known("o_s_bresp", s_bresp, cycle);
    expect_known("o_s_arready", {1'b0, s_arready}, cycle);
    expect_known("o_s_rvalid", {1'b0, s_rvalid}, cycle);
    expect_known("o_s_rresp", s_rresp, cycle);
    expect_known("o_m_awvalid", {1'b0, m_awvalid}, cycle);
    expect_known("o_m_wvalid", {1'b0, m_wvalid}, cycle);
    expect_known("o_m_wlast", {1'b0, m_wlast}, cycle);
    expect_known("o_m_bready", {1'b0, m_bready}, cycle);
    expect_known("o_m_arvalid", {1'b0, m_arvalid}, cycle);
    expect_known("o_m_rready", {1'b0, m_rready}, cycle);
    expect_known("o_tx_valid", {1'b0, tx_valid}, cycle);
    expect_known("o_rx_credit", rx_credit, cycle);
  endtask

  // Every valid and ready output is low while reset is low, from X flops on
  task automatic check_low(input int cycle);
    logic [11:0] handshake;
    handshake = {
      s_awready,
      s_wready,
      s_bvalid,
      s_arready,
      s_rvalid,
      m_awvalid,
      m_wvalid,
      m_bready,
      m_arvalid,
      m_rready,
      tx_valid,
      rx_credit != '0
    };
    if (handshake !== '0) begin
      $display("not low in reset: handshake outputs %b, reset cycle %0d", handshake, cycle);
      errors++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      #0.1 check_low(cycle);
      @(posedge clk);
    end
    #0.5 rst_n = 1'b1;

    // From the first edge without reset on
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      #0.1 check_known(cycle);
      @(posedge clk);
    end

    if (errors == 0) begin
      $display(
          "PASS: handshake outputs low in reset, 15 control outputs known for %0d cycles after",
          CHECK_CYCLES);
    end else begin
      $display("FAIL: %0d unknown control output samples", errors);
    end
    $finish;
  end

endmodule
