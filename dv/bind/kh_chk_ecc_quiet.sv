// Fails a run without injected ECC errors at the first corrected or uncorrectable report.
module kh_chk_ecc_quiet #(
    parameter bit TOP_ONLY = 1'b0  // check only where the bound module is the simulation top
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [ 2:0] i_corrected,
    input logic [ 2:0] i_uncorrected,
    input logic [ 7:0] i_ram,
    input logic [15:0] i_index
);

  // ENABLE
  // The runner passes +kh_ecc_quiet to every test that injects no error. A
  // wrapper inside a unit also reads words whose data is not used, which are
  // not reported, so the common blocks are checked only as the top.
  string path;
  bit    enabled;
  int    level;

  initial begin
    path  = $sformatf("%m");
    level = 0;
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == ".") level++;
    end
    if (path.substr(0, 3) == "TOP.") level--;
    enabled = $test$plusargs("kh_ecc_quiet") && (!TOP_ONLY || level <= 1);
  end

  // REPORTS
  // Flops start from random values, so reports are checked only once a reset
  // has been seen and has ended.
  bit reset_seen = 1'b0;
  bit live_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
    live_r <= i_rst_n && reset_seen;
    if (enabled && i_rst_n && live_r && (i_corrected != '0 || i_uncorrected != '0)) begin
      $error(
          "%m: ECC report in a run without injected errors: %0d corrected, %0d uncorrectable, RAM %02h index %0d",
          i_corrected, i_uncorrected, i_ram, i_index);
    end
  end

endmodule

bind kh_host_if kh_chk_ecc_quiet u_chk_ecc_quiet (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_corrected  (o_ecc.corrected),
    .i_uncorrected(o_ecc.uncorrected),
    .i_ram        (o_ecc.ram),
    .i_index      (o_ecc.index)
);

bind kh_pkt kh_chk_ecc_quiet u_chk_ecc_quiet (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_corrected  (o_ecc.corrected),
    .i_uncorrected(o_ecc.uncorrected),
    .i_ram        (o_ecc.ram),
    .i_index      (o_ecc.index)
);

bind kh_rel kh_chk_ecc_quiet u_chk_ecc_quiet (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_corrected  (o_ecc.corrected),
    .i_uncorrected(o_ecc.uncorrected),
    .i_ram        (o_ecc.ram),
    .i_index      (o_ecc.index)
);

bind kh_rx kh_chk_ecc_quiet u_chk_ecc_quiet (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_corrected  (o_ecc.corrected),
    .i_uncorrected(o_ecc.uncorrected),
    .i_ram        (o_ecc.ram),
    .i_index      (o_ecc.index)
);

bind kh_tx kh_chk_ecc_quiet u_chk_ecc_quiet (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_corrected  (o_ecc.corrected),
    .i_uncorrected(o_ecc.uncorrected),
    .i_ram        (o_ecc.ram),
    .i_index      (o_ecc.index)
);

bind kh_mbx kh_chk_ecc_quiet u_chk_ecc_quiet (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_corrected  (o_ecc.corrected),
    .i_uncorrected(o_ecc.uncorrected),
    .i_ram        (o_ecc.ram),
    .i_index      (o_ecc.index)
);

bind kh_cq kh_chk_ecc_quiet u_chk_ecc_quiet (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_corrected  (o_ecc.corrected),
    .i_uncorrected(o_ecc.uncorrected),
    .i_ram        (o_ecc.ram),
    .i_index      (o_ecc.index)
);

bind kh_ram_ecc_1r1w kh_chk_ecc_quiet #(
    .TOP_ONLY(1'b1)
) u_chk_ecc_quiet (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_corrected  ({2'b00, o_err_corrected}),
    .i_uncorrected({2'b00, o_err_uncorrectable}),
    .i_ram        (8'h00),
    .i_index      (16'h0000)
);

bind kh_fifo_ram kh_chk_ecc_quiet #(
    .TOP_ONLY(1'b1)
) u_chk_ecc_quiet (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_corrected  ({2'b00, o_corrected}),
    .i_uncorrected({2'b00, o_lost}),
    .i_ram        (8'h00),
    .i_index      (16'(o_lost_addr))
);
