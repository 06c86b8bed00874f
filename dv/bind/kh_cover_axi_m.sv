// Cover points of the memory port: reads and writes outstanding at the 32 IDs.
module kh_cover_axi_m #(
    parameter int LIMIT = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ar,
    input logic i_r_last,
    input logic i_aw,
    input logic i_b
);

  localparam int COUNT_W = $clog2(LIMIT + 2);

  logic [COUNT_W-1:0] reads_r;
  logic [COUNT_W-1:0] writes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r  <= '0;
      writes_r <= '0;
    end else begin
      reads_r  <= reads_r + COUNT_W'(i_ar) - COUNT_W'(i_r_last);
      writes_r <= writes_r + COUNT_W'(i_aw) - COUNT_W'(i_b);
    end
  end

  c_reads_outstanding_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reads_r == COUNT_W'(LIMIT));
  c_writes_outstanding_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) writes_r == COUNT_W'(LIMIT));
  c_reads_and_writes_outstanding_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      reads_r == COUNT_W'(LIMIT) && writes_r == COUNT_W'(LIMIT));

endmodule

bind kh_axi_m kh_cover_axi_m u_cover_axi_m (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_ar    (o_m_arvalid && i_m_arready),
    .i_r_last(i_m_rvalid && o_m_rready && i_m_rlast),
    .i_aw    (o_m_awvalid && i_m_awready),
    .i_b     (i_m_bvalid && o_m_bready)
);
