// Event counters, error log and VI teardown control.
module kh_err
  import kh_pkg::*;
#(
    parameter int unsigned NUM_LOG_SRC = 8,
    parameter int unsigned NUM_TD_SRC  = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER BUS
    input  kh_rb_req_t i_rb_req,
    output kh_rb_rsp_t o_rb_rsp,

    // EVENTS
    input kh_ctr_vec_t                   i_ctr,
    input kh_ecc_rpt_t [NUM_ECC_SRC-1:0] i_ecc,

    // LOG SOURCES
    input  logic        [NUM_LOG_SRC-1:0] i_log_valid,
    output logic        [NUM_LOG_SRC-1:0] o_log_ready,
    input  kh_log_rec_t                   i_log      [NUM_LOG_SRC],
    input  logic        [NUM_LOG_SRC-1:0] i_log_lost,

    // TEARDOWN
    input  logic         [NUM_TD_SRC-1:0] i_td_busy,
    output kh_teardown_t                  o_teardown,
    output kh_td_state_t                  o_td_state
);

  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned LOG_SRC_W = NUM_LOG_SRC > 1 ? $clog2(NUM_LOG_SRC) : 1;
  localparam int unsigned WORDS_PER_LINE = 8;
  localparam int unsigned STEP_W = 6;  // per-cycle counter increment
  localparam int unsigned LOST_CNT_W = $clog2(NUM_LOG_SRC + 2);
  localparam int unsigned QUIET_CYCLES = 4;  // all busy bits low this long after the pulse
  localparam logic [COUNTER_W-1:0] SATURATED = '1;

  // REQUEST STAGE
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rb_req_t req_r;  // only line, strobes and the TD_START byte matter here
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r.valid <= 1'b0;
    end else begin
      req_r.valid <= i_rb_req.valid && (i_rb_req.region == RB_COUNTER
          || i_rb_req.region == RB_ERRLOG || i_rb_req.region == RB_TEARDOWN);
    end
  end

  always_ff @(posedge i_clk) begin
    req_r.write  <= i_rb_req.write;
    req_r.priv   <= i_rb_req.priv;
    req_r.region <= i_rb_req.region;
    req_r.vi     <= i_rb_req.vi;
    req_r.chan   <= i_rb_req.chan;
    req_r.line   <= i_rb_req.line;
    req_r.wdata  <= i_rb_req.wdata;
    req_r.wstrb  <= i_rb_req.wstrb;
  end

  // COUNTERS
  kh_ctr_vec_t                                   events_r;
  logic        [STEP_W-1:0]                ecc_corrected_r;
  logic        [STEP_W-1:0]                ecc_uncorrected_r;
  logic        [NUM_COUNTERS-1:0][COUNTER_W-1:0] counter_r;
  logic        [NUM_COUNTERS-1:0]                counter_clear;
  logic        [NUM_COUNTERS-1:0][STEP_W-1:0] increment;

  function automatic logic [STEP_W-1:0] corrected_sum(input kh_ecc_rpt_t [NUM_ECC_SRC-1:0] rpt);
    logic [STEP_W-1:0] total;
    total = '0;
    for (int index = 0; index < NUM_ECC_SRC; index++) begin
      total = total + STEP_W'(rpt[index].corrected);
    end
    return total;
  endfunction

  function automatic logic [STEP_W-1:0] uncorrected_sum(input kh_ecc_rpt_t [NUM_ECC_SRC-1:0] rpt);
    logic [STEP_W-1:0] total;
    total = '0;
    for (int index = 0; index < NUM_ECC_SRC; index++) begin
      total = total + STEP_W'(rpt[index].uncorrected);
    end
    return total;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r          <= '0;
      ecc_corrected_r   <= '0;
      ecc_uncorrected_r <= '0;
    end else begin
      events_r          <= i_ctr;
      ecc_corrected_r   <= corrected_sum(i_ecc);
      ecc_uncorrected_r <= uncorrected_sum(i_ecc);
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      increment[index] = STEP_W'(events_r[index]);
      counter_clear[index] = req_r.valid && req_r.write && req_r.region == RB_COUNTER
          && int'(req_r.line) == index / WORDS_PER_LINE
          && |req_r.wstrb[(index%WORDS_PER_LINE)*8+:8];
    end
    increment[CTR_ECC_CORRECTED]   = ecc_corrected_r;
    increment[CTR_ECC_UNCORRECTED] = ecc_uncorrected_r;
  end

  // An increment that meets a clear is kept, so no event is lost
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_r <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (counter_clear[index]) begin
          counter_r[index] <= COUNTER_W'(increment[index]);
        end else begin
          counter_r[index] <= saturate(counter_r[index], COUNTER_W'(increment[index]));
        end
      end
    end
  end

  function automatic logic [COUNTER_W-1:0] saturate(input logic [COUNTER_W-1:0] value,
                                                    input logic [COUNTER_W-1:0] amount);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, value} + {1'b0, amount};
    return sum[COUNTER_W] ? SATURATED : sum[COUNTER_W-1:0];
  endfunction

  // ERROR LOG
  logic        [        NUM_LOG_SRC-1:0] log_grant;
  logic        [          LOG_SRC_W-1:0] log_index;
  logic                                  log_any;
  logic                                  log_push_ready;
  logic                                  log_head_valid;
  kh_log_rec_t                           log_head;
  logic                                  log_pop;
  logic        [          COUNTER_W-1:0] overflow_r;
  logic        [         LOST_CNT_W-1:0] lost_now;
  logic        [$clog2(LOG_DEPTH+1)-1:0] log_count;

  kh_rr_arb #(
      .N(NUM_LOG_SRC)
  ) u_log_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_log_valid),
      .i_accept     (log_any),
      .o_grant      (log_grant),
      .o_grant_index(log_index),
      .o_valid      (log_any)
  );

  // The log always drains its sources and drops into the overflow count when full
  assign o_log_ready = log_grant;
  assign log_pop = req_r.valid && !req_r.write && req_r.region == RB_ERRLOG && req_r.line == '0
      && log_head_valid;

  kh_fifo #(
      .WIDTH($bits(kh_log_rec_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_any),
      .o_ready(log_push_ready),
      .i_data (i_log[log_index]),
      .o_valid(log_head_valid),
      .i_ready(log_pop),
      .o_data (log_head),
      .o_count(log_count)
  );

  always_comb begin
    lost_now = LOST_CNT_W'(log_any && !log_push_ready);
    for (int index = 0; index < NUM_LOG_SRC; index++) begin
      lost_now = lost_now + LOST_CNT_W'(i_log_lost[index]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= '0;
    end else begin
      overflow_r <= saturate(overflow_r, COUNTER_W'(lost_now));
    end
  end

  // TEARDOWN
  logic                          td_start;
  logic                          td_busy_r;
  logic                          td_done_r;
  logic [              VI_W-1:0] td_vi_r;
  logic                          td_pulse_r;
  logic [$clog2(QUIET_CYCLES):0] td_quiet_r;
  logic                          td_any_busy;

  assign td_start = i_rb_req.valid && i_rb_req.write && i_rb_req.region == RB_TEARDOWN
      && i_rb_req.line == '0 && i_rb_req.wstrb[0] && !td_busy_r;
  assign td_any_busy = |i_td_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_busy_r  <= 1'b0;
      td_done_r  <= 1'b0;
      td_vi_r    <= '0;
      td_pulse_r <= 1'b0;
      td_quiet_r <= '0;
    end else begin
      td_pulse_r <= td_start;
      if (td_start) begin
        td_busy_r  <= 1'b1;
        td_done_r  <= 1'b0;
        td_vi_r    <= i_rb_req.wdata[VI_W-1:0];
        td_quiet_r <= '0;
      end else if (td_busy_r && !td_pulse_r) begin
        if (td_any_busy) begin
          td_quiet_r <= '0;
        end else if (td_quiet_r == ($clog2(QUIET_CYCLES) + 1)'(QUIET_CYCLES - 1)) begin
          td_busy_r <= 1'b0;
          td_done_r <= 1'b1;
        end else begin
          td_quiet_r <= td_quiet_r + 1'b1;
        end
      end
    end
  end

  assign o_teardown = '{ecc: 1'b0, valid: td_pulse_r, vi: td_vi_r};
  assign o_td_state = '{busy: td_busy_r, vi: td_vi_r};

  // ANSWER
  kh_rb_rsp_t              rsp_r;
  logic       [DATA_W-1:0] rdata;

  always_comb begin
    rdata = '0;
    if (req_r.valid && !req_r.write) begin
      case (req_r.region)
        RB_COUNTER: begin
          for (int slot = 0; slot < WORDS_PER_LINE; slot++) begin
            if (int'(req_r.line) * WORDS_PER_LINE + slot < NUM_COUNTERS) begin
              rdata[slot*64+:COUNTER_W] = counter_r[int'(req_r.line)*WORDS_PER_LINE+slot];
            end
          end
        end
        RB_ERRLOG: begin
          if (req_r.line == '0) begin
            rdata[63] = log_head_valid;
            if (log_head_valid) begin
              rdata[55:48] = log_head.code;
              rdata[47:32] = log_head.node;
              rdata[31:24] = log_head.vi;
              rdata[7:0] = log_head.kind;
              rdata[64+:32] = log_head.tag;
            end
            rdata[128+:COUNTER_W] = overflow_r;
          end
        end
        RB_TEARDOWN: begin
          if (req_r.line == '0) begin
            rdata[64+:16] = {td_vi_r, 6'd0, td_done_r, td_busy_r};
          end
        end
        default: rdata = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.err   <= 1'b0;
      rsp_r.rdata <= rdata;
    end
  end

  assign o_rb_rsp = rsp_r;

  // ASSERTIONS
  a_pulse_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_teardown.valid |=> !o_teardown.valid);

  a_pulse_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_teardown.valid |-> o_td_state.busy);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rb_req.valid && i_rb_req.write && i_rb_req.region == RB_TEARDOWN && i_rb_req.line == '0
      && i_rb_req.wstrb[0] |-> !td_busy_r);

  a_log_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_log_ready));

  a_log_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_log_ready & ~i_log_valid) == '0);

  a_overflow_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow_r >= $past(overflow_r));

  a_log_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(log_count) <= LOG_DEPTH);

  a_no_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rb_rsp.err);

endmodule
