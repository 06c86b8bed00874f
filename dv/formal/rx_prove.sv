// Proof harness for kh_rx_wr: an answer leaves only after every write response of its packet.
module rx_prove
  import kh_pkg::*;
  import kh_rx_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_buf_wr,
    input logic          [RX_BUF_ADDR_W-1:0] i_buf_addr,
    input logic          [       DATA_W-1:0] i_buf_data,
    input logic                              i_buf1_wr,
    input logic          [RX_BUF_ADDR_W-1:0] i_buf1_addr,
    input logic          [       DATA_W-1:0] i_buf1_data,
    input logic                              i_job_valid,
    input kh_rx_job_t                        i_job,
    input kh_answer_t                        i_job_ans,
    input kh_rx_cover_t                      i_job_cover,
    input logic                              i_done_ready,
    input logic                              i_done1_ready,
    input kh_teardown_t                      i_teardown,
    input logic                              i_aw_ready,
    input logic                              i_w_ready,
    input logic                              i_b_valid,
    input kh_mem_bresp_t                     i_b
);

  localparam int unsigned PAGE_BEATS = 64;

  // DUT
  logic                          o_job_ready;
  logic                          o_job1_ready;
  logic                          o_slot_done;
  logic                          o_slot_done_vc1;
  logic          [RX_SLOT_W-1:0] o_slot_done_index;
  logic                          o_done_valid;
  kh_answer_t                    o_done;
  logic                          o_done_vc1;
  kh_rx_cover_t                  o_done_cover;
  logic                          o_td_busy;
  logic                          o_aw_valid;
  kh_mem_req_t                   o_aw;
  logic                          o_aw_full;
  logic                          o_w_valid;
  kh_mem_wbeat_t                 o_w;

  kh_rx_wr u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_buf_wr         (i_buf_wr),
      .i_buf_addr       (i_buf_addr),
      .i_buf_data       (i_buf_data),
      .i_buf1_wr        (i_buf1_wr),
      .i_buf1_addr      (i_buf1_addr),
      .i_buf1_data      (i_buf1_data),
      .i_job_valid      (i_job_valid),
      .o_job_ready      (o_job_ready),
      .o_job1_ready     (o_job1_ready),
      .i_job            (i_job),
      .i_job_ans        (i_job_ans),
      .i_job_cover      (i_job_cover),
      .o_slot_done      (o_slot_done),
      .o_slot_done_vc1  (o_slot_done_vc1),
      .o_slot_done_index(o_slot_done_index),
      .i_done_ready     (i_done_ready),
      .i_done1_ready    (i_done1_ready),
      .o_done_valid     (o_done_valid),
      .o_done           (o_done),
      .o_done_vc1       (o_done_vc1),
      .o_done_cover     (o_done_cover),
      .i_teardown       (i_teardown),
      .o_td_busy        (o_td_busy),
      .o_aw_valid       (o_aw_valid),
      .i_aw_ready       (i_aw_ready),
      .o_aw             (o_aw),
      .o_aw_full        (o_aw_full),
      .o_w_valid        (o_w_valid),
      .i_w_ready        (i_w_ready),
      .o_w              (o_w),
      .i_b_valid        (i_b_valid),
      .i_b              (i_b)
  );

  // The entry a job takes and the entry answered, which is also the memory tag
  wire [RX_ENTRY_W-1:0] probe_alloc_entry;
  wire [RX_ENTRY_W-1:0] probe_done_entry;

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

  // PACKETS IN FLIGHT
  // Bursts a packet needs, from its VA and beat count: two when it crosses a 4 KiB boundary
  logic [RX_NUM_ENTRY-1:0] live_r;
  logic [RX_NUM_ENTRY-1:0] bad_r;  // a write response with a fault
  logic [1:0] need_r[RX_NUM_ENTRY];
  logic [1:0] got_r[RX_NUM_ENTRY];
  logic job_take;
  logic [1:0] job_bursts;
  logic [RX_ENTRY_W-1:0] b_entry;

  assign job_take = i_job_valid && (i_job.vc1 ? o_job1_ready : o_job_ready);
  assign job_bursts = 32'(i_job.va[11:6]) + 32'(i_job.beats) > PAGE_BEATS ? 2'd2 : 2'd1;
  assign b_entry = i_b.tag[RX_ENTRY_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      bad_r  <= '0;
      for (int entry = 0; entry < RX_NUM_ENTRY; entry++) begin
        need_r[entry] <= '0;
        got_r[entry]  <= '0;
      end
    end else begin
      if (o_done_valid) begin
        live_r[probe_done_entry] <= 1'b0;
      end
      if (i_b_valid) begin
        got_r[b_entry] <= got_r[b_entry] + 1'b1;
        if (i_b.fault != MFLT_NONE) begin
          bad_r[b_entry] <= 1'b1;
        end
      end
      if (job_take) begin
        live_r[probe_alloc_entry] <= 1'b1;
        bad_r[probe_alloc_entry]  <= 1'b0;
        need_r[probe_alloc_entry] <= job_bursts;
        got_r[probe_alloc_entry]  <= '0;
      end
    end
  end

  // Memory and decision rules: a job holds 1 to 16 beats, and a write response comes only for a
  // packet in flight that still waits for one
  always_comb begin
    if (started_r && i_rst_n) begin
      if (i_job_valid) begin
        assume (i_job.beats != '0 && 32'(i_job.beats) <= MAX_PAYLOAD_FLITS);
      end
      if (i_b_valid) begin
        assume (32'(i_b.tag) < RX_NUM_ENTRY);
        assume (live_r[b_entry] && got_r[b_entry] < need_r[b_entry]);
      end
    end
  end

  // Every answer, ACK or NACK, waits for the B responses of all bursts of its packet, and an ACK
  // also needs every one of them without a fault
  always_comb begin
    if (started_r && i_rst_n) begin
      if (o_done_valid) begin
        assert (live_r[probe_done_entry]);
        assert (got_r[probe_done_entry] == need_r[probe_done_entry]);
        if (!o_done.nack) begin
          assert (!bad_r[probe_done_entry]);
        end
      end
    end
  end

endmodule
