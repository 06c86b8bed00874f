// Memory master: client arbitration, AXI ID pools and response routing.
module kh_axi_m
  import kh_pkg::*;
#(
    parameter int unsigned NUM_RD = 2,
    parameter logic [NUM_RD-1:0] RD_CONTROL = 2'b01,
    parameter int unsigned NUM_WR = 3,
    parameter logic [NUM_WR-1:0] WR_CONTROL = 3'b011
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // AW
    output logic                           o_m_awvalid,
    input  logic                           i_m_awready,
    output logic          [  MEM_ID_W-1:0] o_m_awid,
    output logic          [MEM_ADDR_W-1:0] o_m_awaddr,
    output logic          [           7:0] o_m_awlen,
    output logic          [           2:0] o_m_awsize,
    output logic          [           1:0] o_m_awburst,
    output logic                           o_m_awlock,
    output logic          [           3:0] o_m_awcache,
    output logic          [           2:0] o_m_awprot,
    output logic          [           3:0] o_m_awqos,
    output logic          [           1:0] o_m_awdomain,
    output logic          [           2:0] o_m_awsnoop,
    output logic          [           1:0] o_m_awbar,
    output logic          [    ASID_W-1:0] o_m_awuser,
    // W
    output logic                           o_m_wvalid,
    input  logic                           i_m_wready,
    output logic          [    DATA_W-1:0] o_m_wdata,
    output logic          [    STRB_W-1:0] o_m_wstrb,
    output logic                           o_m_wlast,
    // B
    input  logic                           i_m_bvalid,
    output logic                           o_m_bready,
    input  logic          [  MEM_ID_W-1:0] i_m_bid,
    input  logic          [           1:0] i_m_bresp,
    input  logic          [           1:0] i_m_buser,
    // AR
    output logic                           o_m_arvalid,
    input  logic                           i_m_arready,
    output logic          [  MEM_ID_W-1:0] o_m_arid,
    output logic          [MEM_ADDR_W-1:0] o_m_araddr,
    output logic          [           7:0] o_m_arlen,
    output logic          [           2:0] o_m_arsize,
    output logic          [           1:0] o_m_arburst,
    output logic                           o_m_arlock,
    output logic          [           3:0] o_m_arcache,
    output logic          [           2:0] o_m_arprot,
    output logic          [           3:0] o_m_arqos,
    output logic          [           1:0] o_m_ardomain,
    output logic          [           3:0] o_m_arsnoop,
    output logic          [           1:0] o_m_arbar,
    output logic          [    ASID_W-1:0] o_m_aruser,
    // R
    input  logic                           i_m_rvalid,
    output logic                           o_m_rready,
    input  logic          [  MEM_ID_W-1:0] i_m_rid,
    input  logic          [    DATA_W-1:0] i_m_rdata,
    input  logic          [           1:0] i_m_rresp,
    input  logic                           i_m_rlast,
    input  logic          [           1:0] i_m_ruser,
    // Read clients
    input  logic          [    NUM_RD-1:0] i_rd_valid,
    output logic          [    NUM_RD-1:0] o_rd_ready,
    input  kh_mem_req_t                    i_rd_req    [NUM_RD],
    output logic          [    NUM_RD-1:0] o_r_valid,
    output kh_mem_rbeat_t                  o_r,
    // Write clients
    input  logic          [    NUM_WR-1:0] i_aw_valid,
    output logic          [    NUM_WR-1:0] o_aw_ready,
    input  kh_mem_req_t                    i_aw        [NUM_WR],
    input  logic          [    NUM_WR-1:0] i_aw_full,             // every beat has all strobes
    input  logic          [    NUM_WR-1:0] i_w_valid,
    output logic          [    NUM_WR-1:0] o_w_ready,
    input  kh_mem_wbeat_t                  i_w         [NUM_WR],
    output logic          [    NUM_WR-1:0] o_b_valid,
    output kh_mem_bresp_t                  o_b
);

  localparam int unsigned NUM_ID = 1 << MEM_ID_W;
  localparam int unsigned RD_SEL_W = NUM_RD > 1 ? $clog2(NUM_RD) : 1;
  localparam int unsigned WR_SEL_W = NUM_WR > 1 ? $clog2(NUM_WR) : 1;
  localparam int unsigned ORDER_DEPTH = 8;  // AWs granted ahead of their W
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned ORDER_BULK_MAX = 2;  // order entries bulk may fill
  localparam int unsigned CONTROL_IDS = 4;  // IDs that bulk may not take
  localparam int unsigned OUT_W = MEM_ID_W + 1;

  localparam logic [2:0] AXSIZE_64B = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_WB = 4'b1111;
  localparam logic [2:0] PROT_DATA = 3'b010;
  localparam logic [1:0] DOMAIN_INNER = 2'b01;
  localparam logic [2:0] SNOOP_WRITE_UNIQUE = 3'b000;
  localparam logic [2:0] SNOOP_WRITE_LINE_UNIQUE = 3'b001;
  localparam logic [3:0] SNOOP_READ_ONCE = 4'b0000;
  localparam logic [1:0] RESP_ERR_BIT = 2'b10;  // SLVERR and DECERR both have bit 1

  // Lowest set bit of an ID pool
  function automatic logic [MEM_ID_W-1:0] first_free(input logic [NUM_ID-1:0] pool);
    logic [MEM_ID_W-1:0] index;
    index = '0;
    for (int id = NUM_ID - 1; id >= 0; id--) begin
      if (pool[id]) begin
        index = MEM_ID_W'(id);
      end
    end
    return index;
  endfunction

  function automatic kh_mem_fault_e fault_code(input logic [1:0] user, input logic [1:0] resp);
    kh_mem_fault_e fault;
    if (user != 2'b00) begin
      fault = kh_mem_fault_e'(user);
    end else begin
      fault = ((resp & RESP_ERR_BIT) != 2'b00) ? MFLT_OTHER : MFLT_NONE;
    end
    return fault;
  endfunction

  // FIXED SIGNALLING
  assign o_m_awsize = AXSIZE_64B;
  assign o_m_awburst = BURST_INCR;
  assign o_m_awlock = 1'b0;
  assign o_m_awcache = CACHE_WB;
  assign o_m_awprot = PROT_DATA;
  assign o_m_awdomain = DOMAIN_INNER;
  assign o_m_awbar = 2'b00;
  assign o_m_arsize = AXSIZE_64B;
  assign o_m_arburst = BURST_INCR;
  assign o_m_arlock = 1'b0;
  assign o_m_arcache = CACHE_WB;
  assign o_m_arprot = PROT_DATA;
  assign o_m_ardomain = DOMAIN_INNER;
  assign o_m_arsnoop = SNOOP_READ_ONCE;
  assign o_m_arbar = 2'b00;

  // Every client asks only with room for its responses
  assign o_m_rready = i_rst_n;
  assign o_m_bready = i_rst_n;

  // ====================================================================
  // READ REQUESTS
  // ====================================================================
  logic          [          NUM_ID-1:0] rd_free_r;
  logic          [        RD_SEL_W-1:0] rd_client_r      [NUM_ID];
  logic          [MEM_CLIENT_TAG_W-1:0] rd_tag_r         [NUM_ID];
  kh_mem_fault_e                        rd_fault_r       [NUM_ID];  // sticky over a burst

  logic                                 ar_valid_r;
  logic                                 ar_room;
  logic          [          NUM_RD-1:0] rd_control_req;
  logic          [          NUM_RD-1:0] rd_bulk_req;
  logic                                 rd_control_any;
  logic          [          NUM_RD-1:0] rd_control_grant;
  logic          [          NUM_RD-1:0] rd_bulk_grant;
  logic          [        RD_SEL_W-1:0] rd_control_index;
  logic          [        RD_SEL_W-1:0] rd_bulk_index;
  logic                                 rd_bulk_any;
  logic                                 rd_take;
  logic          [        RD_SEL_W-1:0] rd_sel;
  logic          [        MEM_ID_W-1:0] rd_id;

  // Bulk leaves IDs free for the control class, so a control request waits only for the port
  logic          [           OUT_W-1:0] rd_out_r;
  logic                                 rd_bulk_ok;

  assign rd_bulk_ok = 32'(rd_out_r) < NUM_ID - CONTROL_IDS;
  assign rd_control_req = i_rd_valid & RD_CONTROL;
  assign rd_bulk_req = i_rd_valid & ~RD_CONTROL & {NUM_RD{rd_bulk_ok}};
  assign ar_room = i_rst_n && (!ar_valid_r || i_m_arready) && (rd_free_r != '0);
  assign rd_id = first_free(rd_free_r);

  kh_rr_arb #(
      .N(NUM_RD)
  ) u_rd_control_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (rd_control_req),
      .i_accept     (ar_room && rd_control_any),
      .o_grant      (rd_control_grant),
      .o_grant_index(rd_control_index),
      .o_valid      (rd_control_any)
  );

  kh_rr_arb #(
      .N(NUM_RD)
  ) u_rd_bulk_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (rd_bulk_req),
      .i_accept     (ar_room && !rd_control_any && rd_bulk_any),
      .o_grant      (rd_bulk_grant),
      .o_grant_index(rd_bulk_index),
      .o_valid      (rd_bulk_any)
  );

  assign rd_take = ar_room && (rd_control_any || rd_bulk_any);
  assign rd_sel = rd_control_any ? rd_control_index : rd_bulk_index;
  assign o_rd_ready = rd_take ? (rd_control_any ? rd_control_grant : rd_bulk_grant) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (rd_take) begin
      ar_valid_r <= 1'b1;
    end else if (i_m_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_m_arid   <= '0;
      o_m_araddr <= '0;
      o_m_arlen  <= '0;
      o_m_aruser <= '0;
      o_m_arqos  <= '0;
    end else if (rd_take) begin
      o_m_arid   <= rd_id;
      o_m_araddr <= i_rd_req[rd_sel].addr;
      o_m_arlen  <= i_rd_req[rd_sel].len;
      o_m_aruser <= i_rd_req[rd_sel].asid;
      o_m_arqos  <= {3'b000, RD_CONTROL[rd_sel]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      rd_client_r[rd_id] <= rd_sel;
      rd_tag_r[rd_id] <= i_rd_req[rd_sel].tag;
    end
  end

  assign o_m_arvalid = ar_valid_r;

  // ====================================================================
  // READ DATA
  // ====================================================================
  kh_mem_fault_e r_beat_fault;
  kh_mem_fault_e r_fault;
  logic          r_take;

  assign r_take = i_m_rvalid && o_m_rready;
  assign r_beat_fault = fault_code(i_m_ruser, i_m_rresp);
  assign r_fault = (rd_fault_r[i_m_rid] != MFLT_NONE) ? rd_fault_r[i_m_rid] : r_beat_fault;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r <= '0;
    end else if (rd_take && !(r_take && i_m_rlast)) begin
      rd_out_r <= rd_out_r + 1'b1;
    end else if (!rd_take && r_take && i_m_rlast) begin
      rd_out_r <= rd_out_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_free_r <= '1;
      o_r_valid <= '0;
      for (int id = 0; id < NUM_ID; id++) begin
        rd_fault_r[id] <= MFLT_NONE;
      end
    end else begin
      o_r_valid <= '0;
      if (r_take) begin
        o_r_valid[rd_client_r[i_m_rid]] <= 1'b1;
        rd_fault_r[i_m_rid] <= i_m_rlast ? MFLT_NONE : r_fault;
      end
      for (int id = 0; id < NUM_ID; id++) begin
        if (rd_take && rd_id == MEM_ID_W'(id)) begin
          rd_free_r[id] <= 1'b0;
        end else if (r_take && i_m_rlast && i_m_rid == MEM_ID_W'(id)) begin
          rd_free_r[id] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_r <= '0;
    end else if (r_take) begin
      o_r.tag   <= rd_tag_r[i_m_rid];
      o_r.data  <= i_m_rdata;
      o_r.last  <= i_m_rlast;
      o_r.fault <= r_fault;
    end
  end

  // ====================================================================
  // WRITE REQUESTS
  // ====================================================================
  logic [          NUM_ID-1:0] wr_free_r;
  logic [        WR_SEL_W-1:0] wr_client_r      [NUM_ID];
  logic [MEM_CLIENT_TAG_W-1:0] wr_tag_r         [NUM_ID];

  logic                        aw_valid_r;
  logic                        aw_room;
  logic                        order_ready;
  logic [   ORDER_COUNT_W-1:0] order_count;
  logic [          NUM_WR-1:0] wr_ask;
  logic [          NUM_WR-1:0] wr_control_req;
  logic [          NUM_WR-1:0] wr_bulk_req;
  logic                        wr_control_any;
  logic                        wr_bulk_any;
  logic [          NUM_WR-1:0] wr_control_grant;
  logic [          NUM_WR-1:0] wr_bulk_grant;
  logic [        WR_SEL_W-1:0] wr_control_index;
  logic [        WR_SEL_W-1:0] wr_bulk_index;
  logic                        wr_take;
  logic [        WR_SEL_W-1:0] wr_sel;
  logic [        MEM_ID_W-1:0] wr_id;

  // A write is taken only with its first W beat ready
  logic [           OUT_W-1:0] wr_out_r;
  logic                        wr_bulk_ok;

  assign wr_ask = i_aw_valid & i_w_valid;
  assign wr_bulk_ok = 32'(wr_out_r) < NUM_ID - CONTROL_IDS && 32'(order_count) < ORDER_BULK_MAX;
  assign wr_control_req = wr_ask & WR_CONTROL;
  assign wr_bulk_req = wr_ask & ~WR_CONTROL & {NUM_WR{wr_bulk_ok}};
  assign aw_room = i_rst_n && (!aw_valid_r || i_m_awready) && (wr_free_r != '0) && order_ready;
  assign wr_id = first_free(wr_free_r);

  kh_rr_arb #(
      .N(NUM_WR)
  ) u_wr_control_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (wr_control_req),
      .i_accept     (aw_room && wr_control_any),
      .o_grant      (wr_control_grant),
      .o_grant_index(wr_control_index),
      .o_valid      (wr_control_any)
  );

  kh_rr_arb #(
      .N(NUM_WR)
  ) u_wr_bulk_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (wr_bulk_req),
      .i_accept     (aw_room && !wr_control_any && wr_bulk_any),
      .o_grant      (wr_bulk_grant),
      .o_grant_index(wr_bulk_index),
      .o_valid      (wr_bulk_any)
  );

  assign wr_take = aw_room && (wr_control_any || wr_bulk_any);
  assign wr_sel = wr_control_any ? wr_control_index : wr_bulk_index;
  assign o_aw_ready = wr_take ? (wr_control_any ? wr_control_grant : wr_bulk_grant) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (wr_take) begin
      aw_valid_r <= 1'b1;
    end else if (i_m_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_m_awid    <= '0;
      o_m_awaddr  <= '0;
      o_m_awlen   <= '0;
      o_m_awuser  <= '0;
      o_m_awqos   <= '0;
      o_m_awsnoop <= SNOOP_WRITE_UNIQUE;
    end else if (wr_take) begin
      o_m_awid    <= wr_id;
      o_m_awaddr  <= i_aw[wr_sel].addr;
      o_m_awlen   <= i_aw[wr_sel].len;
      o_m_awuser  <= i_aw[wr_sel].asid;
      o_m_awqos   <= {3'b000, WR_CONTROL[wr_sel]};
      o_m_awsnoop <= i_aw_full[wr_sel] ? SNOOP_WRITE_LINE_UNIQUE : SNOOP_WRITE_UNIQUE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_take) begin
      wr_client_r[wr_id] <= wr_sel;
      wr_tag_r[wr_id] <= i_aw[wr_sel].tag;
    end
  end

  assign o_m_awvalid = aw_valid_r;

  // ====================================================================
  // W STREAM
  // ====================================================================
  // Bursts leave in AW order. The order FIFO names the client of each
  // granted burst, and the stream stays on one client until its last beat.
  logic                order_valid;
  logic [WR_SEL_W-1:0] order_client;
  logic                order_pop;

  kh_fifo #(
      .WIDTH(WR_SEL_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wr_take),
      .o_ready(order_ready),
      .i_data (wr_sel),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_client),
      .o_count(order_count)
  );

  logic                         w_busy_r;  // inside a burst
  logic          [WR_SEL_W-1:0] w_client_r;
  logic                         w_skid_valid_r;
  kh_mem_wbeat_t                w_skid_r;
  logic                         w_valid_r;
  kh_mem_wbeat_t                w_out_r;
  logic                         w_active;
  logic          [WR_SEL_W-1:0] w_client;
  logic                         w_room;
  logic                         w_push;
  kh_mem_wbeat_t                w_beat;

  assign w_active = w_busy_r || order_valid;
  assign w_client = w_busy_r ? w_client_r : order_client;
  assign w_room = i_rst_n && !w_skid_valid_r;
  assign w_push = w_active && w_room && i_w_valid[w_client];
  assign w_beat = i_w[w_client];
  assign order_pop = w_push && !w_busy_r;

  always_comb begin
    o_w_ready = '0;
    o_w_ready[w_client] = w_active && w_room;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_busy_r   <= 1'b0;
      w_client_r <= '0;
    end else if (w_push) begin
      w_busy_r   <= !w_beat.last;
      w_client_r <= w_client;
    end
  end

  // Output register with a skid entry, so the client ready is a flop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_skid_valid_r <= 1'b0;
    end else if (!w_valid_r || i_m_wready) begin
      w_valid_r <= w_skid_valid_r || w_push;
      w_skid_valid_r <= 1'b0;
    end else if (w_push) begin
      w_skid_valid_r <= 1'b1;
    end
  end

  // The output register loads only a beat that is taken. While no burst is
  // granted, w_client comes from an order entry that may never have been
  // written, so an idle load would put an unknown beat on WLAST and WSTRB.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_out_r <= '0;
    end else if ((!w_valid_r || i_m_wready) && (w_skid_valid_r || w_push)) begin
      w_out_r <= w_skid_valid_r ? w_skid_r : w_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_push) begin
      w_skid_r <= w_beat;
    end
  end

  assign o_m_wvalid = w_valid_r;
  assign o_m_wdata  = w_out_r.data;
  assign o_m_wstrb  = w_out_r.strb;
  assign o_m_wlast  = w_out_r.last;

  // ====================================================================
  // WRITE RESPONSES
  // ====================================================================
  logic b_take;

  assign b_take = i_m_bvalid && o_m_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_out_r <= '0;
    end else if (wr_take && !b_take) begin
      wr_out_r <= wr_out_r + 1'b1;
    end else if (!wr_take && b_take) begin
      wr_out_r <= wr_out_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_free_r <= '1;
      o_b_valid <= '0;
    end else begin
      o_b_valid <= '0;
      if (b_take) begin
        o_b_valid[wr_client_r[i_m_bid]] <= 1'b1;
      end
      for (int id = 0; id < NUM_ID; id++) begin
        if (wr_take && wr_id == MEM_ID_W'(id)) begin
          wr_free_r[id] <= 1'b0;
        end else if (b_take && i_m_bid == MEM_ID_W'(id)) begin
          wr_free_r[id] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_b <= '0;
    end else if (b_take) begin
      o_b.tag   <= wr_tag_r[i_m_bid];
      o_b.fault <= fault_code(i_m_buser, i_m_bresp);
    end
  end

  // ====================================================================
  // ASSERTIONS
  // ====================================================================
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      o_m_arid
  ) && $stable(
      o_m_araddr
  ));
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      o_m_awid
  ) && $stable(
      o_m_awaddr
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      o_m_wdata
  ) && $stable(
      o_m_wlast
  ));
  a_rd_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_take |-> rd_free_r[rd_id]);
  a_wr_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_take |-> wr_free_r[wr_id]);
  a_r_id_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> !rd_free_r[i_m_rid]);
  a_b_id_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> !wr_free_r[i_m_bid]);
  a_one_read_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_ready));
  a_one_write_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_aw_ready));
  a_control_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_take && (wr_control_req != '0) |-> WR_CONTROL[wr_sel]);
  a_client_w_unbroken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_busy_r |-> i_w_valid[w_client_r]);
  a_outstanding_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rd_out_r) <= NUM_ID);
  a_outstanding_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_out_r) <= NUM_ID);
  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count) <= ORDER_DEPTH);
  a_grant_ready_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_take |-> i_w_valid[wr_sel]);

endmodule
