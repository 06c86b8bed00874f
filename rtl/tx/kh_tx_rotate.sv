// Landing buffer reader and byte rotator for launched packets.
module kh_tx_rotate
  import kh_pkg::*;
  import kh_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic            i_job_valid,
    output logic            o_job_ready,
    input  kh_tx_read_job_t i_job,

    output logic              o_lb_rd_en,
    output logic [  LB_W-1:0] o_lb_rd_addr,
    input  logic [DATA_W-1:0] i_lb_rd_data,
    output logic              o_free_valid,  // the job's landing lines are read
    output logic [       4:0] o_free_lines,
    output logic [  LB_W-1:0] o_free_base,

    output logic     o_data_valid,
    input  logic     i_data_ready,
    output kh_beat_t o_data
);

  localparam int BEAT_DEPTH = 4;

  // JOB QUEUE
  logic                  job_valid;
  kh_tx_read_job_t       job_head;
  logic                  job_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic            [1:0] job_count;  // room comes from o_ready
  // verilator lint_on UNUSEDSIGNAL

  kh_fifo #(
      .WIDTH($bits(kh_tx_read_job_t)),
      .DEPTH(2)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_valid),
      .o_ready(o_job_ready),
      .i_data (i_job),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job_head),
      .o_count(job_count)
  );

  // READER
  logic                                       rd_active_r;
  kh_tx_read_job_t                            rd_job_r;
  logic            [                     4:0] rd_step_r;
  logic            [                     4:0] rd_steps;
  logic                                       rd_go;
  logic                                       rd_last_step;
  logic                                       beat_credit;
  logic            [$clog2(BEAT_DEPTH+1)-1:0] beat_count;

  logic                                       p1_valid_r;
  logic                                       p1_emit_r;
  logic                                       p1_zero_r;
  logic                                       p1_start_r;
  logic                                       p1_first_r;
  logic                                       p1_last_r;
  logic            [                     5:0] p1_rot_r;
  logic            [                     5:0] p1_lo_r;
  logic            [                     5:0] p1_hi_r;
  logic            [              DATA_W-1:0] prev_r;

  assign rd_steps = rd_job_r.skip ? 5'd1 : rd_job_r.nout + 5'(rd_job_r.prime);
  assign beat_credit = 32'(beat_count) + 32'(p1_valid_r) < BEAT_DEPTH;
  assign rd_go = rd_active_r && beat_credit;
  assign rd_last_step = rd_go && rd_step_r == rd_steps - 1'b1;
  assign job_pop = job_valid && (!rd_active_r || rd_last_step);
  assign o_lb_rd_en = rd_go && !rd_job_r.skip && rd_step_r < rd_job_r.nsrc;
  assign o_lb_rd_addr = lb_line(rd_job_r.base, 6'(rd_step_r));
  assign o_free_valid = rd_last_step;
  assign o_free_lines = rd_job_r.nsrc;
  assign o_free_base = rd_job_r.base;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_step_r   <= '0;
      p1_valid_r  <= 1'b0;
    end else begin
      if (job_pop) begin
        rd_active_r <= 1'b1;
        rd_step_r   <= '0;
      end else if (rd_last_step) begin
        rd_active_r <= 1'b0;
      end else if (rd_go) begin
        rd_step_r <= rd_step_r + 1'b1;
      end
      p1_valid_r <= rd_go && !rd_job_r.skip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_pop) rd_job_r <= job_head;
    p1_emit_r  <= !(rd_job_r.prime && rd_step_r == '0);
    p1_zero_r  <= rd_step_r >= rd_job_r.nsrc;
    p1_start_r <= rd_step_r == '0;
    p1_first_r <= rd_step_r == 5'(rd_job_r.prime);
    p1_last_r  <= rd_step_r == rd_steps - 1'b1;
    p1_rot_r   <= rd_job_r.rot;
    p1_lo_r    <= rd_job_r.lo;
    p1_hi_r    <= rd_job_r.hi;
  end

  // ROTATOR
  logic     [  DATA_W-1:0] line;
  logic     [  DATA_W-1:0] prev;
  // verilator lint_off UNUSEDSIGNAL
  logic     [2*DATA_W-1:0] joined;  // upper half is shifted out
  // verilator lint_on UNUSEDSIGNAL
  logic     [  DATA_W-1:0] rotated;
  logic     [  STRB_W-1:0] keep;
  kh_beat_t                beat_in;
  logic                    beat_push;
  logic                    beat_in_ready;

  always_comb begin
    line = p1_zero_r ? '0 : i_lb_rd_data;
    prev = p1_start_r ? '0 : prev_r;
    joined = {line, prev} >> {p1_rot_r, 3'b000};
    rotated = joined[DATA_W-1:0];
    keep = '1;
    if (p1_first_r) keep = keep & (STRB_W'('1) << p1_lo_r);
    if (p1_last_r) keep = keep & (STRB_W'('1) >> (6'd63 - p1_hi_r));
    for (int b = 0; b < STRB_W; b++) begin
      beat_in.data[8*b+:8] = keep[b] ? rotated[8*b+:8] : 8'd0;
    end
    beat_in.last = p1_last_r;
    beat_push = p1_valid_r && p1_emit_r;
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) prev_r <= line;
  end

  kh_fifo #(
      .WIDTH($bits(kh_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_push),
      .o_ready(beat_in_ready),
      .i_data (beat_in),
      .o_valid(o_data_valid),
      .i_ready(i_data_ready),
      .o_data (o_data),
      .o_count(beat_count)
  );

  // ASSERTIONS
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> beat_in_ready);
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> o_job_ready);

endmodule
