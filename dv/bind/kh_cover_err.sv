// Cover point of kh_err: a teardown that waits for work of the VI still in flight.
module kh_cover_err (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_td_active,
    input logic i_td_waits
);

  c_teardown_under_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_td_active && i_td_waits);

endmodule

bind kh_err kh_cover_err u_cover_err (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_td_active(o_td_state.busy),
    .i_td_waits (|i_td_busy)
);
