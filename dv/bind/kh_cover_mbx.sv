// Cover points of kh_mbx: a NACK FULL from a full ring and a NACK BUSY from a full dedup set.
module kh_cover_mbx (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ring_full,
    input logic i_set_busy
);

  c_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_full);
  c_dedup_set_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_set_busy);

endmodule

bind kh_mbx kh_cover_mbx u_cover_mbx (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_ring_full(decide && outcome == OUT_FULL),
    .i_set_busy (decide && outcome == OUT_BUSY && cand_set_full_r && !cand_recovering_r)
);
