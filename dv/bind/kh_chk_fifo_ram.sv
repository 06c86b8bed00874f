// Tracked-value checker bound into every kh_fifo_ram.
module kh_chk_fifo_ram #(
    parameter int WIDTH = 512,
    parameter int DEPTH = 64,
    parameter bit ECC   = 1'b0
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_valid,
    input logic                       o_ready,
    input logic [          WIDTH-1:0] i_data,
    input logic                       o_valid,
    input logic                       i_ready,
    input logic [          WIDTH-1:0] o_data,
    input logic [$clog2(DEPTH+1)-1:0] o_count,
    input logic                       o_corrected,
    input logic                       o_lost
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  // SHADOW
  // The next push is tracked whenever no word is. A dropped word cannot be named from the ports,
  // so a drop ends the tracking and the count alone is checked across it.
  logic [COUNT_W-1:0] held_r;
  logic               tracking_r;
  logic [  WIDTH-1:0] tracked_r;
  logic [COUNT_W-1:0] ahead_r;  // entries older than the tracked one still inside
  logic               starved_r;  // held but not shown, and no drop, last cycle

  logic               push;
  logic               pop;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= '0;
      tracking_r <= 1'b0;
      starved_r  <= 1'b0;
    end else begin
      held_r    <= held_r + COUNT_W'(push) - COUNT_W'(pop) - COUNT_W'(o_lost);
      starved_r <= held_r != '0 && !o_valid && !o_lost;
      if (!tracking_r && push) begin
        tracking_r <= 1'b1;
        tracked_r  <= i_data;
        ahead_r    <= held_r - COUNT_W'(pop) - COUNT_W'(o_lost);
      end else if (tracking_r && o_lost) begin
        tracking_r <= 1'b0;
      end else if (tracking_r && pop) begin
        if (ahead_r == '0) begin
          tracking_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
  a_fifo_ram_count_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == held_r);
  a_fifo_ram_ready_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready == (held_r < COUNT_W'(DEPTH)));
  a_fifo_ram_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> held_r != '0);
  a_fifo_ram_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) starved_r |-> o_valid);
  a_fifo_ram_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_corrected && o_lost));
  a_fifo_ram_tracked_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> ahead_r < held_r);
  a_fifo_ram_tracked_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tracking_r && ahead_r == '0 && o_valid |-> o_data == tracked_r);

  if (!ECC) begin : g_plain_checks
    a_fifo_ram_valid_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (held_r != '0));
    a_fifo_ram_no_report :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_corrected && !o_lost);
  end

endmodule

bind kh_fifo_ram kh_chk_fifo_ram #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .ECC  (ECC)
) u_chk_fifo_ram (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_valid),
    .o_ready    (o_ready),
    .i_data     (i_data),
    .o_valid    (o_valid),
    .i_ready    (i_ready),
    .o_data     (o_data),
    .o_count    (o_count),
    .o_corrected(o_corrected),
    .o_lost     (o_lost)
);
