// TX staging of one stream: flit FIFO, CRC engine and head release.
module kh_fmt_tx_ring
  import kh_pkg::*;
#(
    parameter int DEPTH = 40,  // flits
    parameter int MAX_PACKETS = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_rsv_valid,  // room taken for one packet
    input  logic        [FLIT_CNT_W-1:0] i_rsv_flits,
    output logic                         o_room,       // a packet of any size can be reserved
    input  logic                         i_wr_valid,
    input  kh_flit_t                     i_wr_flit,    // head with its CRC field zero
    input  kh_tx_side_t                  i_wr_side,    // sampled with the tail flit
    output logic                         o_valid,
    input  logic                         i_ready,
    output kh_flit_t                     o_flit,
    output kh_tx_side_t                  o_side
);

  localparam int FLIT_W = $bits(kh_flit_t);
  localparam int SIDE_W = $bits(kh_tx_side_t);
  localparam int INFO_W = SIDE_W + 32;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PACKETS_W = $clog2(MAX_PACKETS + 1);
  localparam int CRC_LSB = DATA_W - 32;

  typedef struct packed {
    kh_tx_side_t side;
    logic [31:0] crc;
  } info_t;

  // FLIT FIFO
  logic                   flits_ready;
  logic                   flits_valid;
  logic                   flits_pop;
  kh_flit_t               front;
  logic     [COUNT_W-1:0] flits_count;

  kh_fifo_ram #(
      .WIDTH(FLIT_W),
      .DEPTH(DEPTH)
  ) u_flits (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_wr_valid),
      .o_ready    (flits_ready),
      .i_data     (i_wr_flit),
      .o_valid    (flits_valid),
      .i_ready    (flits_pop),
      .o_data     (front),
      .o_count    (flits_count),
      .o_corrected(),
      .o_lost     (),
      .o_lost_addr()
  );

  // CRC
  logic        crc_valid;
  logic [31:0] crc;

  kh_crc32_512 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wr_valid),
      .i_sop  (i_wr_flit.head),
      .i_eop  (i_wr_flit.tail),
      .i_data (i_wr_flit.data),
      .o_valid(crc_valid),
      .o_crc  (crc)
  );

  // Side info follows the tail through the two CRC stages
  kh_tx_side_t side_d1_r;
  kh_tx_side_t side_d2_r;

  always_ff @(posedge i_clk) begin
    side_d1_r <= i_wr_side;
    side_d2_r <= side_d1_r;
  end

  // PACKET INFO
  // A finished CRC bypasses the empty info FIFO, so a head can leave in the
  // cycle its CRC is known.
  logic  info_fifo_ready;
  logic  info_fifo_valid;
  info_t info_fifo_data;
  info_t info_new;
  info_t info;
  logic  info_avail;
  logic  info_pop;
  logic  info_push;

  assign info_new   = '{side: side_d2_r, crc: crc};
  assign info_avail = info_fifo_valid || crc_valid;
  assign info       = info_fifo_valid ? info_fifo_data : info_new;
  assign info_push  = crc_valid && !(info_pop && !info_fifo_valid);

  kh_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(MAX_PACKETS)
  ) u_info (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(info_push),
      .o_ready(info_fifo_ready),
      .i_data(info_new),
      .o_valid(info_fifo_valid),
      .i_ready(info_pop && info_fifo_valid),
      .o_data(info_fifo_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()  // occupancy is tracked here
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // OUTPUT
  assign o_valid   = i_rst_n && flits_valid && (!front.head || info_avail);
  assign flits_pop = o_valid && i_ready;
  assign info_pop  = flits_pop && front.head;

  always_comb begin
    o_flit = front;
    if (front.head) begin
      o_flit.data[DATA_W-1:CRC_LSB] = info.crc;
    end
  end

  assign o_side = info.side;

  // ROOM
  // Room is taken for a whole packet when its writer commits to it, which can be some cycles
  // before its head arrives, and is given back one flit at a time as the flits leave.
  logic [  COUNT_W-1:0] reserved_r;
  logic [  COUNT_W-1:0] reserved_nxt;
  logic [PACKETS_W-1:0] packets_r;  // reserved, head not yet sent
  logic [PACKETS_W-1:0] packets_nxt;
  logic                 room_r;

  assign reserved_nxt = reserved_r + (i_rsv_valid ? COUNT_W'(i_rsv_flits) : '0) - COUNT_W'(flits_pop);
  assign packets_nxt = packets_r + PACKETS_W'(i_rsv_valid) - PACKETS_W'(info_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      packets_r  <= '0;
      room_r     <= 1'b1;
    end else begin
      reserved_r <= reserved_nxt;
      packets_r <= packets_nxt;
      room_r     <= reserved_nxt <= COUNT_W'(DEPTH - MAX_PKT_FLITS)
          && packets_nxt < PACKETS_W'(MAX_PACKETS);
    end
  end

  assign o_room = room_r;

  // ASSERTIONS
  if (DEPTH < MAX_PKT_FLITS) begin : g_depth_check
    $error("kh_fmt_tx_ring: DEPTH must hold a whole packet");
  end

  a_no_flit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> flits_ready);
  a_no_info_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) info_push |-> info_fifo_ready);
  a_packets_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) packets_r <= PACKETS_W'(MAX_PACKETS));
  a_rsv_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsv_valid |-> o_room);
  a_rsv_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsv_valid |-> i_rsv_flits != '0 && i_rsv_flits <= FLIT_CNT_W'(MAX_PKT_FLITS));
  a_flits_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flits_count <= reserved_r);
  a_reserved_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= COUNT_W'(DEPTH));
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_flit
  ));
  a_crc_has_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_valid |-> packets_r != '0);

endmodule
