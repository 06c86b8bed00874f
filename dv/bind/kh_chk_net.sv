// Fabric port checks on kh_net: TX credits, dropped copies, RX credit return, VC1 turns.
module kh_chk_net
  import kh_pkg::*;
#(
    // Layout of the stream entry held in front of the arbiter
    type stream_entry_t = struct packed {
      kh_flit_t          flit;
      kh_tx_side_t       side;
      logic [TIME_W-1:0] deadline;
    },
    localparam int unsigned STREAMS = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_tx_valid,
    input logic o_tx_vc,
    input logic [NUM_VC-1:0] i_tx_credit,
    input logic [NUM_VC-1:0] o_rx_valid,
    input logic [NUM_VC-1:0] i_rx_ready,
    input logic [NUM_VC-1:0] o_rx_credit,
    input logic answer_pop,  // VC1 answer taken by kh_fmt
    input logic vc1_valid,
    input stream_entry_t vc1_entry,
    input logic ans_valid,
    input logic [CREDIT_W-1:0] vc1_credit,
    input logic vc1_busy,
    input logic quiet,
    input logic vc1_picked,
    input logic [STREAMS-1:0] stream_pop,
    input logic [NUM_VC-1:0] dropping,  // rest of a dropped copy being consumed
    input logic [NUM_VC-1:0] head_drop,
    input logic [CREDIT_W-1:0] credit[NUM_VC]
);

  localparam int unsigned S_ANS = 0;

  // CREDITS SEEN BY THE LINK PARTNER
  logic [CREDIT_W-1:0] partner_r[NUM_VC];
  logic [CREDIT_W:0] owed_r[NUM_VC];  // flits taken from a buffer and not yet credited

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        partner_r[vc] <= CREDIT_W'(RX_CREDITS);
        owed_r[vc]    <= '0;
      end
    end else begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        partner_r[vc] <= partner_r[vc] + CREDIT_W'(i_tx_credit[vc])
            - CREDIT_W'(o_tx_valid && o_tx_vc == 1'(vc));
        owed_r[vc] <= owed_r[vc] + (CREDIT_W + 1)'(o_rx_valid[vc] && i_rx_ready[vc])
            + (CREDIT_W + 1)'(vc == 1 && answer_pop) - (CREDIT_W + 1)'(o_rx_credit[vc]);
      end
    end
  end

  // DROPPED COPIES
  // A data flit is discarded at a dropped head or while the rest of its copy is consumed. The
  // flit of the next cycle on that VC can only be an answer, and the VC's credits move only by
  // returned credits and that answer.
  logic [NUM_VC-1:0] discard;
  logic [NUM_VC-1:0] discard_r;
  logic [NUM_VC-1:0] credit_in_r;
  logic ans_pop_r;
  logic [CREDIT_W-1:0] credit_was_r[NUM_VC];

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_discard
    assign discard[vc] = head_drop[vc] || (dropping[vc] && stream_pop[vc+1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
    end else begin
      discard_r <= discard;
    end
    credit_in_r <= i_tx_credit;
    ans_pop_r <= stream_pop[S_ANS];
    credit_was_r <= credit;
  end

  // VC1 TURNS LOST
  logic       vc1_may_send;
  logic [1:0] lost_r;

  assign vc1_may_send = vc1_valid && (vc1_busy || (vc1_entry.flit.head &&
      !(ans_valid && vc1_credit != '0) && !(quiet && vc1_entry.side.tracked) &&
      vc1_credit >= CREDIT_W'(vc1_entry.side.nflits)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= '0;
    end else if (!vc1_may_send || vc1_picked) begin
      lost_r <= '0;
    end else if (lost_r != 2'd3) begin
      lost_r <= lost_r + 1'b1;
    end
  end

  // ASSERTIONS
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    a_tx_flit_has_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_tx_valid && o_tx_vc == 1'(vc) |-> partner_r[vc] != '0);
    a_rx_credit_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_credit[vc] |-> owed_r[vc] != '0);
    a_rx_credit_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r[vc] != '0 |-> o_rx_credit[vc]);
    a_drop_no_flit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        discard_r[vc] && o_tx_valid && o_tx_vc == 1'(vc) |-> vc == 1 && ans_pop_r);
    a_drop_no_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        discard_r[vc] |-> credit[vc] == credit_was_r[vc] + CREDIT_W'(credit_in_r[vc])
        - CREDIT_W'(vc == 1 && ans_pop_r));
  end

  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(owed_r[1]) <= RX_CREDITS);

  a_vc1_not_held_by_vc0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_r <= 2'd1);

endmodule

bind kh_net kh_chk_net u_chk_net (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .o_tx_valid (o_tx_valid),
    .o_tx_vc    (o_tx_vc),
    .i_tx_credit(i_tx_credit),
    .o_rx_valid (o_rx_valid),
    .i_rx_ready (i_rx_ready),
    .o_rx_credit(o_rx_credit),
    .answer_pop (o_rx_answer_valid && i_rx_answer_ready),
    .vc1_valid  (st_valid[2]),
    .vc1_entry  (st_entry[2]),
    .ans_valid  (st_valid[0] && !busy_r[1]),
    .vc1_credit (credit_r[1]),
    .vc1_busy   (busy_r[1]),
    .quiet      (quiet_r),
    .vc1_picked (pick_vc1),
    .stream_pop (st_pop),
    .dropping   ({drop_r[1], drop_r[0]}),
    .head_drop  ({vc1_drop, vc0_drop}),
    .credit     (credit_r)
);
