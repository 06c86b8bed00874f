// Flop-based FIFO with registered full and empty flags.
module kh_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  // STATE
  logic [  WIDTH-1:0] mem_r     [DEPTH];
  logic [ ADDR_W-1:0] wr_ptr_r;
  logic [ ADDR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic               full_r;
  logic               valid_r;

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_nxt;

  // o_ready never looks at i_ready, so a full FIFO takes its next push in the cycle after a pop
  assign o_ready = !full_r && i_rst_n;
  assign o_valid = valid_r;
  assign o_data = mem_r[rd_ptr_r];
  assign o_count = count_r;

  assign push = i_valid && o_ready;
  assign pop = valid_r && i_ready;

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // POINTERS AND FLAGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      full_r   <= 1'b0;
      valid_r  <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == LAST) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_nxt;
      full_r  <= count_nxt == COUNT_W'(DEPTH);
      valid_r <= count_nxt != '0;
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // ASSERTIONS
  if (DEPTH < 2) begin : g_depth_check
    $error("kh_fifo: DEPTH must be at least 2");
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_full_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r == (count_r == COUNT_W'(DEPTH)));
  a_valid_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == (count_r != '0));
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !full_r);
  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

endmodule
