// Tracked-value harness around kh_fifo for the formal proof.
module fifo_harness #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_pick    // track this push
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  // Read on its own with the same WIDTH and DEPTH, so no parameter is passed here
  kh_fifo u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(in_ready),
      .i_data (i_data),
      .o_valid(out_valid),
      .i_ready(i_ready),
      .o_data (out_data),
      .o_count(count)
  );

  // SHADOW
  logic               started_r = 1'b0;
  logic [COUNT_W-1:0] held_r;
  logic               tracking_r;
  logic [  WIDTH-1:0] tracked_r;
  logic [COUNT_W-1:0] ahead_r;  // entries older than the tracked one still inside

  logic               push;
  logic               pop;

  assign push = i_valid && in_ready;
  assign pop  = out_valid && i_ready;

  always_ff @(posedge i_clk) begin
    started_r <= started_r || !i_rst_n;
    if (!i_rst_n) begin
      held_r     <= '0;
      tracking_r <= 1'b0;
    end else begin
      held_r <= held_r + COUNT_W'(push) - COUNT_W'(pop);
      if (!tracking_r && push && i_pick) begin
        tracking_r <= 1'b1;
        tracked_r  <= i_data;
        ahead_r    <= held_r - COUNT_W'(pop);
      end else if (tracking_r && pop) begin
        if (ahead_r == '0) begin
          tracking_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (started_r && i_rst_n) begin
      fifo_count_exact : assert (count == held_r);
      fifo_ready_exact : assert (in_ready == (held_r < COUNT_W'(DEPTH)));
      fifo_valid_exact : assert (out_valid == (held_r != '0));
      fifo_tracked_inside : assert (!tracking_r || ahead_r < held_r);
      fifo_tracked_next : assert (!(tracking_r && ahead_r == '0) || out_data == tracked_r);
    end
  end

endmodule
