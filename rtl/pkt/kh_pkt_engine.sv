// Packetizer send engine: backlog, resends, tags, send stage and teardown counting.
module kh_pkt_engine
  import kh_pkg::*;
  import kh_pkt_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_teardown_valid,

    // Register bus stages B and C
    output logic                               o_reg_hold,
    input  logic                               i_reg_read,
    input  logic                               i_ctx_read,
    input  logic                               i_enable_rise,
    input  logic                               i_direct,
    output logic                               o_tag_avail,
    output logic                               o_out_room,
    input  logic                               i_direct_send,
    input  logic                               i_queue,
    input  logic [$clog2(NUM_VI*NUM_CHAN)-1:0] i_line,

    // Engine read of the line, command word and PDID
    output logic                               o_read,
    output logic                               o_backlog_read,
    output logic [$clog2(NUM_VI*NUM_CHAN)-1:0] o_read_line,
    output logic                               o_read_stage_valid,

    // Channel state lookups
    output logic [$clog2(NUM_VI*NUM_CHAN)-1:0] o_resend_line,
    input  logic                               i_resend_live,
    output logic [$clog2(NUM_VI*NUM_CHAN)-1:0] o_backlog_line,
    input  logic                               i_backlog_live,

    // Words read for the send stage
    input logic         [DATA_W-1:0] i_line_data,
    input kh_cmd_word_t              i_cmd_word,
    input kh_cmd_word_t              i_cmd_merged,
    input logic                      i_cmd_bad,
    input logic         [PDID_W-1:0] i_pdid,
    input logic                      i_pdid_bad,

    // Send stage
    output logic                               o_send_valid,
    output logic                               o_send_bad,
    output logic                               o_send_resend,
    output logic [$clog2(NUM_VI*NUM_CHAN)-1:0] o_send_line,
    output logic [         $clog2(NUM_VI)-1:0] o_send_vi,

    // Tags, resends and cancels
    input  logic                           i_tag_valid,
    output logic                           o_tag_ready,
    input  kh_tag_offer_t                  i_tag,
    input  logic                           i_resend_valid,
    output logic                           o_resend_ready,
    input  kh_resend_t                     i_resend,
    input  logic          [REQ_TIME_W-1:0] i_resend_time,
    output logic                           o_cancel_valid,
    input  logic                           i_cancel_ready,
    output kh_cancel_t                     o_cancel,

    // Output queues
    output logic        o_desc_valid,
    input  logic        i_desc_ready,
    output kh_tx_desc_t o_desc,
    output logic        o_data_valid,
    input  logic        i_data_ready,
    output kh_beat_t    o_data,

    // Teardown
    output logic o_td_busy
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);
  localparam int unsigned NUM_LINE = NUM_VI * NUM_CHAN;
  localparam int unsigned LINE_W = $clog2(NUM_LINE);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned TD_COUNT_W = 4;
  localparam int unsigned SPARE_DEPTH = 2;
  localparam int unsigned BACKLOG_COUNT_W = $clog2(NUM_LINE + 1);
  localparam int unsigned HOLD_WAIT = 8;  // cycles of register traffic before a hold
  localparam int unsigned HOLD_WAIT_W = $clog2(HOLD_WAIT + 1);

  // Work in the send stage that follows a RAM read
  typedef struct packed {
    logic                  resend;
    logic [LINE_W-1:0]     line;
    kh_tag_t               tag;
    logic [PATH_W-1:0]     avoid_path;
    logic [TIME_W-1:0]     first_time;
    logic [REQ_TIME_W-1:0] req_time;
    logic [MARK_W-1:0]     mark;        // launch count bits of a resend's packet
  } send_t;

  // BACKLOG AND RESENDS
  logic backlog_valid;
  logic [LINE_W-1:0] backlog_line;
  logic backlog_pop;
  logic backlog_ready;
  logic backlog_push_ready;
  logic [BACKLOG_COUNT_W-1:0] backlog_count;
  logic turn_resend_r;
  logic out_room;
  logic s0_free;
  logic resend_slot;
  logic resend_take;
  logic [LINE_W-1:0] resend_line;
  logic s0_backlog_read;
  logic s0_read;
  logic s0_cancel;
  logic [LINE_W-1:0] s0_line;
  logic s1_valid_r;
  logic s1_cancel_r;  // resend of a disabled VI or a finished channel
  send_t s1_work_r;
  send_t c_work;
  kh_tag_t c_tag_r;
  logic cancel_room;
  logic cancel_push;
  logic cancel_ready;
  logic [1:0] cancel_count;
  kh_cancel_t cancel_in;

  // TAGS
  logic tag_take;
  logic tag_avail;
  kh_tag_t tag_next;
  logic spare_push;
  logic spare_ready;
  logic spare_valid;
  kh_tag_t spare_tag;
  logic [$clog2(SPARE_DEPTH+1)-1:0] spare_count;

  // SEND STAGE
  logic x_valid;
  logic x_bad;  // uncorrectable PDID or command word, nothing is sent
  logic x_stale;  // resend of an earlier launch
  logic x_send;
  logic [VI_IDX_W-1:0] x_vi;
  send_t x_work;
  // verilator lint_off UNUSEDSIGNAL
  kh_cmd_word_t x_cmd;  // launch count is not sent
  // verilator lint_on UNUSEDSIGNAL

  // OUTPUT
  logic [OUT_COUNT_W-1:0] desc_count;
  logic [OUT_COUNT_W-1:0] data_count;
  logic data_pop;
  logic desc_pop;

  // REGISTER HOLD
  logic reg_busy;
  logic work_wait;
  logic [HOLD_WAIT_W-1:0] wait_r;
  logic [HOLD_WAIT_W-1:0] wait_nxt;
  logic hold_r;

  // TEARDOWN
  logic [TD_COUNT_W-1:0] td_desc_r;
  logic [TD_COUNT_W-1:0] td_data_r;
  logic [TD_COUNT_W-1:0] td_cancel_r;
  logic td_next_r;  // an item reaches the send stage in the cycle after the teardown
  logic [BACKLOG_COUNT_W-1:0] td_backlog_r;
  logic [TD_COUNT_W-1:0] td_desc_nxt;
  logic [TD_COUNT_W-1:0] td_data_nxt;
  logic [TD_COUNT_W-1:0] td_cancel_nxt;
  logic td_inflight;

  // ---------------------------------------------------------------------------
  // BACKLOG AND RESENDS
  kh_fifo_ram #(
      .WIDTH(LINE_W),
      .DEPTH(NUM_LINE)
  ) u_backlog (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_queue),
      .o_ready    (backlog_push_ready),
      .i_data     (i_line),
      .o_valid    (backlog_valid),
      .i_ready    (backlog_pop),
      .o_data     (backlog_line),
      .o_count    (backlog_count),
      .o_corrected(),
      .o_lost     (),
      .o_lost_addr()
  );

  assign out_room = 32'(desc_count) + 32'(x_valid) < OUT_DEPTH &&
      32'(data_count) + 32'(x_valid) < OUT_DEPTH;
  assign reg_busy = i_reg_read || i_ctx_read || i_enable_rise;
  assign s0_free = i_rst_n && !reg_busy && out_room;

  // Resends and backlog launches take turns when both wait. Every resend leaves the send stage
  // as a packet or a cancel, so room for a cancel is kept for the one ahead of it.
  assign cancel_room = 32'(cancel_count) + 32'(s1_cancel_r || (s1_valid_r && s1_work_r.resend)) < 2;
  assign resend_slot = turn_resend_r || !backlog_valid;
  assign o_resend_ready = i_rst_n && cancel_room && resend_slot && (s0_free || !i_resend_live);
  assign resend_take = i_resend_valid && o_resend_ready;
  assign resend_line = {VI_IDX_W'(i_resend.owner.slot), CHAN_W'(i_resend.owner.number)};
  assign s0_cancel = resend_take && !i_resend_live;

  assign backlog_ready = backlog_valid && (!i_backlog_live || tag_avail);
  assign backlog_pop = s0_free && !(i_resend_valid && resend_slot) && backlog_ready;
  assign s0_backlog_read = backlog_pop && i_backlog_live;
  assign s0_read = s0_backlog_read || (resend_take && i_resend_live);

  // REGISTER HOLD
  // Work that has waited HOLD_WAIT cycles behind register accesses asks kh_host_if to take no
  // beat, and each held cycle leaves stage B free three cycles later. Only work that would read
  // in a free cycle counts, because a resend whose turn went to a backlog head waiting for a tag
  // would otherwise hold the host port for as long as tags are short.
  assign work_wait = out_room && ((i_resend_valid && i_resend_live && cancel_room && resend_slot) ||
      (backlog_ready && !(i_resend_valid && resend_slot)));

  always_comb begin
    wait_nxt = wait_r;
    if (!work_wait || s0_read) begin
      wait_nxt = '0;
    end else if (reg_busy && wait_r != HOLD_WAIT_W'(HOLD_WAIT)) begin
      wait_nxt = wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      hold_r <= 1'b0;
    end else begin
      wait_r <= wait_nxt;
      hold_r <= wait_nxt == HOLD_WAIT_W'(HOLD_WAIT);
    end
  end

  assign o_reg_hold = hold_r;

  // The line follows the turn alone, without the liveness lookups, because it drives the address
  // pins of every RAM tile. It is only used with s0_read, which picks the same side.
  assign s0_line = i_resend_valid && resend_slot ? resend_line : backlog_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_resend_r <= 1'b1;
      s1_valid_r    <= 1'b0;
      s1_cancel_r   <= 1'b0;
    end else begin
      if (resend_take) begin
        turn_resend_r <= 1'b0;
      end else if (backlog_pop) begin
        turn_resend_r <= 1'b1;
      end
      s1_valid_r  <= s0_read;
      s1_cancel_r <= s0_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_backlog_read) begin
      s1_work_r <= '{
          resend: 1'b0,
          line: backlog_line,
          tag: tag_next,
          avoid_path: '0,
          first_time: '0,
          req_time: '0,
          mark: '0
      };
    end else if (resend_take) begin
      s1_work_r <= '{
          resend: 1'b1,
          line: resend_line,
          tag: i_resend.tag,
          avoid_path: i_resend.avoid_path,
          first_time: i_resend.first_time,
          req_time: i_resend_time,
          mark: MARK_W'(i_resend.owner.number >> CHAN_W)
      };
    end
  end

  kh_fifo #(
      .WIDTH($bits(kh_cancel_t)),
      .DEPTH(2)
  ) u_cancel (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cancel_push),
      .o_ready(cancel_ready),
      .i_data (cancel_in),
      .o_valid(o_cancel_valid),
      .i_ready(i_cancel_ready),
      .o_data (o_cancel),
      .o_count(cancel_count)
  );

  assign o_read = s0_read;
  assign o_backlog_read = s0_backlog_read;
  assign o_read_line = s0_line;
  assign o_read_stage_valid = s1_valid_r;
  assign o_resend_line = resend_line;
  assign o_backlog_line = backlog_line;
  assign o_out_room = out_room;

  // ---------------------------------------------------------------------------
  // TAGS
  // A launch that finds its PDID word uncorrectable gives its tag back to a spare queue, and the
  // next launch takes it ahead of a new offer. Two spares are enough, because a tag comes from
  // kh_rel only while the spares are empty and at most one launch is between taking a tag and
  // the send stage.
  assign tag_take = i_direct || s0_backlog_read;
  assign tag_avail = spare_valid || i_tag_valid;
  assign tag_next = spare_valid ? spare_tag : '{attempt: '0, gen: i_tag.gen, index: i_tag.index};
  assign o_tag_ready = tag_take && !spare_valid;
  assign o_tag_avail = tag_avail;
  assign spare_push = x_bad && !x_work.resend;

  kh_fifo #(
      .WIDTH($bits(kh_tag_t)),
      .DEPTH(SPARE_DEPTH)
  ) u_spare (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(spare_push),
      .o_ready(spare_ready),
      .i_data (x_work.tag),
      .o_valid(spare_valid),
      .i_ready(tag_take),
      .o_data (spare_tag),
      .o_count(spare_count)
  );

  // Tag of a direct launch, held for its stage C
  always_ff @(posedge i_clk) begin
    if (i_direct) begin
      c_tag_r <= tag_next;
    end
  end

  // ---------------------------------------------------------------------------
  // SEND STAGE
  assign c_work = '{
          resend: 1'b0,
          line: i_line,
          tag: c_tag_r,
          avoid_path: '0,
          first_time: '0,
          req_time: '0,
          mark: '0
      };
  assign x_valid = i_direct_send || s1_valid_r;
  assign x_work = i_direct_send ? c_work : s1_work_r;
  assign x_vi = x_work.line[LINE_W-1:CHAN_W];
  assign x_bad = x_valid && (i_pdid_bad || i_cmd_bad);
  assign x_send = x_valid && !x_bad && !x_stale;
  assign cancel_push = s1_cancel_r || ((x_bad || x_stale) && x_work.resend);
  assign cancel_in = '{page_fault: 1'b0, tag: s1_work_r.tag};

  // A direct launch sends the command as just merged with the launching beat
  assign x_cmd = i_direct_send ? i_cmd_merged : i_cmd_word;

  // A resend of an earlier launch of the channel is cancelled, so it never carries a later payload
  assign x_stale = x_valid && x_work.resend && !i_cmd_bad && x_work.mark != x_cmd.count[MARK_W-1:0];

  kh_pkt_send #(
      .NUM_VI(NUM_VI)
  ) u_send (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (x_send),
      .i_resend    (x_work.resend),
      .i_vi        (x_vi),
      .i_chan      (x_work.line[CHAN_W-1:0]),
      .i_mark      (x_cmd.count[MARK_W-1:0]),
      .i_tag       (x_work.tag),
      .i_avoid_path(x_work.avoid_path),
      .i_first_time(x_work.first_time),
      .i_req_time  (x_work.req_time),
      .i_payload   (i_line_data),
      .i_va        (x_cmd.va),
      .i_word      (x_cmd.launch),
      .i_pdid      (i_pdid),
      .o_desc_valid(o_desc_valid),
      .i_desc_ready(i_desc_ready),
      .o_desc      (o_desc),
      .o_data_valid(o_data_valid),
      .i_data_ready(i_data_ready),
      .o_data      (o_data),
      .o_desc_count(desc_count),
      .o_data_count(data_count),
      .o_desc_pop  (desc_pop),
      .o_data_pop  (data_pop)
  );

  assign o_send_valid = x_valid;
  assign o_send_bad = x_bad;
  assign o_send_resend = x_work.resend;
  assign o_send_line = x_work.line;
  assign o_send_vi = x_vi;

  // ---------------------------------------------------------------------------
  // TEARDOWN
  // Packets that already hold a tag are sent and fenced by kh_rel. Busy lasts until everything
  // ahead of the teardown in the output queues and the backlog has left, so no stale backlog
  // entry is left when the VI is enabled again. The item that enters the send stage in the next
  // cycle is counted once it is known to be a packet, a cancel or neither.
  assign td_inflight = i_direct || s0_read || s0_cancel;

  always_comb begin
    if (i_teardown_valid) begin
      td_desc_nxt = TD_COUNT_W'(desc_count) + TD_COUNT_W'(x_send) - TD_COUNT_W'(desc_pop);
      td_data_nxt = TD_COUNT_W'(data_count) + TD_COUNT_W'(x_send) - TD_COUNT_W'(data_pop);
      td_cancel_nxt = TD_COUNT_W'(cancel_count) + TD_COUNT_W'(cancel_push) -
          TD_COUNT_W'(o_cancel_valid && i_cancel_ready);
    end else begin
      td_desc_nxt = td_desc_r - TD_COUNT_W'(desc_pop && td_desc_r != '0) +
          TD_COUNT_W'(td_next_r && x_send);
      td_data_nxt = td_data_r - TD_COUNT_W'(data_pop && td_data_r != '0) +
          TD_COUNT_W'(td_next_r && x_send);
      td_cancel_nxt = td_cancel_r -
          TD_COUNT_W'(o_cancel_valid && i_cancel_ready && td_cancel_r != '0) +
          TD_COUNT_W'(td_next_r && cancel_push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_desc_r   <= '0;
      td_data_r   <= '0;
      td_cancel_r <= '0;
    end else begin
      td_desc_r   <= td_desc_nxt;
      td_data_r   <= td_data_nxt;
      td_cancel_r <= td_cancel_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_next_r    <= 1'b0;
      td_backlog_r <= '0;
    end else if (i_teardown_valid) begin
      td_next_r    <= td_inflight;
      td_backlog_r <= backlog_count + BACKLOG_COUNT_W'(i_queue) - BACKLOG_COUNT_W'(backlog_pop);
    end else begin
      td_next_r <= 1'b0;
      if (backlog_pop && td_backlog_r != '0) begin
        td_backlog_r <= td_backlog_r - 1'b1;
      end
    end
  end

  assign o_td_busy = td_desc_r != '0 || td_data_r != '0 || td_cancel_r != '0 || td_next_r ||
      td_backlog_r != '0;

  // ASSERTIONS
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_reg_read && s0_read));
  a_one_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_direct_send && s1_valid_r));
  // The gap of the first held cycle lets the waiting work read, so a hold never runs past four
  a_hold_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r && $past(
      hold_r
  ) && $past(
      hold_r, 2
  ) && $past(
      hold_r, 3
  ) |-> !$past(
      hold_r, 4
  ));
  a_backlog_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_queue |-> backlog_push_ready);
  a_backlog_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(backlog_count) <= NUM_LINE);
  a_tag_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_ready |-> i_tag_valid);
  a_spare_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(spare_count) + 32'(x_valid && !x_work.resend) <= SPARE_DEPTH);
  a_spare_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_push |-> spare_ready);
  a_cancel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel_push |-> cancel_ready);

endmodule
