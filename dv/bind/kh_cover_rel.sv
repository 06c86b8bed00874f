// Cover points of kh_rel seen at its ports: a held answer queue and a resend that meets its ACK.
module kh_cover_rel #(
    parameter int INDEX_W = 16,
    parameter int WINDOW  = 16   // cycles after a resend request that count as meeting it
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_vc1_hold,
    input logic               i_ans_valid,
    input logic               i_ans_nack,
    input logic [INDEX_W-1:0] i_ans_index,
    input logic               i_pkt_resend_valid,
    input logic [INDEX_W-1:0] i_pkt_resend_index,
    input logic               i_tx_resend_valid,
    input logic [INDEX_W-1:0] i_tx_resend_index
);

  localparam int AGE_W = $clog2(WINDOW + 1);

  // LATEST RESEND OF EACH REQUESTER
  logic [        1:0] resend_valid;
  logic [INDEX_W-1:0] resend_index  [2];
  logic [        1:0] recent_r;
  logic [INDEX_W-1:0] recent_index_r[2];
  logic [  AGE_W-1:0] recent_age_r  [2];
  logic [        1:0] meets;

  assign resend_valid = {i_tx_resend_valid, i_pkt_resend_valid};
  assign resend_index[0] = i_pkt_resend_index;
  assign resend_index[1] = i_tx_resend_index;

  always_ff @(posedge i_clk) begin
    for (int side = 0; side < 2; side++) begin
      if (!i_rst_n) begin
        recent_r[side] <= 1'b0;
      end else if (resend_valid[side]) begin
        recent_r[side]       <= 1'b1;
        recent_index_r[side] <= resend_index[side];
        recent_age_r[side]   <= '0;
      end else if (recent_age_r[side] == AGE_W'(WINDOW)) begin
        recent_r[side] <= 1'b0;
      end else begin
        recent_age_r[side] <= recent_age_r[side] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      meets[side] = i_ans_valid && !i_ans_nack &&
          ((resend_valid[side] && resend_index[side] == i_ans_index) ||
           (recent_r[side] && recent_index_r[side] == i_ans_index));
    end
  end

  // COVER POINTS
  c_answer_queue_holds_vc1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_vc1_hold && i_ans_valid);
  c_resend_meets_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) meets != '0);

endmodule

bind kh_rel kh_cover_rel #(
    .INDEX_W($bits(i_ans.tag.index))
) u_cover_rel (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_vc1_hold        (o_vc1_hold),
    .i_ans_valid       (i_ans_valid),
    .i_ans_nack        (i_ans.nack),
    .i_ans_index       (i_ans.tag.index),
    .i_pkt_resend_valid(o_pkt_resend_valid),
    .i_pkt_resend_index(o_pkt_resend.tag.index),
    .i_tx_resend_valid (o_tx_resend_valid),
    .i_tx_resend_index (o_tx_resend.tag.index)
);
