// Launch times of the packetizer channels and the sweep that finds expired ones.
module kh_pkt_dead
  import kh_pkg::*;
#(
    parameter  int unsigned NUM_VI   = LARGE_NUM_VI,
    localparam int unsigned NUM_LINE = NUM_VI * NUM_CHAN,
    localparam int unsigned LINE_W   = $clog2(NUM_LINE)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [    TICK_W-1:0] i_tick,     // TIME in units of 256 cycles
    input logic [DEADLINE_W-1:0] i_deadline,

    // Channel entering ONGOING
    input logic              i_stamp_valid,
    input logic [LINE_W-1:0] i_stamp_line,

    // Verdict on one line, two cycles after its read
    output logic              o_check_valid,
    output logic [LINE_W-1:0] o_check_line,
    output logic              o_check_expired,
    output logic              o_check_corrected,
    output logic              o_check_bad,
    input  logic              i_check_used        // the line is ONGOING on a live VI
);

  // SWEEP POINTER
  logic [LINE_W-1:0] sweep_r;
  logic [TICK_W-1:0] now_tick;
  logic [TICK_W-1:0] limit_r;

  assign now_tick = i_tick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else if (32'(sweep_r) == NUM_LINE - 1) begin
      sweep_r <= '0;
    end else begin
      sweep_r <= sweep_r + LINE_W'(1);
    end
  end

  // Two rounded stamps can make the age one tick long, so one tick is added to the limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
    end else begin
      limit_r <= TICK_W'(i_deadline >> TICK_SHIFT) + TICK_W'(1);
    end
  end

  // LAUNCH TIME RAM
  logic              wr_en;
  logic [LINE_W-1:0] wr_line;
  logic              repair;
  logic              rd_valid;
  logic [TICK_W-1:0] rd_stamp;
  logic              rd_corrected;
  logic              rd_bad;

  // A launch takes the write port first, and a repair that loses is found again a pass later
  assign repair  = o_check_valid && o_check_bad && i_check_used && !i_stamp_valid;
  assign wr_en   = i_stamp_valid || repair;
  assign wr_line = i_stamp_valid ? i_stamp_line : o_check_line;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_LINE),
      .DATA_W (TICK_W),
      .OUT_REG(1'b0)
  ) u_time (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (wr_en),
      .i_wr_addr          (wr_line),
      .i_wr_data          (now_tick),
      .i_rd_en            (1'b1),
      .i_rd_addr          (sweep_r),
      .o_rd_valid         (rd_valid),
      .o_rd_data          (rd_stamp),
      .o_err_corrected    (rd_corrected),
      .o_err_uncorrectable(rd_bad)
  );

  // READ STAGE
  // A word written in the read cycle or the cycle after comes out old, so its verdict is dropped.
  logic [LINE_W-1:0] read_line_r;
  logic              read_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_hit_r <= 1'b0;
    end else begin
      read_hit_r <= wr_en && wr_line == sweep_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_line_r <= sweep_r;
  end

  // VERDICT STAGE
  logic check_valid_r;
  logic check_expired_r;
  logic check_corrected_r;
  logic check_bad_r;
  logic [LINE_W-1:0] check_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r     <= 1'b0;
      check_expired_r   <= 1'b0;
      check_corrected_r <= 1'b0;
      check_bad_r       <= 1'b0;
    end else begin
      check_valid_r     <= rd_valid && !read_hit_r && !(wr_en && wr_line == read_line_r);
      check_expired_r   <= !rd_bad && TICK_W'(now_tick - rd_stamp) > limit_r;
      check_corrected_r <= rd_corrected;
      check_bad_r       <= rd_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    check_line_r <= read_line_r;
  end

  assign o_check_valid     = check_valid_r;
  assign o_check_line      = check_line_r;
  assign o_check_expired   = check_valid_r && check_expired_r;
  assign o_check_corrected = check_valid_r && check_corrected_r;
  assign o_check_bad       = check_valid_r && check_bad_r;

  // ASSERTIONS
  a_sweep_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sweep_r) < NUM_LINE);
  a_verdict_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_check_expired && o_check_bad));
  a_repair_needs_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) repair |-> i_check_used);

endmodule
