// Fabric port: VC arbitration and credits, path choice and health, ingress buffers.
module kh_net
  import kh_pkg::*;
#(
    parameter int unsigned NUM_PATH = LARGE_NUM_PATH
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_rx_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the path, retry stop and drain fields of the configuration are used here
    input  kh_cfg_t                   i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [TIME_W-1:0] i_time,
    output kh_ctr_vec_t               o_ctr,
    output logic                      o_log_valid,
    input  logic                      i_log_ready,
    output kh_log_rec_t               o_log,
    output logic                      o_log_lost,
    output logic                      o_tx_valid,
    output logic                      o_tx_vc,
    output logic                      o_tx_head,
    output logic                      o_tx_tail,
    output logic         [DATA_W-1:0] o_tx_data,
    input  logic         [NUM_VC-1:0] i_tx_credit,
    input  logic                      i_rx_valid,
    input  logic                      i_rx_vc,
    input  logic                      i_rx_head,
    input  logic                      i_rx_tail,
    input  logic         [DATA_W-1:0] i_rx_data,
    output logic         [NUM_VC-1:0] o_rx_credit,
    input  logic                      i_ans_valid,
    output logic                      o_ans_ready,
    input  kh_flit_t                  i_ans_flit,
    // verilator lint_off UNUSEDSIGNAL
    // An answer is always one untracked flit, so only its frame is used
    input  kh_tx_side_t               i_ans_side,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      i_vc0_valid,
    output logic                      o_vc0_ready,
    input  kh_flit_t                  i_vc0_flit,
    input  kh_tx_side_t               i_vc0_side,
    input  logic                      i_vc1_valid,
    output logic                      o_vc1_ready,
    input  kh_flit_t                  i_vc1_flit,
    input  kh_tx_side_t               i_vc1_side,
    output logic                      o_depart_valid,
    output kh_depart_t                o_depart,
    input  logic                      i_path_req,
    input  logic                      i_path_avoid_valid,
    input  logic         [PATH_W-1:0] i_path_avoid,
    output logic         [PATH_W-1:0] o_path_id,
    input  logic                      i_path_rpt_valid,
    input  kh_path_rpt_t              i_path_rpt,
    output logic         [      15:0] o_path_status,
    output logic         [NUM_VC-1:0] o_rx_valid,
    input  logic         [NUM_VC-1:0] i_rx_ready,
    output kh_rx_flit_t               o_rx_flit         [NUM_VC],
    output logic         [TIME_W-1:0] o_rx_arrival      [NUM_VC],
    // VC1 answers, taken apart from the VC1 data packets
    output logic                      o_rx_answer_valid,
    input  logic                      i_rx_answer_ready,
    output kh_rx_flit_t               o_rx_answer_flit,

    // kh_rel answer queue near full: stop taking VC1 flits
    input logic i_vc1_hold
);

  localparam int unsigned STREAMS = 3;
  localparam int unsigned S_ANS = 0;
  localparam int unsigned S_VC0 = 1;
  localparam int unsigned S_VC1 = 2;
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned IN_COUNT_W = $clog2(IN_DEPTH + 1);
  localparam int unsigned RX_DEPTH = RX_CREDITS;
  localparam int unsigned RX_COUNT_W = $clog2(RX_DEPTH + 1);
  localparam int unsigned PATH_IDX_W = NUM_PATH > 1 ? $clog2(NUM_PATH) : 1;
  localparam int unsigned HOLD_W = 24;
  localparam int unsigned FAIL_CNT_W = 8;
  localparam int unsigned DRAIN_W = $bits(i_cfg.drain);

  // Stream entry held in front of the arbiter
  typedef struct packed {
    kh_flit_t          flit;
    kh_tx_side_t       side;
    logic [TIME_W-1:0] deadline;  // last pick cycle of a mailbox copy
  } stream_entry_t;

  typedef struct packed {
    logic              head;
    logic              tail;
    logic [DATA_W-1:0] data;
    logic [TIME_W-1:0] arrival;
  } rx_entry_t;

  typedef enum logic [1:0] {
    PATH_OK      = 2'd0,
    PATH_FAILED  = 2'd1,  // hold-down running
    PATH_PROBE   = 2'd2,  // next packet goes here
    PATH_PROBING = 2'd3   // probe sent, waiting for its report
  } path_state_e;

  // ---------------------------------------------------------------------------
  // TX INPUT STAGE
  logic [TIME_W-1:0] limit_r;  // L - W - H
  logic [REQ_TIME_W-1:0] age_base_r;  // this cycle less D / 2, modulo 2^25
  logic [STREAMS-1:0] in_valid;
  logic [STREAMS-1:0] in_ready;
  stream_entry_t in_entry[STREAMS];
  logic [STREAMS-1:0] st_valid;
  logic [STREAMS-1:0] st_pop;
  stream_entry_t st_entry[STREAMS];
  // verilator lint_off UNUSEDSIGNAL
  logic [IN_COUNT_W-1:0] st_count[STREAMS];  // occupancy, not needed
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    limit_r <= i_cfg.lifetime - TIME_W'(i_cfg.fabric_lat) - TIME_W'(i_cfg.rx_hold);
    age_base_r <= REQ_TIME_W'(i_time + 1'b1) - REQ_TIME_W'(i_cfg.drain >> 1);
  end

  // QUIET TIME AFTER RESET
  // quiet_r is high in cycle c after reset (c = 0 first) while c + 1 < DRAIN, because a head
  // picked in cycle c leaves in c + 1. The count starts at 2 so the compare stays on flops.
  // grace_r stays high while c + 1 <= DRAIN + DRAIN / 2. No copy is cancelled for its age
  // meanwhile, so a first copy held by the quiet time counts its age from the end of it.
  logic [DRAIN_W:0] quiet_count_r;
  logic [DRAIN_W:0] grace_limit_r;
  logic             quiet_r;
  logic             grace_r;

  always_ff @(posedge i_clk) begin
    grace_limit_r <= (DRAIN_W + 1)'(i_cfg.drain) + (DRAIN_W + 1)'(i_cfg.drain >> 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r       <= 1'b1;
      grace_r       <= 1'b1;
      quiet_count_r <= (DRAIN_W + 1)'(2);
    end else begin
      if (quiet_r) begin
        quiet_r <= quiet_count_r < (DRAIN_W + 1)'(i_cfg.drain);
      end
      if (grace_r) begin
        grace_r       <= quiet_r || quiet_count_r <= grace_limit_r;
        quiet_count_r <= quiet_count_r + 1'b1;
      end
    end
  end

  assign in_valid = {i_vc1_valid, i_vc0_valid, i_ans_valid};
  assign o_ans_ready = in_ready[S_ANS];
  assign o_vc0_ready = in_ready[S_VC0];
  assign o_vc1_ready = in_ready[S_VC1];

  always_comb begin
    in_entry[S_ANS] = '{flit: i_ans_flit, side: '0, deadline: '0};
    in_entry[S_ANS].side.nflits = FLIT_CNT_W'(1);
    in_entry[S_VC0] = '{
        flit: i_vc0_flit,
        side: i_vc0_side,
        deadline: i_vc0_side.first_time + limit_r
    };
    in_entry[S_VC1] = '{flit: i_vc1_flit, side: i_vc1_side, deadline: '0};
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    kh_fifo #(
        .WIDTH($bits(stream_entry_t)),
        .DEPTH(IN_DEPTH)
    ) u_stream (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(in_valid[stream]),
        .o_ready(in_ready[stream]),
        .i_data (in_entry[stream]),
        .o_valid(st_valid[stream]),
        .i_ready(st_pop[stream]),
        .o_data (st_entry[stream]),
        .o_count(st_count[stream])
    );
  end

  // ---------------------------------------------------------------------------
  // TX ARBITRATION
  logic [CREDIT_W-1:0] credit_r[NUM_VC];  // credits not yet reserved by a started packet
  logic busy_r[NUM_VC];  // a data packet is part way out on this VC
  logic drop_r[NUM_VC];  // the rest of a dropped packet is being consumed
  logic last_vc1_r;  // data stream that sent last
  logic ans_ok;
  logic vc0_ok;
  logic vc1_ok;
  logic vc0_mbx_expired;
  logic [STREAMS-1:0] aged;
  logic vc0_expired;
  logic vc1_expired;
  logic vc0_held;
  logic vc1_held;
  logic vc0_drop;
  logic vc1_drop;
  logic pick_ans;
  logic pick_vc0;
  logic pick_vc1;
  logic send;
  logic send_vc;
  kh_flit_t send_flit;
  // verilator lint_off UNUSEDSIGNAL
  kh_tx_side_t send_side;  // retry stop fields are used from the VC0 stream only
  // verilator lint_on UNUSEDSIGNAL
  logic [CREDIT_W-1:0] reserve[NUM_VC];

  // Tracked mailbox copies past their first departure must leave by the deadline
  assign vc0_mbx_expired = st_entry[S_VC0].side.tracked && st_entry[S_VC0].side.mbx &&
      !st_entry[S_VC0].side.first && $signed(
      i_time - st_entry[S_VC0].deadline
  ) >= 0;

  // Every tracked copy must leave within D / 2 of its launch or resend request, so a head picked
  // in cycle a is dropped when a - D / 2 is at or past its request. The age is taken modulo 2^25,
  // which is exact for ages below 2^24, and DRAIN is used as it stands.
  for (genvar stream = S_VC0; stream <= S_VC1; stream++) begin : g_age
    logic [REQ_TIME_W-1:0] past;

    assign past = age_base_r - st_entry[stream].side.req_time;
    assign aged[stream] = st_entry[stream].side.tracked && !grace_r && !past[REQ_TIME_W-1];
  end
  assign aged[S_ANS] = 1'b0;

  assign vc0_expired = vc0_mbx_expired || aged[S_VC0];
  assign vc1_expired = aged[S_VC1];

  // Tracked heads wait out the quiet time. An expired copy is still dropped, since it never
  // reaches the port.
  assign vc0_held = quiet_r && st_entry[S_VC0].side.tracked;
  assign vc1_held = quiet_r && st_entry[S_VC1].side.tracked;

  assign ans_ok = st_valid[S_ANS] && !busy_r[1] && credit_r[1] != '0;
  assign vc0_ok = st_valid[S_VC0] && !drop_r[0] && (busy_r[0] || (st_entry[S_VC0].flit.head &&
      (vc0_expired || (!vc0_held && credit_r[0] >= CREDIT_W'(st_entry[S_VC0].side.nflits)))));
  assign vc1_ok = st_valid[S_VC1] && !drop_r[1] && (busy_r[1] || (st_entry[S_VC1].flit.head &&
      !ans_ok && (vc1_expired ||
      (!vc1_held && credit_r[1] >= CREDIT_W'(st_entry[S_VC1].side.nflits)))));

  // Answers first, then data flits alternate between the two VCs
  assign pick_ans = ans_ok;
  assign pick_vc0 = !pick_ans && vc0_ok && (last_vc1_r || !vc1_ok);
  assign pick_vc1 = !pick_ans && vc1_ok && !pick_vc0;
  assign vc0_drop = pick_vc0 && !busy_r[0] && vc0_expired;
  assign vc1_drop = pick_vc1 && !busy_r[1] && vc1_expired;

  assign send = pick_ans || (pick_vc1 && !vc1_drop) || (pick_vc0 && !vc0_drop);
  assign send_vc = !pick_vc0;

  always_comb begin
    send_flit = st_entry[S_VC1].flit;
    send_side = st_entry[S_VC1].side;
    if (pick_ans) begin
      send_flit = st_entry[S_ANS].flit;
      send_side = st_entry[S_ANS].side;
    end else if (pick_vc0) begin
      send_flit = st_entry[S_VC0].flit;
      send_side = st_entry[S_VC0].side;
    end
  end

  assign st_pop[S_ANS] = pick_ans;
  assign st_pop[S_VC0] = pick_vc0 || (drop_r[0] && st_valid[S_VC0]);
  assign st_pop[S_VC1] = pick_vc1 || (drop_r[1] && st_valid[S_VC1]);

  // A packet reserves credits for all its flits when its head leaves
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      reserve[vc] = '0;
    end
    if (send && send_flit.head) begin
      reserve[send_vc] = CREDIT_W'(send_side.nflits);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        credit_r[vc] <= CREDIT_W'(RX_CREDITS);
        busy_r[vc]   <= 1'b0;
        drop_r[vc]   <= 1'b0;
      end
      last_vc1_r <= 1'b0;
    end else begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        credit_r[vc] <= credit_r[vc] + CREDIT_W'(i_tx_credit[vc]) - reserve[vc];
      end
      if (send && !pick_ans) begin
        busy_r[send_vc] <= !send_flit.tail;
      end
      if (vc0_drop) begin
        drop_r[0] <= !st_entry[S_VC0].flit.tail;
      end else if (drop_r[0] && st_valid[S_VC0] && st_entry[S_VC0].flit.tail) begin
        drop_r[0] <= 1'b0;
      end
      if (vc1_drop) begin
        drop_r[1] <= !st_entry[S_VC1].flit.tail;
      end else if (drop_r[1] && st_valid[S_VC1] && st_entry[S_VC1].flit.tail) begin
        drop_r[1] <= 1'b0;
      end
      if (pick_vc0) begin
        last_vc1_r <= 1'b0;
      end else if (pick_vc1) begin
        last_vc1_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TX OUTPUT REGISTER AND DEPARTURES
  // A copy dropped for its age is reported as a plain departure, so kh_rel takes it as lost in
  // the fabric and sends the packet again after its timeout. Only the mailbox retry stop
  // reports an expired copy, which ends the packet.
  logic depart_nxt;

  assign depart_nxt = (send && send_flit.head && send_side.tracked) || vc0_drop || vc1_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tx_valid     <= 1'b0;
      o_tx_vc        <= 1'b0;
      o_tx_head      <= 1'b0;
      o_tx_tail      <= 1'b0;
      o_depart_valid <= 1'b0;
    end else begin
      o_tx_valid     <= send;
      o_tx_vc        <= send && send_vc;
      o_tx_head      <= send && send_flit.head;
      o_tx_tail      <= send && send_flit.tail;
      o_depart_valid <= depart_nxt;
    end
  end

  // The flit leaves in the cycle after the pick, so stamp it with the next cycle
  always_ff @(posedge i_clk) begin
    if (send) begin
      o_tx_data <= send_flit.data;
    end
    if (depart_nxt) begin
      o_depart.tag        <= send_side.tag;
      o_depart.expired    <= vc0_drop && vc0_mbx_expired;
      o_depart.time_stamp <= i_time + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PATH CHOICE
  // The round robin runs on the registered pointer and path state only and finds the first two
  // usable paths. The avoided path of a resend comes late, through the descriptor pick of
  // kh_fmt, so it only selects between the two, and likewise between the two lowest probes.
  path_state_e                  path_state_r  [NUM_PATH];
  logic        [FAIL_CNT_W-1:0] fail_cnt_r    [NUM_PATH];
  logic        [    HOLD_W-1:0] hold_r        [NUM_PATH];
  logic        [PATH_IDX_W-1:0] pointer_r;
  logic        [  NUM_PATH-1:0] enabled;
  logic        [  NUM_PATH-1:0] failed;
  logic        [  NUM_PATH-1:0] probe;
  logic        [  NUM_PATH-1:0] usable;
  logic        [  NUM_PATH-1:0] probe_enabled;
  logic        [PATH_IDX_W-1:0] rr_first;
  logic        [PATH_IDX_W-1:0] rr_second;
  logic        [PATH_IDX_W-1:0] probe_first;
  logic        [PATH_IDX_W-1:0] probe_second;
  logic                         probe_any;
  logic                         probe_two;
  logic                         avoid_ok;
  logic                         avoid_rr;
  logic                         avoid_probe;
  logic        [PATH_IDX_W-1:0] rr_pick;
  logic        [PATH_IDX_W-1:0] probe_pick;
  logic                         take_probe;
  logic        [PATH_IDX_W-1:0] path_pick;
  logic                         rpt_ok;
  logic        [PATH_IDX_W-1:0] rpt_path;
  logic                         fail_event;
  logic        [PATH_IDX_W-1:0] fail_path;

  always_comb begin
    for (int path = 0; path < NUM_PATH; path++) begin
      enabled[path] = i_cfg.path_enable[path];
      failed[path]  = path_state_r[path] != PATH_OK;
      probe[path]   = path_state_r[path] == PATH_PROBE;
    end
  end

  // Every enabled path is used when all of them have failed
  assign usable = (enabled & ~failed) != '0 ? enabled & ~failed : enabled;
  assign probe_enabled = probe & enabled;

  // Round robin from the pointer
  always_comb begin
    logic first_found;
    logic second_found;
    first_found  = 1'b0;
    second_found = 1'b0;
    rr_first     = '0;
    rr_second    = '0;
    for (int step = 0; step < NUM_PATH; step++) begin
      int path;
      path = int'(pointer_r) + step;
      if (path >= int'(NUM_PATH)) begin
        path = path - int'(NUM_PATH);
      end
      if (usable[path]) begin
        if (!first_found) begin
          first_found = 1'b1;
          rr_first    = PATH_IDX_W'(path);
        end else if (!second_found) begin
          second_found = 1'b1;
          rr_second    = PATH_IDX_W'(path);
        end
      end
    end
    if (!second_found) begin
      rr_second = rr_first;
    end
  end

  always_comb begin
    probe_any    = 1'b0;
    probe_two    = 1'b0;
    probe_first  = '0;
    probe_second = '0;
    for (int path = 0; path < NUM_PATH; path++) begin
      if (probe_enabled[path]) begin
        if (!probe_any) begin
          probe_any   = 1'b1;
          probe_first = PATH_IDX_W'(path);
        end else if (!probe_two) begin
          probe_two    = 1'b1;
          probe_second = PATH_IDX_W'(path);
        end
      end
    end
  end

  // Late choice
  assign avoid_ok = i_path_avoid_valid && 32'(i_path_avoid) < NUM_PATH;
  assign avoid_rr = avoid_ok && PATH_IDX_W'(i_path_avoid) == rr_first;
  assign avoid_probe = avoid_ok && PATH_IDX_W'(i_path_avoid) == probe_first;
  assign rr_pick = avoid_rr ? rr_second : rr_first;
  assign probe_pick = avoid_probe ? probe_second : probe_first;
  assign take_probe = probe_any && (!avoid_probe || probe_two) && (usable & ~failed) != '0;
  assign path_pick = take_probe ? probe_pick : rr_pick;
  assign o_path_id = PATH_W'(path_pick);

  // PATH HEALTH
  assign rpt_ok = i_path_rpt_valid && 32'(i_path_rpt.path) < NUM_PATH;
  assign rpt_path = PATH_IDX_W'(i_path_rpt.path);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r  <= '0;
      fail_event <= 1'b0;
      fail_path  <= '0;
      for (int path = 0; path < NUM_PATH; path++) begin
        path_state_r[path] <= PATH_OK;
        fail_cnt_r[path]   <= '0;
        hold_r[path]       <= '0;
      end
    end else begin
      fail_event <= 1'b0;

      // Hold-down, then one probe
      for (int path = 0; path < NUM_PATH; path++) begin
        if (path_state_r[path] == PATH_FAILED) begin
          if (hold_r[path] == '0) begin
            path_state_r[path] <= PATH_PROBE;
          end else begin
            hold_r[path] <= hold_r[path] - 1'b1;
          end
        end
      end

      if (i_path_req) begin
        pointer_r <= (32'(path_pick) == NUM_PATH - 1) ? '0 : path_pick + 1'b1;
        if (take_probe) begin
          path_state_r[probe_pick] <= PATH_PROBING;
        end
      end

      // Reports
      if (rpt_ok) begin
        if (!i_path_rpt.timeout) begin
          fail_cnt_r[rpt_path] <= '0;
          if (path_state_r[rpt_path] == PATH_PROBING) begin
            path_state_r[rpt_path] <= PATH_OK;
          end
        end else begin
          case (path_state_r[rpt_path])
            PATH_OK: begin
              if (fail_cnt_r[rpt_path] + 1'b1 >= i_cfg.path_fail_cnt) begin
                path_state_r[rpt_path] <= PATH_FAILED;
                hold_r[rpt_path]       <= i_cfg.path_holddown;
                fail_cnt_r[rpt_path]   <= '0;
                fail_event             <= 1'b1;
                fail_path              <= rpt_path;
              end else begin
                fail_cnt_r[rpt_path] <= fail_cnt_r[rpt_path] + 1'b1;
              end
            end
            PATH_PROBING: begin
              path_state_r[rpt_path] <= PATH_FAILED;
              hold_r[rpt_path]       <= i_cfg.path_holddown;
              fail_event             <= 1'b1;
              fail_path              <= rpt_path;
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  assign o_path_status = 16'(failed);

  // ---------------------------------------------------------------------------
  // RX INGRESS BUFFERS
  // VC0 has one FIFO. VC1 keeps data packets and answers in two queues that share its 64 slots,
  // so an answer never waits behind a READ_RESP or READ_ERR that kh_rx cannot take yet.
  localparam int unsigned RX_DATA = 0;
  localparam int unsigned RX_ANSWER = 1;

  logic                         rx_valid_r;
  logic                         rx_vc_r;
  logic                         rx_head_r;
  logic                         rx_tail_r;
  logic        [    DATA_W-1:0] rx_data_r;
  logic        [    TIME_W-1:0] rx_time_r;
  logic        [    TIME_W-1:0] head_time_r                                     [NUM_VC];
  logic        [    TIME_W-1:0] rx_arrival                                      [NUM_VC];
  logic        [    NUM_VC-1:0] rx_push;
  logic                         vc0_push_ready;
  rx_entry_t                    vc0_entry;
  rx_entry_t                    vc0_out;
  logic                         vc0_buf_valid;
  logic        [RX_COUNT_W-1:0] rx_count                                        [NUM_VC];
  logic        [           1:0] vc1_buf_valid;  // index RX_DATA or RX_ANSWER
  logic        [           1:0] vc1_ready;
  logic        [           1:0] vc1_gate;
  logic        [           1:0] vc1_offer;
  logic        [           1:0] vc1_pop;
  logic        [           1:0] vc1_take;
  logic        [           1:0] vc1_offered_r;  // offered and not taken
  kh_rx_flit_t                  vc1_flit                                        [     2];
  logic        [    TIME_W-1:0] vc1_arrival                                     [     2];
  logic        [    NUM_VC-1:0] rx_pop_one;  // one credit due this cycle
  logic        [RX_COUNT_W-1:0] owed_r;  // VC1 credits due and not yet returned
  logic        [  RX_COUNT_W:0] owed_all;

  // The capture flop is reset by the port, not by the unit's reset copy. It leaves reset a
  // cycle before the unit, so a flit sent in the first cycle after reset is kept.
  always_ff @(posedge i_clk) begin
    if (!i_rx_rst_n) begin
      rx_valid_r <= 1'b0;
    end else begin
      rx_valid_r <= i_rx_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rx_valid) begin
      rx_vc_r   <= i_rx_vc;
      rx_head_r <= i_rx_head;
      rx_tail_r <= i_rx_tail;
      rx_data_r <= i_rx_data;
      rx_time_r <= i_time;
    end
  end

  // Every flit of a packet carries its head's arrival time
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_arrival
    assign rx_push[vc] = rx_valid_r && rx_vc_r == 1'(vc);
    assign rx_arrival[vc] = rx_head_r ? rx_time_r : head_time_r[vc];

    always_ff @(posedge i_clk) begin
      if (rx_push[vc] && rx_head_r) begin
        head_time_r[vc] <= rx_time_r;
      end
    end
  end

  // VC0
  assign vc0_entry = '{
          head: rx_head_r,
          tail: rx_tail_r,
          data: rx_data_r,
          arrival: rx_arrival[0]
      };

  kh_fifo_ram #(
      .WIDTH($bits(rx_entry_t)),
      .DEPTH(RX_DEPTH)
  ) u_ingress (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (rx_push[0]),
      .o_ready    (vc0_push_ready),
      .i_data     (vc0_entry),
      .o_valid    (vc0_buf_valid),
      .i_ready    (i_rx_ready[0]),
      .o_data     (vc0_out),
      .o_count    (rx_count[0]),
      .o_corrected(),
      .o_lost     (),
      .o_lost_addr()
  );

  assign o_rx_valid[0] = vc0_buf_valid;
  assign o_rx_flit[0] = '{head: vc0_out.head, tail: vc0_out.tail, data: vc0_out.data};
  assign o_rx_arrival[0] = vc0_out.arrival;

  // VC1
  kh_net_vc1_ingress #(
      .DEPTH(RX_DEPTH)
  ) u_vc1_ingress (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (rx_push[1]),
      .i_head   (rx_head_r),
      .i_tail   (rx_tail_r),
      .i_data   (rx_data_r),
      .i_arrival(rx_arrival[1]),
      .o_valid  (vc1_buf_valid),
      .i_ready  (vc1_take),
      .o_flit   (vc1_flit),
      .o_arrival(vc1_arrival),
      .o_count  (rx_count[1])
  );

  // VC1 HOLD
  // While kh_rel holds VC1 no new VC1 flit is offered on either queue, so no VC1 credit
  // returns. A flit already offered and not taken stays offered, because kh_fmt expects an
  // offer to be held.
  assign vc1_ready = {i_rx_answer_ready, i_rx_ready[1]};

  for (genvar queue = 0; queue < 2; queue++) begin : g_vc1_queue
    assign vc1_gate[queue]  = i_vc1_hold && !vc1_offered_r[queue];
    assign vc1_offer[queue] = vc1_buf_valid[queue] && !vc1_gate[queue];
    assign vc1_take[queue]  = vc1_ready[queue] && !vc1_gate[queue];
    assign vc1_pop[queue]   = vc1_offer[queue] && vc1_ready[queue];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        vc1_offered_r[queue] <= 1'b0;
      end else begin
        vc1_offered_r[queue] <= vc1_offer[queue] && !vc1_ready[queue];
      end
    end
  end

  assign o_rx_valid[1] = vc1_offer[RX_DATA];
  assign o_rx_flit[1] = vc1_flit[RX_DATA];
  assign o_rx_arrival[1] = vc1_arrival[RX_DATA];
  assign o_rx_answer_valid = vc1_offer[RX_ANSWER];
  assign o_rx_answer_flit = vc1_flit[RX_ANSWER];

  // CREDIT RETURN
  // Both VC1 queues can give up a flit in one cycle, and the port returns one credit per VC per
  // cycle, so the second credit is returned in a later cycle. The link brings at most one flit
  // per cycle, so the backlog stays below the 64 credits.
  assign owed_all = (RX_COUNT_W + 1)'(owed_r) + (RX_COUNT_W + 1)'(vc1_pop[RX_DATA])
      + (RX_COUNT_W + 1)'(vc1_pop[RX_ANSWER]);
  assign rx_pop_one = {owed_all != '0, o_rx_valid[0] && i_rx_ready[0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r      <= '0;
      o_rx_credit <= '0;
    end else begin
      owed_r      <= RX_COUNT_W'(owed_all - (RX_COUNT_W + 1)'(owed_all != '0));
      o_rx_credit <= rx_pop_one;
    end
  end

  // ---------------------------------------------------------------------------
  // COUNTERS AND LOG
  logic        log_ready;
  kh_log_rec_t log_rec;

  always_comb begin
    log_rec = '0;
    log_rec.kind = LOG_PATH_FAILED;
    log_rec.tag = 32'(fail_path);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctr <= '0;
    end else begin
      o_ctr                  <= '0;
      o_ctr[CTR_TX_PACKETS]  <= send && send_flit.head;
      o_ctr[CTR_TX_FLITS]    <= send;
      o_ctr[CTR_MBX_EXPIRED] <= vc0_drop && vc0_mbx_expired;
      o_ctr[CTR_PATH_FAILED] <= fail_event;
    end
  end

  kh_fifo #(
      .WIDTH($bits(kh_log_rec_t)),
      .DEPTH(2)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fail_event),
      .o_ready(log_ready),
      .i_data (log_rec),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      // verilator lint_off PINCONNECTEMPTY
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign o_log_lost = fail_event && !log_ready;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_credit_check
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credit_r[vc]) <= RX_CREDITS);
    a_reserve_covered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve[vc] <= credit_r[vc]);
  end

  a_rx_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_push[0] |-> vc0_push_ready);
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_rx_check
    a_rx_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rx_count[vc]) <= RX_DEPTH);
  end
  a_owed_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(owed_r) + 32'(rx_count[1]) <= RX_DEPTH);

  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(pick_ans) + 32'(pick_vc0) + 32'(pick_vc1) <= 1);
  a_head_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send && send_flit.head |-> send_side.nflits != '0);
  a_answer_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_ans |-> st_entry[S_ANS].flit.head && st_entry[S_ANS].flit.tail);
  a_data_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_vc1 |-> st_entry[S_VC1].flit.head == !busy_r[1]);
  a_one_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(vc0_drop && vc1_drop));
  a_aged_not_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send && send_flit.head && !pick_ans |-> !aged[pick_vc0 ? S_VC0 : S_VC1]);
  a_quiet_no_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet_r && send && send_flit.head && !pick_ans |-> !send_side.tracked);
  for (genvar queue = 0; queue < 2; queue++) begin : g_hold_check
    a_vc1_hold_stops_flits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_vc1_hold && !vc1_offered_r[queue] |-> !vc1_pop[queue]);
    a_rx_offer_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        vc1_offer[queue] && !vc1_ready[queue] |=> vc1_offer[queue]);
  end
  a_path_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_path_req && enabled != '0 |-> enabled[path_pick]);
  a_path_avoided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_path_req && avoid_ok && (usable & ~(NUM_PATH'(1) << i_path_avoid)) != '0 |->
      PATH_W'(path_pick) != i_path_avoid);

endmodule
