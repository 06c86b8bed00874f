// Event counters, error log and VI teardown control.
module kh_err
  import kh_pkg::*;
#(
    parameter int unsigned NUM_VI      = LARGE_NUM_VI,
    parameter int unsigned NUM_LOG_SRC = 8,
    parameter int unsigned NUM_TD_SRC  = 10
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [NODE_W-1:0] i_node_id,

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
  localparam int unsigned WORDS_PER_LINE = 8;
  localparam int unsigned STEP_W = 6;  // per-cycle counter increment
  localparam int unsigned LOG_REQ_N = NUM_LOG_SRC + NUM_ECC_SRC;
  localparam int unsigned LOG_REQ_W = $clog2(LOG_REQ_N);
  localparam int unsigned ECC_LOST_W = $clog2(NUM_ECC_SRC * ((1 << ECC_CNT_W) - 1) + 1);
  localparam int unsigned LOST_CNT_W = ECC_LOST_W + 1;
  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);
  localparam int unsigned PICK_GROUP = 16;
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
  logic        [      STEP_W-1:0]                ecc_corrected_r;
  logic        [      STEP_W-1:0]                ecc_uncorrected_r;
  logic        [NUM_COUNTERS-1:0][COUNTER_W-1:0] counter_r;
  logic        [NUM_COUNTERS-1:0]                counter_clear;
  logic        [NUM_COUNTERS-1:0][   STEP_W-1:0] increment;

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

  // ECC RECORDS
  // Units report without a ready, so each source holds one record until the log arbiter
  // takes it. Further uncorrectable errors of that source are only counted as lost.
  logic        [NUM_ECC_SRC-1:0] ecc_pend_r;
  kh_log_rec_t                   ecc_rec       [NUM_ECC_SRC];
  logic        [            7:0] ecc_ram_r     [NUM_ECC_SRC];
  logic        [ECC_INDEX_W-1:0] ecc_index_r   [NUM_ECC_SRC];
  logic        [NUM_ECC_SRC-1:0] ecc_disable_r;
  logic        [NUM_ECC_SRC-1:0] ecc_taken;
  logic        [NUM_ECC_SRC-1:0] ecc_capture;
  logic        [ ECC_LOST_W-1:0] ecc_lost;

  always_comb begin
    ecc_lost = '0;
    for (int source = 0; source < NUM_ECC_SRC; source++) begin
      ecc_capture[source] = i_ecc[source].uncorrected != '0
          && (!ecc_pend_r[source] || ecc_taken[source]);
      ecc_lost = ecc_lost + ECC_LOST_W'(i_ecc[source].uncorrected)
          - ECC_LOST_W'(ecc_capture[source]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_pend_r <= '0;
    end else begin
      ecc_pend_r <= (ecc_pend_r & ~ecc_taken) | ecc_capture;
    end
  end

  // Kind and code are constants, so only the fields that change are held
  always_ff @(posedge i_clk) begin
    for (int source = 0; source < NUM_ECC_SRC; source++) begin
      if (ecc_capture[source]) begin
        ecc_ram_r[source]     <= i_ecc[source].ram;
        ecc_index_r[source]   <= i_ecc[source].index;
        ecc_disable_r[source] <= i_ecc[source].disable_vi;
      end
    end
  end

  always_comb begin
    for (int source = 0; source < NUM_ECC_SRC; source++) begin
      ecc_rec[source].kind = LOG_ECC_UNCORR;
      ecc_rec[source].vi   = ecc_disable_r[source] ? ecc_index_r[source][VI_W-1:0] : '0;
      ecc_rec[source].node = i_node_id;
      ecc_rec[source].tag  = {8'd0, ecc_ram_r[source], ecc_index_r[source]};
      ecc_rec[source].code = ST_ECC;
    end
  end

  // ERROR LOG
  logic        [          LOG_REQ_N-1:0] log_request;
  logic        [          LOG_REQ_N-1:0] log_grant;
  logic        [          LOG_REQ_W-1:0] log_index;
  kh_log_rec_t                           log_record     [LOG_REQ_N];
  logic                                  log_any;
  logic                                  log_push_ready;
  logic                                  log_head_valid;
  kh_log_rec_t                           log_head;
  logic                                  log_pop;
  logic        [          COUNTER_W-1:0] overflow_r;
  logic        [         LOST_CNT_W-1:0] lost_now;
  logic        [$clog2(LOG_DEPTH+1)-1:0] log_count;

  // Unit sources first, then one requester per ECC report source
  always_comb begin
    log_request = {ecc_pend_r, i_log_valid};
    for (int source = 0; source < NUM_LOG_SRC; source++) begin
      log_record[source] = i_log[source];
    end
    for (int source = 0; source < NUM_ECC_SRC; source++) begin
      log_record[NUM_LOG_SRC+source] = ecc_rec[source];
    end
  end

  kh_rr_arb #(
      .N(LOG_REQ_N)
  ) u_log_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (log_request),
      .i_accept     (log_any),
      .o_grant      (log_grant),
      .o_grant_index(log_index),
      .o_valid      (log_any)
  );

  // The log always drains its sources and drops into the overflow count when full
  assign o_log_ready = log_grant[NUM_LOG_SRC-1:0];
  assign ecc_taken = log_grant[LOG_REQ_N-1:NUM_LOG_SRC];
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
      .i_data (log_record[log_index]),
      .o_valid(log_head_valid),
      .i_ready(log_pop),
      .o_data (log_head),
      .o_count(log_count)
  );

  always_comb begin
    lost_now = LOST_CNT_W'(log_any && !log_push_ready) + LOST_CNT_W'(ecc_lost);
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

  // TEARDOWN STATE
  logic                          bus_start;
  logic                          host_start;
  logic                          ecc_start;
  logic                          td_start;
  logic [              VI_W-1:0] start_vi;
  logic                          start_ecc;
  logic                          host_wait_r;
  logic [              VI_W-1:0] host_wait_vi_r;
  logic                          td_busy_r;
  logic                          td_done_r;
  logic                          td_ecc_r;
  logic [              VI_W-1:0] td_vi_r;
  logic                          td_pulse_r;
  logic [$clog2(QUIET_CYCLES):0] td_quiet_r;
  logic                          td_any_busy;

  // TEARDOWN REQUESTS
  // One request bit per VI, so every VI can wait at once and a repeated report sets a bit
  // that is already set. A report for the VI being torn down is dropped.
  logic [            NUM_VI-1:0] ecc_request_r;
  logic [            NUM_VI-1:0] ecc_request_new;
  logic                          pick_valid;
  logic [          VI_IDX_W-1:0] pick_index;

  always_comb begin
    ecc_request_new = '0;
    for (int source = 0; source < NUM_ECC_SRC; source++) begin
      if (i_ecc[source].disable_vi && 32'(i_ecc[source].index) < NUM_VI) begin
        ecc_request_new[VI_IDX_W'(i_ecc[source].index)] = 1'b1;
      end
    end
    if (td_busy_r && 32'(td_vi_r) < NUM_VI) begin
      ecc_request_new[VI_IDX_W'(td_vi_r)] = 1'b0;
    end
  end

  kh_prio_enc2 #(
      .N    (NUM_VI),
      .GROUP(PICK_GROUP)
  ) u_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(ecc_request_r),
      .i_accept(ecc_start),
      .o_valid(pick_valid),
      .o_index(pick_index)
  );

  // TEARDOWN
  // A TD_START from the bus wins over a waiting ECC request. One that finds an ECC teardown
  // already busy, started while the write was on its way through kh_host_if, waits in
  // host_wait_r and starts as soon as that teardown ends.

  assign bus_start = i_rb_req.valid && i_rb_req.write && i_rb_req.region == RB_TEARDOWN
      && i_rb_req.line == '0 && i_rb_req.wstrb[0];
  assign host_start = !td_busy_r && (bus_start || host_wait_r);
  assign ecc_start = !td_busy_r && !bus_start && !host_wait_r && pick_valid
      && ecc_request_r[pick_index];
  assign td_start = host_start || ecc_start;
  assign td_any_busy = |i_td_busy;

  always_comb begin
    if (ecc_start) begin
      start_vi = VI_W'(pick_index);
    end else if (host_wait_r) begin
      start_vi = host_wait_vi_r;
    end else begin
      start_vi = i_rb_req.wdata[VI_W-1:0];
    end
    start_ecc = ecc_start || (32'(start_vi) < NUM_VI
        && (ecc_request_r[VI_IDX_W'(start_vi)] || ecc_request_new[VI_IDX_W'(start_vi)]));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_request_r <= '0;
    end else begin
      ecc_request_r <= ecc_request_r | ecc_request_new;
      if (td_start && 32'(start_vi) < NUM_VI) begin
        ecc_request_r[VI_IDX_W'(start_vi)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_wait_r    <= 1'b0;
      host_wait_vi_r <= '0;
    end else if (bus_start && td_busy_r) begin
      host_wait_r    <= 1'b1;
      host_wait_vi_r <= i_rb_req.wdata[VI_W-1:0];
    end else if (host_start) begin
      host_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_busy_r  <= 1'b0;
      td_done_r  <= 1'b0;
      td_ecc_r   <= 1'b0;
      td_vi_r    <= '0;
      td_pulse_r <= 1'b0;
      td_quiet_r <= '0;
    end else begin
      td_pulse_r <= td_start;
      if (td_start) begin
        td_busy_r  <= 1'b1;
        td_done_r  <= 1'b0;
        td_ecc_r   <= start_ecc;
        td_vi_r    <= start_vi;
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

  assign o_teardown = '{ecc: td_ecc_r, valid: td_pulse_r, vi: td_vi_r};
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
            rdata[64+:16] = {td_vi_r, 5'd0, td_ecc_r, td_done_r, td_busy_r};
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

  a_one_host_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bus_start |-> !host_wait_r);

  a_host_wait_behind_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_wait_r |-> td_busy_r || host_start);

  for (genvar source = 0; source < NUM_ECC_SRC; source++) begin : g_report
    a_disable_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ecc[source].disable_vi |-> 32'(i_ecc[source].index) < NUM_VI);
  end

  a_start_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      td_busy_r && 32'(td_vi_r) < NUM_VI |-> !ecc_request_r[VI_IDX_W'(td_vi_r)]);

  a_log_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(log_grant));

  a_log_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (log_grant & ~log_request) == '0);

  a_overflow_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow_r >= $past(overflow_r));

  a_log_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(log_count) <= LOG_DEPTH);

  a_no_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rb_rsp.err);

endmodule
