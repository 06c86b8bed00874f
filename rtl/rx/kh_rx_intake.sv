// Packet intake of one receive VC: buffer slots, head fields, verdicts and decision order.
module kh_rx_intake
  import kh_pkg::*;
  import kh_rx_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic        [       TIME_W-1:0] i_time,
    input  logic        [             23:0] i_rx_hold,
    input  logic                            i_hold,            // take no head this cycle
    // Packets from kh_fmt
    input  logic                            i_valid,
    output logic                            o_ready,
    input  kh_rx_flit_t                     i_flit,
    input  logic        [       TIME_W-1:0] i_arrival,
    input  logic                            i_verdict_valid,
    input  logic                            i_verdict_ok,
    // Head taken this cycle
    output logic                            o_head_take,
    output logic        [    RX_SLOT_W-1:0] o_head_slot,
    output kh_rx_pkt_t                      o_head_pkt,
    // Payload flits into the packet buffer
    output logic                            o_buf_wr,
    output logic        [RX_BUF_ADDR_W-1:0] o_buf_addr,
    output logic        [       DATA_W-1:0] o_buf_data,
    // Oldest packet, once its verdict is in
    output logic                            o_dec_valid,
    output logic        [    RX_SLOT_W-1:0] o_dec_slot,
    output kh_rx_pkt_t                      o_dec_pkt,
    output logic                            o_dec_ok,
    output logic                            o_dec_late,
    input  logic                            i_dec_fire,
    input  logic                            i_dec_release,     // decided with nothing to write
    // Last beat of a slot read by the write engine
    input  logic                            i_slot_done,
    input  logic        [    RX_SLOT_W-1:0] i_slot_done_index
);

  kh_rx_pkt_t slot_pkt_r[RX_NUM_SLOT];
  logic [RX_NUM_SLOT-1:0] slot_free_r;
  logic [RX_NUM_SLOT-1:0] slot_verdict_r;
  logic [RX_NUM_SLOT-1:0] slot_ok_r;
  logic [RX_NUM_SLOT-1:0] slot_late_r;
  logic in_packet_r;
  logic [RX_SLOT_W-1:0] fill_slot_r;
  logic [RX_BEAT_W-1:0] fill_beat_r;
  logic fill_over_r;  // payload past 16 flits, not stored

  // ====================================================================
  // FLIT TAKE
  // ====================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  kh_head_t rx_head;  // only some head fields are kept
  /* verilator lint_on UNUSEDSIGNAL */
  logic rx_take;
  logic body_take;
  logic [RX_SLOT_W-1:0] new_slot;

  assign rx_head = kh_head_t'(i_flit.data);
  assign o_ready = i_rst_n && (in_packet_r || (slot_free_r != '0 && !i_hold));
  assign rx_take = i_valid && o_ready;
  assign o_head_take = rx_take && i_flit.head;
  assign body_take = rx_take && !i_flit.head;

  always_comb begin
    new_slot = '0;
    for (int slot = RX_NUM_SLOT - 1; slot >= 0; slot--) begin
      if (slot_free_r[slot]) begin
        new_slot = RX_SLOT_W'(slot);
      end
    end
  end

  assign o_head_slot = new_slot;
  assign o_head_pkt  = rx_pkt(rx_head, i_arrival);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      fill_slot_r <= '0;
      fill_beat_r <= '0;
      fill_over_r <= 1'b0;
    end else if (o_head_take) begin
      in_packet_r <= !i_flit.tail;
      fill_slot_r <= new_slot;
      fill_beat_r <= '0;
      fill_over_r <= 1'b0;
    end else if (body_take) begin
      in_packet_r <= !i_flit.tail;
      fill_beat_r <= fill_beat_r + 1'b1;
      fill_over_r <= fill_over_r || fill_beat_r == '1;
    end
  end

  assign o_buf_wr   = body_take && !fill_over_r;
  assign o_buf_addr = {fill_slot_r, fill_beat_r};
  assign o_buf_data = i_flit.data;

  always_ff @(posedge i_clk) begin
    if (o_head_take) begin
      slot_pkt_r[new_slot] <= o_head_pkt;
    end
  end

  // Hold bound judged one cycle ahead, so the flag is a flop at the decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_late_r <= '0;
    end else begin
      for (int slot = 0; slot < RX_NUM_SLOT; slot++) begin
        slot_late_r[slot] <= (i_time - slot_pkt_r[slot].arrival) >= TIME_W'(i_rx_hold);
      end
    end
  end

  // ====================================================================
  // VERDICT AND DECISION ORDER
  // ====================================================================
  // Queue depth equals the slot count, so a free slot means room in both
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 verdict_q_ready;
  logic                 decide_q_ready;
  logic [  RX_SLOT_W:0] verdict_q_count;
  logic [  RX_SLOT_W:0] decide_q_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 verdict_q_valid;
  logic [RX_SLOT_W-1:0] verdict_slot;
  logic                 decide_q_valid;

  kh_fifo #(
      .WIDTH(RX_SLOT_W),
      .DEPTH(RX_NUM_SLOT)
  ) u_verdict_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_head_take),
      .o_ready(verdict_q_ready),
      .i_data (new_slot),
      .o_valid(verdict_q_valid),
      .i_ready(i_verdict_valid),
      .o_data (verdict_slot),
      .o_count(verdict_q_count)
  );

  kh_fifo #(
      .WIDTH(RX_SLOT_W),
      .DEPTH(RX_NUM_SLOT)
  ) u_decide_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_head_take),
      .o_ready(decide_q_ready),
      .i_data (new_slot),
      .o_valid(decide_q_valid),
      .i_ready(i_dec_fire),
      .o_data (o_dec_slot),
      .o_count(decide_q_count)
  );

  assign o_dec_valid = decide_q_valid && slot_verdict_r[o_dec_slot];
  assign o_dec_pkt   = slot_pkt_r[o_dec_slot];
  assign o_dec_ok    = slot_ok_r[o_dec_slot];
  assign o_dec_late  = slot_late_r[o_dec_slot];

  // ====================================================================
  // SLOT STATE
  // ====================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r    <= '1;
      slot_verdict_r <= '0;
      slot_ok_r      <= '0;
    end else begin
      for (int slot = 0; slot < RX_NUM_SLOT; slot++) begin
        if (o_head_take && new_slot == RX_SLOT_W'(slot)) begin
          slot_free_r[slot]    <= 1'b0;
          slot_verdict_r[slot] <= 1'b0;
        end else begin
          if (i_dec_release && o_dec_slot == RX_SLOT_W'(slot)) begin
            slot_free_r[slot] <= 1'b1;
          end
          if (i_slot_done && i_slot_done_index == RX_SLOT_W'(slot)) begin
            slot_free_r[slot] <= 1'b1;
          end
          if (i_verdict_valid && verdict_slot == RX_SLOT_W'(slot)) begin
            slot_verdict_r[slot] <= 1'b1;
            slot_ok_r[slot] <= i_verdict_ok;
          end
        end
      end
    end
  end

  // ====================================================================
  // ASSERTIONS
  // ====================================================================
  a_body_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_take |-> in_packet_r);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_take |-> verdict_q_ready && decide_q_ready);
  a_head_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_take |-> slot_free_r != '0);
  a_no_head_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_take |-> !i_hold);
  a_verdict_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_verdict_valid |-> verdict_q_valid && !slot_verdict_r[verdict_slot]);
  a_verdict_after_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_verdict_valid |-> !(in_packet_r && fill_slot_r == verdict_slot));
  a_decide_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide_q_valid |-> !slot_free_r[o_dec_slot]);
  a_release_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_release |-> i_dec_fire);
  a_fire_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_fire |-> o_dec_valid);
  a_ready_through_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_packet_r |-> o_ready);

endmodule
