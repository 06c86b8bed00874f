// Memory port checks on kh_axi_m: stable AXI payloads, one burst per ID, control grant bound.
module kh_chk_axi_m
  import kh_pkg::*;
#(
    parameter int unsigned NUM_WR = 3,
    parameter logic [NUM_WR-1:0] WR_CONTROL = 3'b011,
    parameter int unsigned NUM_RD = 2,
    parameter logic [NUM_RD-1:0] RD_CONTROL = 2'b01,
    localparam int unsigned NUM_ID = 1 << MEM_ID_W
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  o_m_awvalid,
    input logic                  i_m_awready,
    input logic [  MEM_ID_W-1:0] o_m_awid,
    input logic [MEM_ADDR_W-1:0] o_m_awaddr,
    input logic [           7:0] o_m_awlen,
    input logic [           3:0] o_m_awqos,
    input logic [           2:0] o_m_awsnoop,
    input logic [    ASID_W-1:0] o_m_awuser,
    input logic                  o_m_wvalid,
    input logic                  i_m_wready,
    input logic [    DATA_W-1:0] o_m_wdata,
    input logic [    STRB_W-1:0] o_m_wstrb,
    input logic                  o_m_wlast,
    input logic                  i_m_bvalid,
    input logic [  MEM_ID_W-1:0] i_m_bid,
    input logic                  o_m_arvalid,
    input logic                  i_m_arready,
    input logic [  MEM_ID_W-1:0] o_m_arid,
    input logic [MEM_ADDR_W-1:0] o_m_araddr,
    input logic [           7:0] o_m_arlen,
    input logic [           3:0] o_m_arqos,
    input logic [    ASID_W-1:0] o_m_aruser,
    input logic                  i_m_rvalid,
    input logic [  MEM_ID_W-1:0] i_m_rid,
    input logic                  i_m_rlast,
    input logic [    NUM_RD-1:0] i_rd_valid,
    input logic [    NUM_RD-1:0] o_rd_ready,
    input logic [    NUM_WR-1:0] i_aw_valid,
    input logic [    NUM_WR-1:0] i_w_valid,
    input logic [    NUM_WR-1:0] o_aw_ready,
    input logic [    NUM_ID-1:0] rd_free_r,
    input logic [    NUM_ID-1:0] wr_free_r,
    input logic [           3:0] order_count,
    input logic                  order_ready
);

  localparam int unsigned CONTROL_IDS = 4;  // IDs that bulk may not take
  localparam int unsigned BULK_ORDER = 2;  // order entries bulk may fill

  // IDS HELD AT THE PORT
  logic [NUM_ID-1:0] port_rd_busy_r;
  logic [NUM_ID-1:0] port_wr_busy_r;
  logic              ar_take;
  logic              aw_take;

  assign ar_take = o_m_arvalid && i_m_arready;
  assign aw_take = o_m_awvalid && i_m_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_rd_busy_r <= '0;
      port_wr_busy_r <= '0;
    end else begin
      port_rd_busy_r <= (port_rd_busy_r & ~(i_m_rvalid && i_m_rlast ? NUM_ID'(1) << i_m_rid : '0))
          | (ar_take ? NUM_ID'(1) << o_m_arid : '0);
      port_wr_busy_r <= (port_wr_busy_r & ~(i_m_bvalid ? NUM_ID'(1) << i_m_bid : '0))
          | (aw_take ? NUM_ID'(1) << o_m_awid : '0);
    end
  end

  // CONTROL WAITS
  // Cycles a control request waits while the address register can load, an ID is free and the
  // order FIFO has room
  logic [NUM_WR-1:0][1:0] wait_wr_r;
  logic [NUM_RD-1:0][1:0] wait_rd_r;
  logic                   wr_room;
  logic                   rd_room;

  assign wr_room = (!o_m_awvalid || i_m_awready) && wr_free_r != '0 && order_ready;
  assign rd_room = (!o_m_arvalid || i_m_arready) && rd_free_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_wr_r <= '0;
      wait_rd_r <= '0;
    end else begin
      for (int client = 0; client < NUM_WR; client++) begin
        if (!(i_aw_valid[client] && i_w_valid[client]) || o_aw_ready[client]) begin
          wait_wr_r[client] <= '0;
        end else if (wr_room && wait_wr_r[client] != 2'd3) begin
          wait_wr_r[client] <= wait_wr_r[client] + 1'b1;
        end
      end
      for (int client = 0; client < NUM_RD; client++) begin
        if (!i_rd_valid[client] || o_rd_ready[client]) begin
          wait_rd_r[client] <= '0;
        end else if (rd_room && wait_rd_r[client] != 2'd3) begin
          wait_rd_r[client] <= wait_rd_r[client] + 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && !i_m_arready |=> o_m_arvalid &&
      $stable(
      {o_m_arid, o_m_araddr, o_m_arlen, o_m_arqos, o_m_aruser}
  ));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && !i_m_awready |=> o_m_awvalid &&
      $stable(
      {o_m_awid, o_m_awaddr, o_m_awlen, o_m_awqos, o_m_awsnoop, o_m_awuser}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      {o_m_wdata, o_m_wstrb, o_m_wlast}
  ));
  a_ar_id_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_take |-> !port_rd_busy_r[o_m_arid]);
  a_aw_id_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take |-> !port_wr_busy_r[o_m_awid]);

  for (genvar client = 0; client < NUM_WR; client++) begin : g_wr_client
    if (WR_CONTROL[client]) begin : g_control
      a_control_write_wait :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_wr_r[client]) < $countones(
          WR_CONTROL
      ));
    end else begin : g_bulk
      a_bulk_write_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aw_ready[client] |-> $countones(
          wr_free_r
      ) > CONTROL_IDS && 32'(order_count) < BULK_ORDER);
    end
  end

  for (genvar client = 0; client < NUM_RD; client++) begin : g_rd_client
    if (RD_CONTROL[client]) begin : g_control
      a_control_read_wait :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_rd_r[client]) < $countones(
          RD_CONTROL
      ));
    end else begin : g_bulk
      a_bulk_read_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_ready[client] |-> $countones(
          rd_free_r
      ) > CONTROL_IDS);
    end
  end

endmodule

bind kh_axi_m kh_chk_axi_m #(
    .NUM_WR    (NUM_WR),
    .WR_CONTROL(WR_CONTROL),
    .NUM_RD    (NUM_RD),
    .RD_CONTROL(RD_CONTROL)
) u_chk_axi_m (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .o_m_awvalid(o_m_awvalid),
    .i_m_awready(i_m_awready),
    .o_m_awid   (o_m_awid),
    .o_m_awaddr (o_m_awaddr),
    .o_m_awlen  (o_m_awlen),
    .o_m_awqos  (o_m_awqos),
    .o_m_awsnoop(o_m_awsnoop),
    .o_m_awuser (o_m_awuser),
    .o_m_wvalid (o_m_wvalid),
    .i_m_wready (i_m_wready),
    .o_m_wdata  (o_m_wdata),
    .o_m_wstrb  (o_m_wstrb),
    .o_m_wlast  (o_m_wlast),
    .i_m_bvalid (i_m_bvalid),
    .i_m_bid    (i_m_bid),
    .o_m_arvalid(o_m_arvalid),
    .i_m_arready(i_m_arready),
    .o_m_arid   (o_m_arid),
    .o_m_araddr (o_m_araddr),
    .o_m_arlen  (o_m_arlen),
    .o_m_arqos  (o_m_arqos),
    .o_m_aruser (o_m_aruser),
    .i_m_rvalid (i_m_rvalid),
    .i_m_rid    (i_m_rid),
    .i_m_rlast  (i_m_rlast),
    .i_rd_valid (i_rd_valid),
    .o_rd_ready (o_rd_ready),
    .i_aw_valid (i_aw_valid),
    .i_w_valid  (i_w_valid),
    .o_aw_ready (o_aw_ready),
    .rd_free_r  (rd_free_r),
    .wr_free_r  (wr_free_r),
    .order_count(order_count),
    .order_ready(order_ready)
);
