// RX side of the formatter: one pipeline per VC, consumer ports, counters and log.
module kh_fmt_rx
  import kh_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int LOG_DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic          [NODE_W-1:0] i_node_id,
    // from kh_net
    input  logic          [NUM_VC-1:0] i_rx_valid,
    output logic          [NUM_VC-1:0] o_rx_ready,
    input  kh_rx_flit_t                i_rx_flit          [NUM_VC],
    input  logic          [TIME_W-1:0] i_rx_arrival       [NUM_VC],
    input  logic                       i_rx_answer_valid,
    output logic                       o_rx_answer_ready,
    input  kh_rx_flit_t                i_rx_answer_flit,
    // WRITE and READ_REQ
    output logic                       o_rx0_valid,
    input  logic                       i_rx0_ready,
    output kh_rx_flit_t                o_rx0_flit,
    output logic          [TIME_W-1:0] o_rx0_arrival,
    output logic                       o_rx0_verdict_valid,
    output logic                       o_rx0_verdict_ok,
    // READ_RESP and READ_ERR
    output logic                       o_rx1_valid,
    input  logic                       i_rx1_ready,
    output kh_rx_flit_t                o_rx1_flit,
    output logic          [TIME_W-1:0] o_rx1_arrival,
    output logic                       o_rx1_verdict_valid,
    output logic                       o_rx1_verdict_ok,
    // MBX
    output logic                       o_mbx_valid,
    input  logic                       i_mbx_ready,
    output kh_rx_flit_t                o_mbx_flit,
    output logic          [TIME_W-1:0] o_mbx_arrival,
    output logic                       o_mbx_verdict_valid,
    output logic                       o_mbx_verdict_ok,
    // answers for kh_rel
    output logic                       o_rel_ans_valid,
    output kh_answer_rx_t              o_rel_ans,
    // counters and error log
    output kh_ctr_vec_t                o_ctr,
    output logic                       o_log_valid,
    input  logic                       i_log_ready,
    output kh_log_rec_t                o_log,
    output logic                       o_log_lost
);

  localparam int NUM_RX_CTR = 7;
  localparam int STREAMS = 3;  // VC0, VC1 data, VC1 answers
  localparam int S_ANSWER = 2;
  localparam int PEND_MAX = NUM_VC * RX_CREDITS + STREAMS;  // backlog bound
  localparam int PEND_W = $clog2(PEND_MAX + 1);
  localparam kh_counter_e FIRST_CTR = CTR_RX_PACKETS;

  // PIPELINES
  // VC1 answers have their own pipeline, fed from their own queue in kh_net, so they are checked
  // and passed to kh_rel while a READ_RESP waits for kh_rx.
  logic [STREAMS-1:0] in_valid;
  logic [STREAMS-1:0] in_ready;
  kh_rx_flit_t in_flit[STREAMS];
  logic [TIME_W-1:0] in_arrival[STREAMS];
  logic [STREAMS-1:0] fwd_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STREAMS-1:0] fwd_dest;  // the answer pipeline forwards nothing
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STREAMS-1:0] fwd_ready;
  kh_rx_flit_t fwd_flit[STREAMS];
  logic [TIME_W-1:0] fwd_arrival[STREAMS];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STREAMS-1:0] verdict_valid;  // none from the answer pipeline
  logic [STREAMS-1:0] verdict_dest;  // VC1 has one consumer
  logic [STREAMS-1:0] verdict_ok;
  kh_answer_rx_t ans[STREAMS];  // answers only
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STREAMS-1:0] ans_valid;
  logic [STREAMS-1:0] count_valid;
  kh_counter_e count[STREAMS];
  logic [STREAMS-1:0] drop_valid;
  kh_log_rec_t drop[STREAMS];

  assign in_valid = {i_rx_answer_valid, i_rx_valid};
  assign in_flit = '{i_rx_flit[0], i_rx_flit[1], i_rx_answer_flit};
  assign in_arrival = '{i_rx_arrival[0], i_rx_arrival[1], '0};
  assign o_rx_ready = in_ready[NUM_VC-1:0];
  assign o_rx_answer_ready = in_ready[S_ANSWER];

  assign fwd_ready[0] = fwd_dest[0] ? i_mbx_ready : i_rx0_ready;
  assign fwd_ready[1] = i_rx1_ready;
  assign fwd_ready[S_ANSWER] = 1'b1;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_vc
    kh_fmt_rx_vc #(
        .NUM_VI (NUM_VI),
        .VC     (stream == 0 ? 0 : 1),
        .FORWARD(stream != S_ANSWER)
    ) u_vc (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_node_id      (i_node_id),
        .i_valid        (in_valid[stream]),
        .o_ready        (in_ready[stream]),
        .i_flit         (in_flit[stream]),
        .i_arrival      (in_arrival[stream]),
        .o_fwd_valid    (fwd_valid[stream]),
        .o_fwd_dest     (fwd_dest[stream]),
        .i_fwd_ready    (fwd_ready[stream]),
        .o_fwd_flit     (fwd_flit[stream]),
        .o_fwd_arrival  (fwd_arrival[stream]),
        .o_verdict_valid(verdict_valid[stream]),
        .o_verdict_dest (verdict_dest[stream]),
        .o_verdict_ok   (verdict_ok[stream]),
        .o_ans_valid    (ans_valid[stream]),
        .o_ans          (ans[stream]),
        .o_count_valid  (count_valid[stream]),
        .o_count        (count[stream]),
        .o_drop_valid   (drop_valid[stream]),
        .o_drop         (drop[stream])
    );
  end

  // CONSUMER PORTS
  assign o_rx0_valid = fwd_valid[0] && !fwd_dest[0];
  assign o_rx0_flit = fwd_flit[0];
  assign o_rx0_arrival = fwd_arrival[0];
  assign o_rx0_verdict_valid = verdict_valid[0] && !verdict_dest[0];
  assign o_rx0_verdict_ok = verdict_ok[0];

  assign o_mbx_valid = fwd_valid[0] && fwd_dest[0];
  assign o_mbx_flit = fwd_flit[0];
  assign o_mbx_arrival = fwd_arrival[0];
  assign o_mbx_verdict_valid = verdict_valid[0] && verdict_dest[0];
  assign o_mbx_verdict_ok = verdict_ok[0];

  assign o_rx1_valid = fwd_valid[1];
  assign o_rx1_flit = fwd_flit[1];
  assign o_rx1_arrival = fwd_arrival[1];
  assign o_rx1_verdict_valid = verdict_valid[1];
  assign o_rx1_verdict_ok = verdict_ok[1];

  // Only the answer queue of VC1 carries answers
  assign o_rel_ans_valid = ans_valid[S_ANSWER];
  assign o_rel_ans = ans[S_ANSWER];

  // COUNTERS
  // The pipelines can end packets in one cycle, so a second event on the same
  // counter waits in a backlog and is pulsed in a later cycle. The backlog
  // grows only while the pipelines take more flits than the link delivers, so
  // it stays within the 64 uncredited flits per VC plus one open packet per
  // pipeline.
  logic [ PEND_W-1:0] pend_r  [NUM_RX_CTR];
  logic [   PEND_W:0] pend_nxt[NUM_RX_CTR];
  logic [STREAMS-1:0] ctr_hit [NUM_RX_CTR];

  always_comb begin
    for (int index = 0; index < NUM_RX_CTR; index++) begin
      pend_nxt[index] = (PEND_W + 1)'(pend_r[index]);
      for (int stream = 0; stream < STREAMS; stream++) begin
        ctr_hit[index][stream] = count_valid[stream]
            && count[stream] == kh_counter_e'(int'(FIRST_CTR) + index);
        pend_nxt[index] = pend_nxt[index] + (PEND_W + 1)'(ctr_hit[index][stream]);
      end
      if (pend_nxt[index] != '0) begin
        pend_nxt[index] = pend_nxt[index] - 1'b1;
      end
    end
  end

  always_comb begin
    o_ctr = '0;
    for (int index = 0; index < NUM_RX_CTR; index++) begin
      o_ctr[int'(FIRST_CTR)+index] = (|ctr_hit[index]) || (i_rst_n && pend_r[index] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < NUM_RX_CTR; index++) begin
        pend_r[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_RX_CTR; index++) begin
        pend_r[index] <= PEND_W'(pend_nxt[index]);
      end
    end
  end

  // ERROR LOG
  // One drop is logged per cycle, VC0 first, and a second drop of the same cycle is lost.
  logic        log_push;
  logic        log_ready;
  logic        log_valid;
  logic        log_many;
  kh_log_rec_t log_rec;

  assign log_push = |drop_valid;
  assign log_many = (drop_valid & (drop_valid - 1'b1)) != '0;
  assign log_rec = drop_valid[0] ? drop[0] : (drop_valid[1] ? drop[1] : drop[S_ANSWER]);
  assign o_log_valid = i_rst_n && log_valid;
  assign o_log_lost = (log_push && !log_ready) || log_many;

  kh_fifo #(
      .WIDTH($bits(kh_log_rec_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_push),
      .o_ready(log_ready),
      .i_data(log_rec),
      .o_valid(log_valid),
      .i_ready(i_log_ready),
      .o_data(o_log),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()  // occupancy is tracked here
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ASSERTIONS
  a_answers_on_vc1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ans_valid[NUM_VC-1:0] == '0);
  a_vc1_one_consumer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_valid[1] |-> !fwd_dest[1]);
  a_answers_not_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fwd_valid[S_ANSWER]);

  for (genvar index = 0; index < NUM_RX_CTR; index++) begin : g_pend
    a_backlog_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pend_nxt[index]) <= PEND_MAX);
  end

endmodule
