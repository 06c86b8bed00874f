// Proof harness for kh_axi_m: AXI stability, outstanding limits and control grant bound.
module axi_m_prove
  import kh_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_m_awready,
    input logic                         i_m_wready,
    input logic                         i_m_bvalid,
    input logic          [MEM_ID_W-1:0] i_m_bid,
    input logic          [         1:0] i_m_bresp,
    input logic          [         1:0] i_m_buser,
    input logic                         i_m_arready,
    input logic                         i_m_rvalid,
    input logic          [MEM_ID_W-1:0] i_m_rid,
    input logic          [  DATA_W-1:0] i_m_rdata,
    input logic          [         1:0] i_m_rresp,
    input logic                         i_m_rlast,
    input logic          [         1:0] i_m_ruser,
    input logic          [         1:0] i_rd_valid,
    input kh_mem_req_t                  i_rd_req_0,
    input kh_mem_req_t                  i_rd_req_1,
    input logic          [         2:0] i_aw_valid,
    input kh_mem_req_t                  i_aw_0,
    input kh_mem_req_t                  i_aw_1,
    input kh_mem_req_t                  i_aw_2,
    input logic          [         2:0] i_aw_full,
    input logic          [         2:0] i_w_valid,
    input kh_mem_wbeat_t                i_w_0,
    input kh_mem_wbeat_t                i_w_1,
    input kh_mem_wbeat_t                i_w_2
);

  localparam int unsigned NUM_ID = 1 << MEM_ID_W;
  localparam int unsigned CONTROL_IDS = 4;  // IDs that bulk may not take

  // DUT
  logic                           o_m_awvalid;
  logic          [  MEM_ID_W-1:0] o_m_awid;
  logic          [MEM_ADDR_W-1:0] o_m_awaddr;
  logic          [           7:0] o_m_awlen;
  logic          [           2:0] o_m_awsize;
  logic          [           1:0] o_m_awburst;
  logic                           o_m_awlock;
  logic          [           3:0] o_m_awcache;
  logic          [           2:0] o_m_awprot;
  logic          [           3:0] o_m_awqos;
  logic          [           1:0] o_m_awdomain;
  logic          [           2:0] o_m_awsnoop;
  logic          [           1:0] o_m_awbar;
  logic          [    ASID_W-1:0] o_m_awuser;
  logic                           o_m_wvalid;
  logic          [    DATA_W-1:0] o_m_wdata;
  logic          [    STRB_W-1:0] o_m_wstrb;
  logic                           o_m_wlast;
  logic                           o_m_bready;
  logic                           o_m_arvalid;
  logic          [  MEM_ID_W-1:0] o_m_arid;
  logic          [MEM_ADDR_W-1:0] o_m_araddr;
  logic          [           7:0] o_m_arlen;
  logic          [           2:0] o_m_arsize;
  logic          [           1:0] o_m_arburst;
  logic                           o_m_arlock;
  logic          [           3:0] o_m_arcache;
  logic          [           2:0] o_m_arprot;
  logic          [           3:0] o_m_arqos;
  logic          [           1:0] o_m_ardomain;
  logic          [           3:0] o_m_arsnoop;
  logic          [           1:0] o_m_arbar;
  logic          [    ASID_W-1:0] o_m_aruser;
  logic                           o_m_rready;
  logic          [           1:0] o_rd_ready;
  logic          [           1:0] o_r_valid;
  kh_mem_rbeat_t                  o_r;
  logic          [           2:0] o_aw_ready;
  logic          [           2:0] o_w_ready;
  logic          [           2:0] o_b_valid;
  kh_mem_bresp_t                  o_b;

  kh_axi_m u_dut (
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
      .i_rd_valid  (i_rd_valid),
      .o_rd_ready  (o_rd_ready),
      .i_rd_req    ({i_rd_req_0, i_rd_req_1}),
      .o_r_valid   (o_r_valid),
      .o_r         (o_r),
      .i_aw_valid  (i_aw_valid),
      .o_aw_ready  (o_aw_ready),
      .i_aw        ({i_aw_0, i_aw_1, i_aw_2}),
      .i_aw_full   (i_aw_full),
      .i_w_valid   (i_w_valid),
      .o_w_ready   (o_w_ready),
      .i_w         ({i_w_0, i_w_1, i_w_2}),
      .o_b_valid   (o_b_valid),
      .o_b         (o_b)
  );

  // Internal state named by the induction lemmas, connected by the proof script
  wire [NUM_ID-1:0] probe_rd_free;
  wire [NUM_ID-1:0] probe_wr_free;

  // RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // MEMORY SIDE MODEL
  // IDs held at the port, set at the address handshake, cleared by the last R beat or the B
  logic [NUM_ID-1:0] port_rd_busy_r;
  logic [NUM_ID-1:0] port_wr_busy_r;
  logic ar_take;
  logic aw_take;
  logic r_end;
  logic b_take;

  assign ar_take = o_m_arvalid && i_m_arready;
  assign aw_take = o_m_awvalid && i_m_awready;
  assign r_end   = i_m_rvalid && i_m_rlast;
  assign b_take  = i_m_bvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_rd_busy_r <= '0;
      port_wr_busy_r <= '0;
    end else begin
      port_rd_busy_r <= (port_rd_busy_r & ~(r_end ? NUM_ID'(1) << i_m_rid : '0)) |
          (ar_take ? NUM_ID'(1) << o_m_arid : '0);
      port_wr_busy_r <= (port_wr_busy_r & ~(b_take ? NUM_ID'(1) << i_m_bid : '0)) |
          (aw_take ? NUM_ID'(1) << o_m_awid : '0);
    end
  end

  // Responses come only for bursts the port holds
  always_comb begin
    if (started_r && i_rst_n) begin
      if (i_m_rvalid) begin
        assume (port_rd_busy_r[i_m_rid]);
      end
      if (i_m_bvalid) begin
        assume (port_wr_busy_r[i_m_bid]);
      end
    end
  end

`ifdef CHECK_STABLE
  // VALID AND PAYLOAD HELD UNTIL READY
  // Every AR and AW field: ID, address, length, size, burst, lock, cache, prot, QoS, domain,
  // snoop, barrier and user
  localparam int unsigned AR_W = MEM_ID_W + MEM_ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 2 + 4 + 2
      + ASID_W;
  localparam int unsigned AW_W = AR_W - 1;  // AWSNOOP is one bit narrower
  localparam int unsigned W_W = DATA_W + STRB_W + 1;

  logic            ar_wait_r;
  logic            aw_wait_r;
  logic            w_wait_r;
  logic [AR_W-1:0] ar_payload_r;
  logic [AW_W-1:0] aw_payload_r;
  logic [ W_W-1:0] w_payload_r;
  logic [AR_W-1:0] ar_payload;
  logic [AW_W-1:0] aw_payload;
  logic [ W_W-1:0] w_payload;

  assign ar_payload = {
    o_m_arid,
    o_m_araddr,
    o_m_arlen,
    o_m_arsize,
    o_m_arburst,
    o_m_arlock,
    o_m_arcache,
    o_m_arprot,
    o_m_arqos,
    o_m_ardomain,
    o_m_arsnoop,
    o_m_arbar,
    o_m_aruser
  };
  assign aw_payload = {
    o_m_awid,
    o_m_awaddr,
    o_m_awlen,
    o_m_awsize,
    o_m_awburst,
    o_m_awlock,
    o_m_awcache,
    o_m_awprot,
    o_m_awqos,
    o_m_awdomain,
    o_m_awsnoop,
    o_m_awbar,
    o_m_awuser
  };
  assign w_payload = {o_m_wdata, o_m_wstrb, o_m_wlast};

  always_ff @(posedge i_clk) begin
    ar_wait_r    <= i_rst_n && o_m_arvalid && !i_m_arready;
    aw_wait_r    <= i_rst_n && o_m_awvalid && !i_m_awready;
    w_wait_r     <= i_rst_n && o_m_wvalid && !i_m_wready;
    ar_payload_r <= ar_payload;
    aw_payload_r <= aw_payload;
    w_payload_r  <= w_payload;
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      if (ar_wait_r) begin
        assert (o_m_arvalid && ar_payload == ar_payload_r);
      end
      if (aw_wait_r) begin
        assert (o_m_awvalid && aw_payload == aw_payload_r);
      end
      if (w_wait_r) begin
        assert (o_m_wvalid && w_payload == w_payload_r);
      end
    end
  end
`endif

`ifndef CHECK_STABLE
  // AT MOST 32 READS AND 32 WRITES
  // An address never carries an ID that the port still holds, so every outstanding burst has
  // its own ID of the 32
  wire [MEM_ID_W:0] probe_rd_out;
  wire [MEM_ID_W:0] probe_wr_out;

  always_comb begin
    if (started_r && i_rst_n) begin
      if (ar_take) begin
        assert (!port_rd_busy_r[o_m_arid]);
      end
      if (aw_take) begin
        assert (!port_wr_busy_r[o_m_awid]);
      end

      // Lemmas: an ID held at the port, or waiting in the address register, is not in the pool,
      // and the unit's outstanding counts match its pools
      assert ((port_rd_busy_r & probe_rd_free) == '0);
      assert ((port_wr_busy_r & probe_wr_free) == '0);
      if (o_m_arvalid) begin
        assert (!probe_rd_free[o_m_arid] && !port_rd_busy_r[o_m_arid]);
      end
      if (o_m_awvalid) begin
        assert (!probe_wr_free[o_m_awid] && !port_wr_busy_r[o_m_awid]);
      end
`ifdef CHECK_CONTROL
      assert (32'(probe_rd_out) + $countones(probe_rd_free) == NUM_ID);
      assert (32'(probe_wr_out) + $countones(probe_wr_free) == NUM_ID);
`endif
    end
  end
`endif

`ifdef CHECK_CONTROL
  // CONTROL GRANT BOUND
  // Bulk never takes one of the last four free IDs, nor an order entry past the second, and a
  // control request waits at most one grant of the other control client once the address
  // register can take an address, an ID is free and the order FIFO has room
  wire  [3:0] probe_order_count;
  wire        probe_order_ready;
  wire  [1:0] probe_wr_pointer;  // control write arbiter
  logic [1:0] wait_wr_r                                  [2];
  logic [1:0] wait_rd_r;
  logic       wr_room;
  logic       rd_room;

  assign wr_room = (!o_m_awvalid || i_m_awready) && probe_wr_free != '0 && probe_order_ready;
  assign rd_room = (!o_m_arvalid || i_m_arready) && probe_rd_free != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_wr_r[0] <= '0;
      wait_wr_r[1] <= '0;
      wait_rd_r    <= '0;
    end else begin
      for (int client = 0; client < 2; client++) begin
        if (!(i_aw_valid[client] && i_w_valid[client]) || o_aw_ready[client]) begin
          wait_wr_r[client] <= '0;
        end else if (wr_room && wait_wr_r[client] != 2'd3) begin
          wait_wr_r[client] <= wait_wr_r[client] + 1'b1;
        end
      end
      if (!i_rd_valid[0] || o_rd_ready[0]) begin
        wait_rd_r <= '0;
      end else if (rd_room && wait_rd_r != 2'd3) begin
        wait_rd_r <= wait_rd_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (wait_wr_r[0] <= 2'd1);
      assert (wait_wr_r[1] <= 2'd1);
      assert (wait_rd_r == 2'd0);

      // Lemmas: the pointer names a client, and a client that lost a turn is next in line
      assert (probe_wr_pointer <= 2'd2);
      if (wait_wr_r[0] == 2'd1) begin
        assert (probe_wr_pointer != 2'd1 && wait_wr_r[1] == 2'd0);
      end
      if (wait_wr_r[1] == 2'd1) begin
        assert (probe_wr_pointer == 2'd1);
      end
      if (o_aw_ready[2]) begin
        assert ($countones(probe_wr_free) > CONTROL_IDS && probe_order_count < 4'd2);
      end
      if (o_rd_ready[1]) begin
        assert ($countones(probe_rd_free) > CONTROL_IDS);
      end
    end
  end
`endif

endmodule
