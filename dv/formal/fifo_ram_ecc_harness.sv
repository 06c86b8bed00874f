// Tracked-value harness around kh_fifo_ram with ECC, on a RAM that corrupts words on request.
module fifo_ram_ecc_harness #(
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

  // Data bit 0 marks the tracked word and bits 2:1 ask the RAM for no, one or two flipped bits
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [1:0] ONE_FLIP = 2'd1;
  localparam logic [1:0] TWO_FLIPS = 2'd2;

  logic                     in_ready;
  logic                     out_valid;
  logic [        WIDTH-1:0] out_data;
  logic [      COUNT_W-1:0] count;
  logic                     corrected;
  logic                     lost;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEPTH)-1:0] lost_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read on its own with the same WIDTH and DEPTH and ECC set, so no parameter is passed here
  kh_fifo_ram u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .o_ready    (in_ready),
      .i_data     (i_data),
      .o_valid    (out_valid),
      .i_ready    (i_ready),
      .o_data     (out_data),
      .o_count    (count),
      .o_corrected(corrected),
      .o_lost     (lost),
      .o_lost_addr(lost_addr)
  );

  // SHADOW
  typedef enum logic [1:0] {
    OLDER,
    TRACKED,
    YOUNGER
  } role_e;

  logic                started_r = 1'b0;
  logic  [COUNT_W-1:0] held_r;
  logic  [COUNT_W-1:0] single_held_r;  // words inside that ask for one flipped bit
  logic                double_held_r;  // a word inside asks for two flipped bits
  role_e               double_role_r;  // its place against the tracked word
  logic                tracking_r;
  logic  [  WIDTH-1:0] tracked_r;
  logic  [COUNT_W-1:0] ahead_r;  // entries older than the tracked one still inside
  logic                starved_r;  // held but not shown, and no drop, last cycle

  logic                push;
  logic                pop;
  logic                start;
  logic                double_in;
  logic                double_out;
  logic                popped_tracked;
  logic                lost_tracked;
  logic                lost_older;
  logic  [COUNT_W-1:0] older_gone;

  assign push = i_valid && in_ready;
  assign pop = out_valid && i_ready;
  assign start = !tracking_r && push && i_pick;
  assign double_in = push && i_data[2:1] == TWO_FLIPS;
  assign double_out = pop && out_data[2:1] == TWO_FLIPS;
  assign popped_tracked = tracking_r && ahead_r == '0 && pop;
  assign lost_tracked = tracking_r && lost && double_role_r == TRACKED;
  assign lost_older = tracking_r && lost && double_role_r == OLDER;
  assign older_gone = COUNT_W'(tracking_r && ahead_r != '0 && pop) + COUNT_W'(lost_older);

  always_ff @(posedge i_clk) begin
    started_r <= started_r || !i_rst_n;
    if (!i_rst_n) begin
      held_r        <= '0;
      single_held_r <= '0;
      double_held_r <= 1'b0;
      tracking_r    <= 1'b0;
      starved_r     <= 1'b0;
    end else begin
      held_r <= held_r + COUNT_W'(push) - COUNT_W'(pop) - COUNT_W'(lost);
      single_held_r <= single_held_r + COUNT_W'(push && i_data[2:1] == ONE_FLIP)
          - COUNT_W'(pop && out_data[2:1] == ONE_FLIP);
      starved_r <= held_r != '0 && !out_valid && !lost;

      // Word asking for two flips
      if (double_in) begin
        double_held_r <= 1'b1;
        double_role_r <= start ? TRACKED : tracking_r ? YOUNGER : OLDER;
      end else begin
        if (lost || double_out) begin
          double_held_r <= 1'b0;
        end
        if (start) begin
          double_role_r <= OLDER;
        end
      end

      // Tracked word
      if (start) begin
        tracking_r <= 1'b1;
        tracked_r  <= i_data;
        ahead_r    <= held_r - COUNT_W'(pop) - COUNT_W'(lost);
      end else if (popped_tracked || lost_tracked) begin
        tracking_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - older_gone;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    // One word asking for two flipped bits at a time, so a drop names its word
    if (i_valid) begin
      assume (i_data[0] == (!tracking_r && i_pick));
      assume (!(double_held_r && i_data[2:1] == TWO_FLIPS));
    end
    if (started_r && i_rst_n) begin
      fifo_ram_ecc_count_exact : assert (count == held_r);
      fifo_ram_ecc_ready_exact : assert (in_ready == (held_r < COUNT_W'(DEPTH)));
      fifo_ram_ecc_valid_held : assert (!out_valid || held_r != '0);
      fifo_ram_ecc_refill : assert (!starved_r || out_valid);
      fifo_ram_ecc_tracked_inside : assert (!tracking_r || ahead_r < held_r);
      fifo_ram_ecc_tracked_next :
      assert (!(tracking_r && ahead_r == '0 && out_valid) || out_data == tracked_r);
      fifo_ram_ecc_in_order : assert (!(pop && out_data[0]) || (tracking_r && ahead_r == '0));
      fifo_ram_ecc_drop_named : assert (!lost || double_held_r);
      fifo_ram_ecc_drop_older : assert (!lost_older || ahead_r != '0);
      fifo_ram_ecc_double_popped_once : assert (!double_out || double_held_r);
      fifo_ram_ecc_correction_named : assert (!corrected || single_held_r != '0);
    end
  end

endmodule
