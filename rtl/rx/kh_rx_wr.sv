// Receive write engine: packet buffer, burst split, AW and W streams, B tracking.
module kh_rx_wr
  import kh_pkg::*;
  import kh_rx_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Payload flits into the packet buffers of VC0 and VC1
    input  logic                              i_buf_wr,
    input  logic          [RX_BUF_ADDR_W-1:0] i_buf_addr,
    input  logic          [       DATA_W-1:0] i_buf_data,
    input  logic                              i_buf1_wr,
    input  logic          [RX_BUF_ADDR_W-1:0] i_buf1_addr,
    input  logic          [       DATA_W-1:0] i_buf1_data,
    // Accepted packets
    input  logic                              i_job_valid,
    output logic                              o_job_ready,        // for a VC0 job
    output logic                              o_job1_ready,       // for a VC1 job
    input  kh_rx_job_t                        i_job,
    input  kh_answer_t                        i_job_ans,          // answer with nack and code clear
    input  kh_rx_cover_t                      i_job_cover,
    output logic                              o_slot_done,        // last beat read from the slot
    output logic                              o_slot_done_vc1,
    output logic          [    RX_SLOT_W-1:0] o_slot_done_index,
    // Packets with every B response in, taken whenever valid
    input  logic                              i_done_ready,       // room for a VC0 answer
    input  logic                              i_done1_ready,      // room for a VC1 answer
    output logic                              o_done_valid,
    output kh_answer_t                        o_done,
    output logic                              o_done_vc1,
    output kh_rx_cover_t                      o_done_cover,
    // Teardown fence, which answers PROT whatever started it
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_teardown_t                      i_teardown,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              o_td_busy,
    // Memory write client
    output logic                              o_aw_valid,
    input  logic                              i_aw_ready,
    output kh_mem_req_t                       o_aw,
    output logic                              o_aw_full,
    output logic                              o_w_valid,
    input  logic                              i_w_ready,
    output kh_mem_wbeat_t                     o_w,
    input  logic                              i_b_valid,
    input  kh_mem_bresp_t                     i_b
);

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned PAGE_BEATS = 64;  // 4 KiB of 64-byte beats
  localparam int unsigned ROOM_W = $clog2(PAGE_BEATS + 1);
  localparam logic [5:0] LAST_LANE = 6'd63;

  typedef struct packed {
    kh_rx_job_t            job;
    logic [RX_ENTRY_W-1:0] entry;
    logic [FLIT_CNT_W-1:0] first_beats;  // beats before the 4 KiB boundary
    logic                  split;
  } issue_t;

  typedef struct packed {
    kh_mem_req_t req;
    logic        full;
  } aw_rec_t;

  function automatic logic [RX_ENTRY_W-1:0] lowest(input logic [RX_NUM_ENTRY-1:0] bits);
    logic [RX_ENTRY_W-1:0] index;
    index = '0;
    for (int entry = RX_NUM_ENTRY - 1; entry >= 0; entry--) begin
      if (bits[entry]) begin
        index = RX_ENTRY_W'(entry);
      end
    end
    return index;
  endfunction

  // ====================================================================
  // PACKETS IN FLIGHT
  // ====================================================================
  logic [RX_NUM_ENTRY-1:0] ent_valid_r;
  logic [RX_NUM_ENTRY-1:0] ent_page_r;  // page fault seen
  logic [RX_NUM_ENTRY-1:0] ent_prot_r;  // permission or other fault seen
  logic [RX_NUM_ENTRY-1:0] ent_fenced_r;  // VI torn down meanwhile
  logic [RX_NUM_ENTRY-1:0] ent_vc1_r;
  logic [1:0] ent_left_r[RX_NUM_ENTRY];  // bursts without B
  kh_answer_t ent_ans_r[RX_NUM_ENTRY];
  kh_rx_cover_t ent_cover_r[RX_NUM_ENTRY];
  logic [RX_ENTRY_W:0] vc0_count_r;

  logic [RX_NUM_ENTRY-1:0] ent_done;
  logic [RX_ENTRY_W-1:0] alloc_entry;
  logic [RX_ENTRY_W-1:0] done_entry;
  logic job_ready_fifo;
  logic job_push;
  logic done_fire;
  logic [RX_ENTRY_W-1:0] b_entry;

  // VC0 packets may not take every entry, because their answers can wait on
  // VC1 output and a READ_RESP must never wait behind them.
  assign alloc_entry = lowest(~ent_valid_r);
  assign o_job1_ready = job_ready_fifo && (ent_valid_r != '1);
  assign o_job_ready = o_job1_ready && 32'(vc0_count_r) < RX_VC0_ENTRIES;
  assign job_push = i_job_valid && (i_job.vc1 ? o_job1_ready : o_job_ready);

  always_comb begin
    for (int entry = 0; entry < RX_NUM_ENTRY; entry++) begin
      ent_done[entry] = ent_valid_r[entry] && ent_left_r[entry] == 2'd0
          && (ent_vc1_r[entry] ? i_done1_ready : i_done_ready);
    end
  end

  assign done_entry = lowest(ent_done);
  assign o_done_valid = ent_done != '0;
  assign done_fire = o_done_valid;
  assign o_done_vc1 = ent_vc1_r[done_entry];
  assign o_done_cover = ent_cover_r[done_entry];
  assign b_entry = i_b.tag[RX_ENTRY_W-1:0];

  // Permission and other faults outrank a page fault, because a retry cannot help
  always_comb begin
    o_done = ent_ans_r[done_entry];
    if (ent_prot_r[done_entry] || ent_fenced_r[done_entry]) begin
      o_done.nack = 1'b1;
      o_done.code = NACK_PROT;
    end else if (ent_page_r[done_entry]) begin
      o_done.nack = 1'b1;
      o_done.code = NACK_FAULT;
    end
  end

  // Split point and burst count of a new job
  logic [    ROOM_W-1:0] page_room;
  logic                  job_split;
  logic [FLIT_CNT_W-1:0] job_first;

  assign page_room = ROOM_W'(PAGE_BEATS) - ROOM_W'(i_job.va[11:6]);
  assign job_split = ROOM_W'(i_job.beats) > page_room;
  assign job_first = job_split ? FLIT_CNT_W'(page_room) : i_job.beats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_valid_r  <= '0;
      ent_page_r   <= '0;
      ent_prot_r   <= '0;
      ent_fenced_r <= '0;
      ent_vc1_r    <= '0;
      vc0_count_r  <= '0;
      for (int entry = 0; entry < RX_NUM_ENTRY; entry++) begin
        ent_left_r[entry] <= '0;
      end
    end else begin
      vc0_count_r <= vc0_count_r + (RX_ENTRY_W + 1)'(job_push && !i_job.vc1)
          - (RX_ENTRY_W + 1)'(done_fire && !o_done_vc1);
      for (int entry = 0; entry < RX_NUM_ENTRY; entry++) begin
        if (done_fire && done_entry == RX_ENTRY_W'(entry)) begin
          ent_valid_r[entry] <= 1'b0;
        end else if (job_push && alloc_entry == RX_ENTRY_W'(entry)) begin
          ent_valid_r[entry]  <= 1'b1;
          ent_page_r[entry]   <= 1'b0;
          ent_prot_r[entry]   <= 1'b0;
          ent_fenced_r[entry] <= 1'b0;
          ent_vc1_r[entry]    <= i_job.vc1;
          ent_left_r[entry]   <= job_split ? 2'd2 : 2'd1;
        end else begin
          if (i_b_valid && b_entry == RX_ENTRY_W'(entry)) begin
            ent_left_r[entry] <= ent_left_r[entry] - 2'd1;
            ent_page_r[entry] <= ent_page_r[entry] || i_b.fault == MFLT_PAGE;
            ent_prot_r[entry] <= ent_prot_r[entry]
                || i_b.fault == MFLT_PERM || i_b.fault == MFLT_OTHER;
          end
          if (i_teardown.valid && ent_valid_r[entry]
              && ent_ans_r[entry].src_vi == i_teardown.vi) begin
            ent_fenced_r[entry] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_push) begin
      ent_ans_r[alloc_entry]   <= i_job_ans;
      ent_cover_r[alloc_entry] <= i_job_cover;
    end
  end

  assign o_td_busy = (ent_valid_r & ent_fenced_r) != '0;

  // ====================================================================
  // ISSUE QUEUE
  // ====================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(JOB_DEPTH+1)-1:0] issue_count;
  logic [$clog2(AW_DEPTH+1)-1:0] aw_count;
  /* verilator lint_on UNUSEDSIGNAL */
  issue_t issue_in;
  issue_t issue;
  logic issue_valid;
  logic issue_pop;

  always_comb begin
    issue_in.job = i_job;
    issue_in.entry = alloc_entry;
    issue_in.first_beats = job_first;
    issue_in.split = job_split;
  end

  kh_fifo #(
      .WIDTH($bits(issue_t)),
      .DEPTH(JOB_DEPTH)
  ) u_issue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_push),
      .o_ready(job_ready_fifo),
      .i_data (issue_in),
      .o_valid(issue_valid),
      .i_ready(issue_pop),
      .o_data (issue),
      .o_count(issue_count)
  );

  // ====================================================================
  // PACKET BUFFERS
  // ====================================================================
  logic                     rd_en;
  logic [RX_BUF_ADDR_W-1:0] rd_addr;
  logic [       DATA_W-1:0] rd_data;
  logic [       DATA_W-1:0] rd0_data;
  logic [       DATA_W-1:0] rd1_data;
  logic                     pend_vc1_r;

  kh_ram_1r1w #(
      .DEPTH(RX_BUF_DEPTH),
      .WIDTH(DATA_W)
  ) u_buf (
      .i_clk    (i_clk),
      .i_wr_en  (i_buf_wr),
      .i_wr_addr(i_buf_addr),
      .i_wr_data(i_buf_data),
      .i_rd_en  (rd_en && !issue.job.vc1),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd0_data)
  );

  kh_ram_1r1w #(
      .DEPTH(RX_BUF_DEPTH),
      .WIDTH(DATA_W)
  ) u_buf1 (
      .i_clk    (i_clk),
      .i_wr_en  (i_buf1_wr),
      .i_wr_addr(i_buf1_addr),
      .i_wr_data(i_buf1_data),
      .i_rd_en  (rd_en && issue.job.vc1),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd1_data)
  );

  assign rd_data = pend_vc1_r ? rd1_data : rd0_data;

  // ====================================================================
  // BEAT FEEDER
  // ====================================================================
  // Beats are read only with room for them in the W FIFO, so once a burst
  // has started its beats reach the client port on consecutive cycles.
  logic    [ RX_BEAT_W-1:0] beat_r;
  logic                     pend_r;  // RAM read in flight
  logic    [    STRB_W-1:0] pend_strb_r;
  logic                     pend_last_r;
  logic    [ W_COUNT_W-1:0] w_count;
  logic                     w_push_ready;
  logic                     aw_push_ready;
  logic                     burst_start;
  logic                     second_burst;
  logic                     last_beat;
  logic                     credit;
  logic    [    STRB_W-1:0] strb;
  logic                     wlast;
  aw_rec_t                  aw_in;
  logic    [FLIT_CNT_W-1:0] beat_count;

  assign beat_count = FLIT_CNT_W'(beat_r);
  assign second_burst = issue.split && beat_count == issue.first_beats;
  assign burst_start = beat_r == '0 || second_burst;
  assign last_beat = beat_count == issue.job.beats - FLIT_CNT_W'(1);
  assign credit = 32'(w_count) + 32'(pend_r) < W_DEPTH;
  assign rd_en = issue_valid && credit && (!burst_start || aw_push_ready);
  assign rd_addr = {issue.job.slot, beat_r};
  assign issue_pop = rd_en && last_beat;

  assign o_slot_done = issue_pop;
  assign o_slot_done_vc1 = issue.job.vc1;
  assign o_slot_done_index = issue.job.slot;

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      strb[lane] = (beat_r != '0 || 6'(lane) >= issue.job.va[5:0])
          && (!last_beat || 6'(lane) <= issue.job.end_lane);
    end
  end

  assign wlast = last_beat || (issue.split && beat_count == issue.first_beats - FLIT_CNT_W'(1));

  always_comb begin
    aw_in.req.asid = issue.job.asid;
    aw_in.req.tag  = MEM_CLIENT_TAG_W'(issue.entry);
    if (second_burst) begin
      aw_in.req.addr = {issue.job.va[VA_W-1:12] + 1'b1, 12'h000};
      aw_in.req.len = 8'(FLIT_CNT_W'(issue.job.beats - issue.first_beats - FLIT_CNT_W'(1)));
      aw_in.full = issue.job.end_lane == LAST_LANE;
    end else begin
      aw_in.req.addr = {issue.job.va[VA_W-1:6], 6'd0};
      aw_in.req.len = 8'(issue.first_beats - FLIT_CNT_W'(1));
      aw_in.full = issue.job.va[5:0] == 6'd0 && (issue.split || issue.job.end_lane == LAST_LANE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      pend_r <= 1'b0;
    end else begin
      pend_r <= rd_en;
      if (rd_en) begin
        beat_r <= last_beat ? '0 : beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      pend_strb_r <= strb;
      pend_last_r <= wlast;
      pend_vc1_r  <= issue.job.vc1;
    end
  end

  // ====================================================================
  // AW AND W QUEUES
  // ====================================================================
  aw_rec_t       aw_out;
  logic          aw_valid;
  kh_mem_wbeat_t w_in;

  kh_fifo #(
      .WIDTH($bits(aw_rec_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_en && burst_start),
      .o_ready(aw_push_ready),
      .i_data (aw_in),
      .o_valid(aw_valid),
      .i_ready(o_aw_valid && i_aw_ready),
      .o_data (aw_out),
      .o_count(aw_count)
  );

  assign w_in.data = rd_data;
  assign w_in.strb = pend_strb_r;
  assign w_in.last = pend_last_r;

  kh_fifo #(
      .WIDTH($bits(kh_mem_wbeat_t)),
      .DEPTH(W_DEPTH)
  ) u_w (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pend_r),
      .o_ready(w_push_ready),
      .i_data (w_in),
      .o_valid(o_w_valid),
      .i_ready(i_w_ready),
      .o_data (o_w),
      .o_count(w_count)
  );

  // An AW is offered only beside W data, which is its own first beat or a
  // beat of a burst already granted, so its beats follow without a gap.
  assign o_aw_valid = aw_valid && o_w_valid;
  assign o_aw = aw_out.req;
  assign o_aw_full = aw_out.full;

  // ====================================================================
  // ASSERTIONS
  // ====================================================================
  a_w_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r |-> w_push_ready);
  a_b_entry_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> ent_valid_r[b_entry] && ent_left_r[b_entry] != 2'd0);
  a_first_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_push |-> job_first != '0 && (!job_split || job_first < i_job.beats));
  a_job_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_push |-> i_job.beats != '0 && 32'(i_job.beats) <= MAX_PAYLOAD_FLITS);
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));
  a_vc0_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(vc0_count_r) <= RX_VC0_ENTRIES);

endmodule
