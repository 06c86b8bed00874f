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

  // SWEEP
  logic              wr_en;
  logic [LINE_W-1:0] wr_line;
  logic [TICK_W-1:0] wr_stamp;
  logic [LINE_W-1:0] rd_line;
  logic              rd_valid;
  logic [TICK_W-1:0] rd_stamp;
  logic              rd_corrected;
  logic              rd_bad;

  // The pointer visits one line per cycle and never waits
  kh_deadline_sweep #(
      .NUM_ENT(NUM_LINE),
      .STAMP_W(TICK_W)
  ) u_sweep (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (i_tick),
      .i_limit          (TICK_W'(i_deadline >> TICK_SHIFT)),
      .i_stamp_valid    (i_stamp_valid),
      .i_stamp_ent      (i_stamp_line),
      .i_hold           (1'b0),
      .i_rewind         (1'b0),
      .o_ram_wr_en      (wr_en),
      .o_ram_wr_ent     (wr_line),
      .o_ram_wr_stamp   (wr_stamp),
      .o_ram_rd_ent     (rd_line),
      .i_ram_rd_valid   (rd_valid),
      .i_ram_rd_stamp   (rd_stamp),
      .i_ram_corrected  (rd_corrected),
      .i_ram_bad        (rd_bad),
      .o_check_valid    (o_check_valid),
      .o_check_ent      (o_check_line),
      .o_check_expired  (o_check_expired),
      .o_check_corrected(o_check_corrected),
      .o_check_bad      (o_check_bad),
      .i_check_used     (i_check_used)
  );

  // LAUNCH TIME RAM
  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_LINE),
      .DATA_W (TICK_W),
      .OUT_REG(1'b0)
  ) u_time (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (wr_en),
      .i_wr_addr          (wr_line),
      .i_wr_data          (wr_stamp),
      .i_rd_en            (1'b1),
      .i_rd_addr          (rd_line),
      .o_rd_valid         (rd_valid),
      .o_rd_data          (rd_stamp),
      .o_err_corrected    (rd_corrected),
      .o_err_uncorrectable(rd_bad)
  );

  // ASSERTIONS
  a_stamp_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stamp_valid |-> wr_en && wr_line == i_stamp_line);

endmodule
