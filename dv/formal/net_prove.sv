// Proof harness for kh_net: TX credits, dropped copies, RX credit return and VC1 independence.
module net_prove
  import kh_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_rx_rst_n,
    input kh_cfg_t                   i_cfg,
    input logic         [TIME_W-1:0] i_time,
    input logic                      i_log_ready,
    input logic         [NUM_VC-1:0] i_tx_credit,
    input logic                      i_rx_valid,
    input logic                      i_rx_vc,
    input logic                      i_rx_head,
    input logic                      i_rx_tail,
    input logic         [DATA_W-1:0] i_rx_data,
    input logic                      i_ans_valid,
    input kh_flit_t                  i_ans_flit,
    input kh_tx_side_t               i_ans_side,
    input logic                      i_vc0_valid,
    input kh_flit_t                  i_vc0_flit,
    input kh_tx_side_t               i_vc0_side,
    input logic                      i_vc1_valid,
    input kh_flit_t                  i_vc1_flit,
    input kh_tx_side_t               i_vc1_side,
    input logic                      i_path_req,
    input logic                      i_path_avoid_valid,
    input logic         [PATH_W-1:0] i_path_avoid,
    input logic                      i_path_rpt_valid,
    input kh_path_rpt_t              i_path_rpt,
    input logic         [NUM_VC-1:0] i_rx_ready,
    input logic                      i_rx_answer_ready,
    input logic                      i_vc1_hold
);

  localparam int unsigned NUM_PATH = 4;
  localparam int unsigned MAX_FLITS = 17;  // head and 16 payload flits

  // DUT
  kh_ctr_vec_t                     o_ctr;
  logic                            o_log_valid;
  kh_log_rec_t                     o_log;
  logic                            o_log_lost;
  logic                            o_tx_valid;
  logic                            o_tx_vc;
  logic                            o_tx_head;
  logic                            o_tx_tail;
  logic        [       DATA_W-1:0] o_tx_data;
  logic        [       NUM_VC-1:0] o_rx_credit;
  logic                            o_ans_ready;
  logic                            o_vc0_ready;
  logic                            o_vc1_ready;
  logic                            o_depart_valid;
  kh_depart_t                      o_depart;
  logic        [       PATH_W-1:0] o_path_id;
  logic        [             15:0] o_path_status;
  logic        [       NUM_VC-1:0] o_rx_valid;
  kh_rx_flit_t [       NUM_VC-1:0] o_rx_flit;
  logic        [NUM_VC*TIME_W-1:0] o_rx_arrival;
  logic                            o_rx_answer_valid;
  kh_rx_flit_t                     o_rx_answer_flit;

  kh_net u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rx_rst_n        (i_rx_rst_n),
      .i_cfg             (i_cfg),
      .i_time            (i_time),
      .o_ctr             (o_ctr),
      .o_log_valid       (o_log_valid),
      .i_log_ready       (i_log_ready),
      .o_log             (o_log),
      .o_log_lost        (o_log_lost),
      .o_tx_valid        (o_tx_valid),
      .o_tx_vc           (o_tx_vc),
      .o_tx_head         (o_tx_head),
      .o_tx_tail         (o_tx_tail),
      .o_tx_data         (o_tx_data),
      .i_tx_credit       (i_tx_credit),
      .i_rx_valid        (i_rx_valid),
      .i_rx_vc           (i_rx_vc),
      .i_rx_head         (i_rx_head),
      .i_rx_tail         (i_rx_tail),
      .i_rx_data         (i_rx_data),
      .o_rx_credit       (o_rx_credit),
      .i_ans_valid       (i_ans_valid),
      .o_ans_ready       (o_ans_ready),
      .i_ans_flit        (i_ans_flit),
      .i_ans_side        (i_ans_side),
      .i_vc0_valid       (i_vc0_valid),
      .o_vc0_ready       (o_vc0_ready),
      .i_vc0_flit        (i_vc0_flit),
      .i_vc0_side        (i_vc0_side),
      .i_vc1_valid       (i_vc1_valid),
      .o_vc1_ready       (o_vc1_ready),
      .i_vc1_flit        (i_vc1_flit),
      .i_vc1_side        (i_vc1_side),
      .o_depart_valid    (o_depart_valid),
      .o_depart          (o_depart),
      .i_path_req        (i_path_req),
      .i_path_avoid_valid(i_path_avoid_valid),
      .i_path_avoid      (i_path_avoid),
      .o_path_id         (o_path_id),
      .i_path_rpt_valid  (i_path_rpt_valid),
      .i_path_rpt        (i_path_rpt),
      .o_path_status     (o_path_status),
      .o_rx_valid        (o_rx_valid),
      .i_rx_ready        (i_rx_ready),
      .o_rx_flit         (o_rx_flit),
      .o_rx_arrival      (o_rx_arrival),
      .o_rx_answer_valid (o_rx_answer_valid),
      .i_rx_answer_ready (i_rx_answer_ready),
      .o_rx_answer_flit  (o_rx_answer_flit),
      .i_vc1_hold        (i_vc1_hold)
  );

  // RESET
  // The unit reset is the port reset registered, so the unit leaves reset one cycle after the
  // port and enters it with the port.
  logic started_r = 1'b0;
  logic rx_rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    rx_rst_n_r <= i_rx_rst_n;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rx_rst_n);
    end
    assume (i_rst_n == (i_rx_rst_n && rx_rst_n_r));
  end

`ifdef STREAM_RULES
  // STREAM RULES AT THE INPUT PORTS
  // A flit that follows a packet with left flits still owed is well formed. An answer is one
  // flit, and a head names the packet's flit count, from 1 to 17.
  localparam int unsigned STREAMS = 3;

  typedef struct packed {
    kh_flit_t          flit;
    kh_tx_side_t       side;
    logic [TIME_W-1:0] deadline;
  } stream_entry_t;

  function automatic logic fits(input logic [FLIT_CNT_W-1:0] left, input stream_entry_t entry,
                                input logic answer);
    if (left == '0) begin
      return entry.flit.head && entry.side.nflits != '0 &&
          32'(entry.side.nflits) <= MAX_FLITS && (!answer || entry.side.nflits == 1) &&
          entry.flit.tail == (entry.side.nflits == FLIT_CNT_W'(1));
    end
    return !entry.flit.head && entry.flit.tail == (left == FLIT_CNT_W'(1));
  endfunction

  function automatic logic [FLIT_CNT_W-1:0] after(input logic [FLIT_CNT_W-1:0] left,
                                                  input stream_entry_t entry);
    return entry.flit.head ? entry.side.nflits - 1'b1 : left - 1'b1;
  endfunction

  logic [FLIT_CNT_W-1:0] in_left_r[STREAMS];  // flits owed by the packet being pushed
  logic [STREAMS-1:0] in_valid;
  logic [STREAMS-1:0] in_ready;
  stream_entry_t in_entry[STREAMS];

  assign in_valid = {i_vc1_valid, i_vc0_valid, i_ans_valid};
  assign in_ready = {o_vc1_ready, o_vc0_ready, o_ans_ready};

  // Only the fields that the arbiter reads; the unit sets an answer's count to one
  always_comb begin
    in_entry[0] = '0;
    in_entry[0].flit = i_ans_flit;
    in_entry[0].side.nflits = FLIT_CNT_W'(1);
    in_entry[1] = '0;
    in_entry[1].flit = i_vc0_flit;
    in_entry[1].side = i_vc0_side;
    in_entry[2] = '0;
    in_entry[2].flit = i_vc1_flit;
    in_entry[2].side = i_vc1_side;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        in_left_r[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (in_valid[stream] && in_ready[stream]) begin
          in_left_r[stream] <= after(in_left_r[stream], in_entry[stream]);
        end
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (in_valid[stream]) begin
          assume (fits(in_left_r[stream], in_entry[stream], stream == 0));
        end
      end
      if (i_ans_valid) begin
        assume (i_ans_flit.head && i_ans_flit.tail);
      end
    end
  end
`endif

`ifdef CHECK_TX_CREDIT
  // NO FLIT LEAVES WITHOUT A CREDIT OF ITS VC
  // The link partner's view: credits start at 64 per VC, a flit takes one and a returned
  // credit gives one back. The partner returns only credits of flits it holds.
  wire [2:0] probe_st_valid;
  wire [2:0] probe_st_pop;
  wire stream_entry_t [0:2] probe_st_entry;  // entry 0 in the top bits
  wire [CREDIT_W-1:0] probe_credit_0;
  wire [CREDIT_W-1:0] probe_credit_1;
  wire probe_busy_0;
  wire probe_busy_1;
  wire probe_drop_0;
  wire probe_drop_1;
  wire probe_vc0_drop;
  wire probe_vc1_drop;

  // Input FIFO state of each stream, for the lemmas
  wire stream_entry_t probe_ans_mem_0;
  wire stream_entry_t probe_ans_mem_1;
  wire stream_entry_t probe_vc0_mem_0;
  wire stream_entry_t probe_vc0_mem_1;
  wire stream_entry_t probe_vc1_mem_0;
  wire stream_entry_t probe_vc1_mem_1;
  wire probe_ans_rd_ptr;
  wire probe_vc0_rd_ptr;
  wire probe_vc1_rd_ptr;
  wire [1:0] probe_ans_count;
  wire [1:0] probe_vc0_count;
  wire [1:0] probe_vc1_count;
  wire probe_ans_wr_ptr;
  wire probe_vc0_wr_ptr;
  wire probe_vc1_wr_ptr;
  wire probe_ans_full;
  wire probe_vc0_full;
  wire probe_vc1_full;
  logic [2:0] probe_rd_ptr;
  logic [2:0] probe_wr_ptr;
  logic [2:0] probe_full;

  logic [CREDIT_W-1:0] partner_r[NUM_VC];
  logic [FLIT_CNT_W-1:0] left_r[STREAMS];  // flits owed by the packet being popped
  stream_entry_t mem[STREAMS][2];
  logic [1:0] count[STREAMS];
  logic [CREDIT_W-1:0] credit[NUM_VC];
  logic [NUM_VC-1:0] busy;
  logic [NUM_VC-1:0] drop;
  logic [FLIT_CNT_W-1:0] reserved[NUM_VC];  // reserved by the packet on its way out

  assign credit = '{probe_credit_0, probe_credit_1};
  assign busy = {probe_busy_1, probe_busy_0};
  assign drop = {probe_drop_1, probe_drop_0};
  assign mem = '{
          '{probe_ans_mem_0, probe_ans_mem_1},
          '{probe_vc0_mem_0, probe_vc0_mem_1},
          '{probe_vc1_mem_0, probe_vc1_mem_1}
      };
  assign count = '{probe_ans_count, probe_vc0_count, probe_vc1_count};
  assign probe_rd_ptr = {probe_vc1_rd_ptr, probe_vc0_rd_ptr, probe_ans_rd_ptr};
  assign probe_wr_ptr = {probe_vc1_wr_ptr, probe_vc0_wr_ptr, probe_ans_wr_ptr};
  assign probe_full = {probe_vc1_full, probe_vc0_full, probe_ans_full};
  assign reserved[0] = probe_busy_0 ? left_r[1] : '0;
  assign reserved[1] = probe_busy_1 ? left_r[2] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        partner_r[vc] <= CREDIT_W'(RX_CREDITS);
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        left_r[stream] <= '0;
      end
    end else begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        partner_r[vc] <= partner_r[vc] + CREDIT_W'(i_tx_credit[vc])
            - CREDIT_W'(o_tx_valid && o_tx_vc == 1'(vc));
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (probe_st_pop[stream]) begin
          left_r[stream] <= after(left_r[stream], probe_st_entry[stream]);
        end
      end
    end
  end

  // The partner returns only credits of flits it holds
  always_comb begin
    if (started_r && i_rst_n) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (i_tx_credit[vc]) begin
          assume (32'(partner_r[vc]) < RX_CREDITS);
        end
      end
    end
  end

  // DROPPED COPIES
  // A flit of a data stream is discarded when its copy is dropped at the head or while the rest
  // of a dropped copy is consumed. The port flit of the next cycle then belongs to another
  // stream, and the credits of the discarding VC move only by the credits returned and by an
  // answer that leaves on VC1 in the same cycle.
  logic [NUM_VC-1:0] discard;
  logic [NUM_VC-1:0] discard_r;
  logic [NUM_VC-1:0] credit_in_r;
  logic ans_pop_r;
  logic [CREDIT_W-1:0] credit_was_r[NUM_VC];

  assign discard[0] = probe_vc0_drop || (probe_drop_0 && probe_st_pop[1]);
  assign discard[1] = probe_vc1_drop || (probe_drop_1 && probe_st_pop[2]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
    end else begin
      discard_r <= discard;
    end
    credit_in_r <= i_tx_credit;
    ans_pop_r   <= probe_st_pop[0];
    for (int vc = 0; vc < NUM_VC; vc++) begin
      credit_was_r[vc] <= credit[vc];
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (o_tx_valid && o_tx_vc == 1'(vc)) begin
          assert (partner_r[vc] != '0);
        end

        // Lemma: the partner's credits are the unreserved ones, those reserved by the packet on
        // its way out and the flit in the output register
        assert (32'(partner_r[vc]) == 32'(credit[vc]) + 32'(reserved[vc])
            + 32'(o_tx_valid && o_tx_vc == 1'(vc)));
        assert (32'(partner_r[vc]) <= RX_CREDITS);

        // Dropped copies send nothing and take or give back no credit
        if (discard_r[vc]) begin
          assert (!(o_tx_valid && o_tx_vc == 1'(vc)) || (vc == 1 && ans_pop_r));
          assert (credit[vc] == credit_was_r[vc] + CREDIT_W'(credit_in_r[vc])
              - CREDIT_W'(vc == 1 && ans_pop_r));
        end
      end

      // Lemmas: a VC is inside a packet exactly while its stream owes flits, sent or dropped
      assert (left_r[0] == '0);
      assert (32'(left_r[1]) < MAX_FLITS && 32'(left_r[2]) < MAX_FLITS);
      for (int vc = 0; vc < NUM_VC; vc++) begin
        assert ((busy[vc] || drop[vc]) == (left_r[vc+1] != '0));
        assert (!(busy[vc] && drop[vc]));
      end

      // Lemmas: the flits held in each input FIFO continue the popped packet well formed and
      // end where the pushed one stands
      for (int stream = 0; stream < STREAMS; stream++) begin
        assert (count[stream] <= 2'd2);
        assert (probe_full[stream] == (count[stream] == 2'd2));
        assert (probe_wr_ptr[stream] == (probe_rd_ptr[stream] ^ count[stream][0]));
        assert (probe_st_valid[stream] == (count[stream] != 2'd0));
        case (count[stream])
          2'd0: assert (in_left_r[stream] == left_r[stream]);
          2'd1: begin
            assert (fits(left_r[stream], mem[stream][probe_rd_ptr[stream]], stream == 0));
            assert (in_left_r[stream] == after(left_r[stream], mem[stream][probe_rd_ptr[stream]]));
          end
          default: begin
            assert (fits(left_r[stream], mem[stream][probe_rd_ptr[stream]], stream == 0));
            assert (fits(
                after(
                    left_r[stream], mem[stream][probe_rd_ptr[stream]]
                ),
                mem[stream][!probe_rd_ptr[stream]],
                stream == 0
            ));
            assert (in_left_r[stream] == after(
                after(
                    left_r[stream], mem[stream][probe_rd_ptr[stream]]
                ),
                mem[stream][!probe_rd_ptr[stream]]
            ));
          end
        endcase
      end
    end
  end
`endif

`ifdef CHECK_RX_CREDIT
  // CREDITS RETURNED NEVER EXCEED FLITS TAKEN
  // Owed counts flits taken from an ingress queue less credits returned. A credit is returned in
  // every cycle in which one is owed, and a partner that sends only on a credit never finds VC0
  // full or VC1 without room. The partner is reset by the port reset, as the capture flop is.
  logic [CREDIT_W:0] owed_r[NUM_VC];
  logic [CREDIT_W-1:0] sender_r[NUM_VC];
  logic [1:0] taken[NUM_VC];

  assign taken[0] = 2'(o_rx_valid[0] && i_rx_ready[0]);
  assign taken[1] = 2'(o_rx_valid[1] && i_rx_ready[1]) + 2'(o_rx_answer_valid && i_rx_answer_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        owed_r[vc] <= '0;
      end
    end else begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        owed_r[vc] <= owed_r[vc] + (CREDIT_W + 1)'(taken[vc]) - (CREDIT_W + 1)'(o_rx_credit[vc]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (!i_rx_rst_n) begin
        sender_r[vc] <= CREDIT_W'(RX_CREDITS);
      end else begin
        sender_r[vc] <= sender_r[vc] - CREDIT_W'(i_rx_valid && i_rx_vc == 1'(vc))
            + CREDIT_W'(o_rx_credit[vc] && i_rst_n);
      end
    end
  end

  always_comb begin
    if (started_r && i_rx_rst_n) begin
      if (i_rx_valid) begin
        assume (sender_r[i_rx_vc] != '0);
      end
    end
  end

  // Ingress state of each VC, for the lemmas
  localparam int unsigned COUNT_W = $clog2(RX_CREDITS + 1);

  wire                probe_vc0_push_ready;
  wire                probe_rx_valid_r;
  wire                probe_rx_vc_r;
  wire  [COUNT_W-1:0] probe_vc0_count;
  wire  [COUNT_W-1:0] probe_vc0_ram_count;
  wire  [        1:0] probe_vc0_buf_count;
  wire                probe_vc0_inflight;
  wire                probe_vc0_full;
  wire  [COUNT_W-1:0] probe_vc1_count;
  wire  [COUNT_W-1:0] probe_data_queue_count;
  wire  [COUNT_W-1:0] probe_answer_queue_count;
  wire                probe_data_queue_valid;
  wire                probe_answer_queue_valid;
  wire                probe_data_queue_full;
  wire                probe_answer_queue_full;
  wire  [        1:0] probe_data_buf_count;
  wire  [        1:0] probe_answer_buf_count;
  wire  [        1:0] probe_vc1_inflight;  // answer class in bit 1
  wire  [COUNT_W-1:0] probe_vc1_owed;
  logic [COUNT_W-1:0] count                                        [NUM_VC];
  logic               capture                                      [NUM_VC];

  assign count = '{probe_vc0_count, probe_vc1_count};
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_capture
    assign capture[vc] = probe_rx_valid_r && probe_rx_vc_r == 1'(vc);
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        assert (o_rx_credit[vc] == (owed_r[vc] != '0));
        assert (32'(count[vc]) <= RX_CREDITS);
      end
      if (capture[0]) begin
        assert (probe_vc0_push_ready);
      end
      if (capture[1]) begin
        assert (32'(probe_vc1_count) < RX_CREDITS);
      end

      // Lemmas: every credit is with the sender, in the capture flop, in the buffer or owed back
      for (int vc = 0; vc < NUM_VC; vc++) begin
        assert (32'(sender_r[vc]) + 32'(count[vc]) + 32'(capture[vc]) + 32'(owed_r[vc])
            == RX_CREDITS);
      end
      assert (owed_r[0] == (CREDIT_W + 1)'(o_rx_credit[0]));
      assert (32'(owed_r[1]) == 32'(probe_vc1_owed) + 32'(o_rx_credit[1]));

      // Lemmas: the VC0 buffer counts agree
      assert (32'(probe_vc0_count) == 32'(probe_vc0_ram_count) + 32'(probe_vc0_inflight)
          + 32'(probe_vc0_buf_count));
      assert (32'(probe_vc0_buf_count) + 32'(probe_vc0_inflight) <= 2);
      assert (probe_vc0_full == (32'(probe_vc0_count) == RX_CREDITS));
      if (o_rx_valid[0]) begin
        assert (probe_vc0_buf_count != '0);
      end

      // Lemmas: the VC1 flits are in the slot queues, on their way from the RAM or in an output
      // buffer
      assert (32'(probe_vc1_count) == 32'(probe_data_queue_count)
          + 32'(probe_answer_queue_count) + 32'(probe_vc1_inflight[0])
          + 32'(probe_vc1_inflight[1]) + 32'(probe_data_buf_count)
          + 32'(probe_answer_buf_count));
      assert (32'(probe_data_buf_count) + 32'(probe_vc1_inflight[0]) <= 2);
      assert (32'(probe_answer_buf_count) + 32'(probe_vc1_inflight[1]) <= 2);
      assert (probe_data_queue_valid == (probe_data_queue_count != '0));
      assert (probe_answer_queue_valid == (probe_answer_queue_count != '0));
      assert (probe_data_queue_full == (32'(probe_data_queue_count) == RX_CREDITS));
      assert (probe_answer_queue_full == (32'(probe_answer_queue_count) == RX_CREDITS));
      if (o_rx_valid[1]) begin
        assert (probe_data_buf_count != '0);
      end
      if (o_rx_answer_valid) begin
        assert (probe_answer_buf_count != '0);
      end
    end
  end
`endif

`ifdef CHECK_VC1_FREE
  // A VC1 FLIT WITH A CREDIT IS NOT HELD BACK BY VC0
  // VC1 may send when its stream has a flit and either a packet is part way out, or the flit is
  // a head with credits for the whole packet, no answer may go first and no quiet time holds it.
  // Such a flit loses at most one cycle, to a VC0 flit taking its turn. A dropped VC0 copy
  // also takes a turn, without a flit.
  wire [2:0] probe_st_valid;
  wire stream_entry_t [0:2] probe_st_entry;  // entry 0 in the top bits, as the unit holds it
  wire [CREDIT_W-1:0] probe_credit_vc1;
  wire probe_busy_vc1;
  wire probe_quiet;
  wire probe_pick_vc1;
  wire probe_st_vc1_valid;
  wire probe_st_vc1_head;
  wire [FLIT_CNT_W-1:0] probe_st_vc1_nflits;
  wire probe_st_vc1_tracked;
  wire probe_st_ans_valid;
  logic vc1_may_send;
  logic ans_first;
  logic [1:0] lost_r;

  assign probe_st_ans_valid = probe_st_valid[0];
  assign probe_st_vc1_valid = probe_st_valid[2];
  assign probe_st_vc1_head = probe_st_entry[2].flit.head;
  assign probe_st_vc1_nflits = probe_st_entry[2].side.nflits;
  assign probe_st_vc1_tracked = probe_st_entry[2].side.tracked;

  assign ans_first = probe_st_ans_valid && !probe_busy_vc1 && probe_credit_vc1 != '0;
  assign vc1_may_send = probe_st_vc1_valid && (probe_busy_vc1 || (probe_st_vc1_head &&
      !ans_first && !(probe_quiet && probe_st_vc1_tracked) &&
      probe_credit_vc1 >= CREDIT_W'(probe_st_vc1_nflits)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= '0;
    end else if (!vc1_may_send || probe_pick_vc1) begin
      lost_r <= '0;
    end else if (lost_r != 2'd3) begin
      lost_r <= lost_r + 1'b1;
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (lost_r <= 2'd1);
    end
  end
`endif

endmodule

// VC1 ingress slots, proved on kh_net_vc1_ingress at a small depth.
module net_vc1_prove
  import kh_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_valid,
    input logic              i_head,
    input logic              i_tail,
    input logic [DATA_W-1:0] i_data,
    input logic [TIME_W-1:0] i_arrival,
    input logic [       1:0] i_ready
);

  localparam int unsigned DEPTH = 4;  // the probes below name four entries per queue
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // DUT
  logic [                      1:0] o_valid;
  logic [2*$bits(kh_rx_flit_t)-1:0] o_flit;
  logic [             2*TIME_W-1:0] o_arrival;
  logic [              COUNT_W-1:0] o_count;

  kh_net_vc1_ingress u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_head   (i_head),
      .i_tail   (i_tail),
      .i_data   (i_data),
      .i_arrival(i_arrival),
      .o_valid  (o_valid),
      .i_ready  (i_ready),
      .o_flit   (o_flit),
      .o_arrival(o_arrival),
      .o_count  (o_count)
  );

  // RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // A flit arrives only while the buffer holds fewer than DEPTH flits, as the rx_credit task
  // proves for kh_net at 64
  always_comb begin
    if (started_r && i_rst_n && i_valid) begin
      assume (32'(o_count) < DEPTH);
    end
  end

  // NO SLOT IS LOST OR USED TWICE
  // Every slot is either free or named by exactly one entry of the two slot queues, a write
  // takes a free slot and a read names a held one. The held slots and the flits on their way
  // from the RAM or in the output buffers make up the flit count.
  wire  [  DEPTH-1:0] probe_free;
  wire                probe_free_any;
  wire  [ SLOT_W-1:0] probe_free_slot;
  wire                probe_ram_push;
  wire                probe_ram_read;
  wire  [ SLOT_W-1:0] probe_read_slot;
  wire  [COUNT_W-1:0] probe_count;
  wire  [        1:0] probe_inflight;
  wire  [        1:0] probe_buf_count_0;
  wire  [        1:0] probe_buf_count_1;
  wire  [COUNT_W-1:0] probe_queue_count_0;
  wire  [COUNT_W-1:0] probe_queue_count_1;
  wire  [ SLOT_W-1:0] probe_queue_rd_ptr_0;
  wire  [ SLOT_W-1:0] probe_queue_rd_ptr_1;
  wire  [ SLOT_W-1:0] probe_queue_wr_ptr_0;
  wire  [ SLOT_W-1:0] probe_queue_wr_ptr_1;
  wire                probe_queue_valid_0;
  wire                probe_queue_valid_1;
  wire                probe_queue_full_0;
  wire                probe_queue_full_1;
  wire  [ SLOT_W-1:0] probe_data_slot_0;
  wire  [ SLOT_W-1:0] probe_data_slot_1;
  wire  [ SLOT_W-1:0] probe_data_slot_2;
  wire  [ SLOT_W-1:0] probe_data_slot_3;
  wire  [ SLOT_W-1:0] probe_answer_slot_0;
  wire  [ SLOT_W-1:0] probe_answer_slot_1;
  wire  [ SLOT_W-1:0] probe_answer_slot_2;
  wire  [ SLOT_W-1:0] probe_answer_slot_3;
  logic [ SLOT_W-1:0] probe_queue_0        [DEPTH];
  logic [ SLOT_W-1:0] probe_queue_1        [DEPTH];
  logic [COUNT_W-1:0] holders              [DEPTH];
  logic [COUNT_W-1:0] held;

  assign probe_queue_0 = '{
          probe_data_slot_0,
          probe_data_slot_1,
          probe_data_slot_2,
          probe_data_slot_3
      };
  assign probe_queue_1 = '{
          probe_answer_slot_0,
          probe_answer_slot_1,
          probe_answer_slot_2,
          probe_answer_slot_3
      };

  function automatic logic queued(input logic [SLOT_W-1:0] position,
                                  input logic [SLOT_W-1:0] rd_ptr, input logic [COUNT_W-1:0] count);
    return COUNT_W'(SLOT_W'(position - rd_ptr)) < count;
  endfunction

  always_comb begin
    held = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      holders[slot] = '0;
      for (int position = 0; position < DEPTH; position++) begin
        holders[slot] += COUNT_W'(queued(
            SLOT_W'(position), probe_queue_rd_ptr_0, probe_queue_count_0
        ) && probe_queue_0[position] == SLOT_W'(slot));
        holders[slot] += COUNT_W'(queued(
            SLOT_W'(position), probe_queue_rd_ptr_1, probe_queue_count_1
        ) && probe_queue_1[position] == SLOT_W'(slot));
      end
      held += COUNT_W'(!probe_free[slot]);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      if (probe_ram_push) begin
        assert (probe_free_any && probe_free[probe_free_slot]);
      end
      if (probe_ram_read) begin
        assert (!probe_free[probe_read_slot]);
      end
      for (int slot = 0; slot < DEPTH; slot++) begin
        assert (holders[slot] == COUNT_W'(!probe_free[slot]));
      end
      assert (32'(held) == 32'(probe_queue_count_0) + 32'(probe_queue_count_1));
      assert (32'(probe_count) == 32'(held) + 32'(probe_inflight[0]) + 32'(probe_inflight[1])
          + 32'(probe_buf_count_0) + 32'(probe_buf_count_1));

      // Lemmas: queue pointers and flags, output buffer room
      assert (32'(probe_count) <= DEPTH);
      assert (probe_queue_wr_ptr_0 == probe_queue_rd_ptr_0 + SLOT_W'(probe_queue_count_0));
      assert (probe_queue_wr_ptr_1 == probe_queue_rd_ptr_1 + SLOT_W'(probe_queue_count_1));
      assert (probe_queue_valid_0 == (probe_queue_count_0 != '0));
      assert (probe_queue_valid_1 == (probe_queue_count_1 != '0));
      assert (probe_queue_full_0 == (32'(probe_queue_count_0) == DEPTH));
      assert (probe_queue_full_1 == (32'(probe_queue_count_1) == DEPTH));
      assert (32'(probe_buf_count_0) + 32'(probe_inflight[0]) <= 2);
      assert (32'(probe_buf_count_1) + 32'(probe_inflight[1]) <= 2);
    end
  end

endmodule
