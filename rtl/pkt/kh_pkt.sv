// Virtualized packetizer: four channels per VI, payload lines in SRAM.
module kh_pkt
  import kh_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Line, configuration, time and log ready are part of the standard port set, unused here
    input  kh_rb_req_t                 i_rb_req,
    output kh_rb_rsp_t                 o_rb_rsp,
    input  kh_cfg_t                    i_cfg,
    input  logic          [TIME_W-1:0] i_time,
    input  kh_teardown_t               i_teardown,
    output logic                       o_td_busy,
    output kh_ctr_vec_t                o_ctr,
    output logic                       o_log_valid,
    input  logic                       i_log_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output kh_log_rec_t                o_log,
    output logic                       o_log_lost,
    input  logic                       i_tag_valid,
    output logic                       o_tag_ready,
    input  kh_tag_offer_t              i_tag,
    output logic                       o_desc_valid,
    input  logic                       i_desc_ready,
    output kh_tx_desc_t                o_desc,
    output logic                       o_data_valid,
    input  logic                       i_data_ready,
    output kh_beat_t                   o_data,
    input  logic                       i_resend_valid,
    output logic                       o_resend_ready,
    input  kh_resend_t                 i_resend,
    output logic                       o_cancel_valid,
    input  logic                       i_cancel_ready,
    output kh_cancel_t                 o_cancel,
    input  logic                       i_done_valid,
    input  kh_chan_done_t              i_done,

    // ECC REPORT
    output kh_ecc_rpt_t o_ecc
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);
  localparam int unsigned NUM_LINE = NUM_VI * NUM_CHAN;
  localparam int unsigned LINE_W = $clog2(NUM_LINE);
  localparam int unsigned CODE_W = 4;  // status codes stored per channel
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned TD_COUNT_W = 4;

  // RAM line: payload, then the command line fields, then the launch count
  localparam int unsigned VA_LO = DATA_W;
  localparam int unsigned LAUNCH_LO = VA_LO + VA_W;
  localparam int unsigned COUNT_LO = LAUNCH_LO + 32;
  localparam int unsigned RAM_W = COUNT_LO + COUNT_W;
  localparam int unsigned VA_BYTES = VA_W / 8;
  localparam int unsigned LAUNCH_BYTE = 8;  // CH_LAUNCH within the command line

  localparam logic [NODE_W-1:0] NODE_NONE = '1;

  // CH_LAUNCH word
  typedef struct packed {
    logic              mbx;
    logic [6:0]        size;
    logic [VI_W-1:0]   dst_vi;
    logic [NODE_W-1:0] dst_node;
  } launch_word_t;

  // Payload and beats of one packet after rotation
  typedef struct packed {
    logic              two;
    logic [DATA_W-1:0] beat1;
    logic [DATA_W-1:0] beat0;
  } out_data_t;

  // Work in the send stage that follows a RAM read
  typedef struct packed {
    logic              resend;
    logic [LINE_W-1:0] line;
    kh_tag_t           tag;
    logic [PATH_W-1:0] avoid_path;
    logic [TIME_W-1:0] first_time;
  } send_t;

  // verilator lint_off UNUSEDSIGNAL
  // The channel bits of the line are not needed for its VI
  function automatic logic [VI_IDX_W-1:0] line_vi(input logic [LINE_W-1:0] line);
    return line[LINE_W-1:CHAN_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // STATE
  logic enable_r[NUM_VI];
  logic [PDID_W-1:0] pdid_r[NUM_VI];
  kh_chan_state_e state_r[NUM_LINE];
  logic [CODE_W-1:0] code_r[NUM_LINE];
  logic pend_r[NUM_LINE];  // launch waits in the backlog
  logic queued_r[NUM_LINE];  // line has a backlog entry
  logic count_clr_r[NUM_LINE];  // launch count reads as zero

  // REGISTER BUS STAGE B
  logic b_valid_r;
  logic b_write_r;
  logic b_priv_r;
  kh_rb_region_e b_region_r;
  logic [VI_W-1:0] b_vi_r;
  logic [LINE_W-1:0] b_line_r;
  logic [DATA_W-1:0] b_wdata_r;
  logic [STRB_W-1:0] b_wstrb_r;

  logic b_in_range;
  logic b_pay_wr;
  logic b_cmd_wr;
  logic b_stat_rd;
  logic b_ctx_wr;
  logic b_read;
  logic b_ongoing;
  logic b_err;
  logic b_commit;
  logic b_launch;
  logic b_bad;
  logic b_launch_ok;
  logic b_direct;
  // verilator lint_off UNUSEDSIGNAL
  launch_word_t b_word;  // mailbox bit is not checked
  // verilator lint_on UNUSEDSIGNAL

  // REGISTER BUS STAGE C
  logic c_commit_r;
  logic c_pay_r;
  logic c_launch_r;
  logic c_launch_ok_r;
  logic c_direct_r;
  logic c_count_clr_r;
  logic c_stat_rd_r;
  logic c_err_r;
  logic [LINE_W-1:0] c_line_r;
  logic [DATA_W-1:0] c_wdata_r;
  logic [STRB_W-1:0] c_wstrb_r;
  kh_tag_t c_tag_r;
  kh_chan_state_e c_state_r;
  logic [CODE_W-1:0] c_code_r;

  logic [RAM_W-1:0] c_merged;
  logic [COUNT_W-1:0] c_count;
  logic c_queue;

  // RAM
  logic ram_rd_en;
  logic [LINE_W-1:0] ram_rd_addr;
  logic [RAM_W-1:0] ram_rd_data;
  logic [RAM_W-1:0] line_data;
  logic fwd_hit_r;
  logic [RAM_W-1:0] fwd_data_r;

  // ENGINE
  logic backlog_valid;
  logic [LINE_W-1:0] backlog_line;
  logic backlog_pop;
  logic backlog_live;
  logic backlog_ready;
  logic backlog_push_ready;
  logic [$clog2(NUM_LINE+1)-1:0] backlog_count;
  logic turn_resend_r;
  logic out_room;
  logic s0_free;
  logic resend_slot;
  logic resend_take;
  logic resend_live;
  logic [LINE_W-1:0] resend_line;
  logic s0_backlog_read;
  logic s0_read;
  logic s1_valid_r;
  send_t s1_work_r;
  send_t c_work;
  logic cancel_push;
  logic cancel_ready;
  logic [1:0] cancel_count;

  // SEND STAGE
  logic x_valid;
  send_t x_work;
  // verilator lint_off UNUSEDSIGNAL
  logic [RAM_W-1:0] x_line;  // launch count is not sent
  // verilator lint_on UNUSEDSIGNAL
  launch_word_t x_word;
  logic [VA_W-1:0] x_va;
  logic [DATA_W-1:0] x_payload;
  logic [5:0] x_offset;
  logic [6:0] x_end;
  kh_tx_desc_t x_desc;
  out_data_t x_data;

  // OUTPUT
  logic desc_push_ready;
  logic data_push_ready;
  logic [OUT_COUNT_W-1:0] desc_count;
  logic [OUT_COUNT_W-1:0] data_count;
  logic data_head_valid;
  out_data_t data_head;
  logic beat_r;
  logic data_pop;
  logic desc_pop;

  // TEARDOWN
  logic [TD_COUNT_W-1:0] td_desc_r;
  logic [TD_COUNT_W-1:0] td_data_r;
  logic [TD_COUNT_W-1:0] td_cancel_r;

  function automatic logic vi_live(input logic [VI_W-1:0] vi);
    return enable_r[VI_IDX_W'(vi)] && !(i_teardown.valid && i_teardown.vi == vi);
  endfunction

  // ---------------------------------------------------------------------------
  // STAGE B: ACCESS CHECK AND LAUNCH DECISION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_rb_req.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rb_req.valid) begin
      b_write_r  <= i_rb_req.write;
      b_priv_r   <= i_rb_req.priv;
      b_region_r <= i_rb_req.region;
      b_vi_r     <= i_rb_req.vi;
      b_line_r   <= {VI_IDX_W'(i_rb_req.vi), i_rb_req.chan};
      b_wdata_r  <= i_rb_req.wdata;
      b_wstrb_r  <= i_rb_req.wstrb;
    end
  end

  assign b_in_range = 32'(b_vi_r) < NUM_VI;
  assign b_pay_wr = b_valid_r && b_in_range && b_write_r && b_region_r == RB_PAYLOAD;
  assign b_cmd_wr = b_valid_r && b_in_range && b_write_r && b_region_r == RB_COMMAND;
  assign b_stat_rd = b_valid_r && b_in_range && !b_write_r && b_region_r == RB_STATUS;
  assign b_ctx_wr = b_valid_r && b_in_range && b_write_r && b_region_r == RB_CONTEXT;
  assign b_read = b_pay_wr || b_cmd_wr || b_stat_rd;

  assign b_ongoing = state_r[b_line_r] == CH_ONGOING;
  assign b_err = (b_pay_wr || b_cmd_wr) && !b_priv_r && b_ongoing;
  assign b_commit = (b_pay_wr || b_cmd_wr) && !b_err;

  // A launch while the channel is ongoing (privileged writes only) or its VI is off is ignored
  assign b_word = b_wdata_r[LAUNCH_BYTE*8+:32];
  assign b_launch = b_cmd_wr && !b_err && &b_wstrb_r[LAUNCH_BYTE+:4] && !b_ongoing && vi_live(
      b_vi_r
  );
  assign b_bad = b_word.size == '0 || b_word.size > 7'(BEAT_BYTES) ||
      32'(b_word.dst_vi) >= NUM_VI || b_word.dst_node == NODE_NONE;
  assign b_launch_ok = b_launch && !b_bad;

  // The launch goes straight to the send stage when nothing waits ahead of it
  assign b_direct = b_launch_ok && !backlog_valid && !c_queue && i_tag_valid && out_room;

  // ---------------------------------------------------------------------------
  // STAGE C: MERGE, WRITE BACK, RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_commit_r    <= 1'b0;
      c_launch_r    <= 1'b0;
      c_launch_ok_r <= 1'b0;
      c_direct_r    <= 1'b0;
      c_stat_rd_r   <= 1'b0;
      c_err_r       <= 1'b0;
    end else begin
      c_commit_r    <= b_commit;
      c_launch_r    <= b_launch;
      c_launch_ok_r <= b_launch_ok;
      c_direct_r    <= b_direct;
      c_stat_rd_r   <= b_stat_rd;
      c_err_r       <= b_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_pay_r       <= b_pay_wr;
      c_line_r      <= b_line_r;
      c_wdata_r     <= b_wdata_r;
      c_wstrb_r     <= b_wstrb_r;
      c_count_clr_r <= count_clr_r[b_line_r];
      c_state_r     <= state_r[b_line_r];
      c_code_r      <= code_r[b_line_r];
    end
    if (b_direct) begin
      c_tag_r <= '{attempt: '0, gen: i_tag.gen, index: i_tag.index};
    end
  end

  assign c_count = c_count_clr_r ? '0 : line_data[COUNT_LO+:COUNT_W];

  always_comb begin
    c_merged = line_data;
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      if (c_pay_r && c_wstrb_r[byte_index]) begin
        c_merged[byte_index*8+:8] = c_wdata_r[byte_index*8+:8];
      end
    end
    for (int byte_index = 0; byte_index < VA_BYTES; byte_index++) begin
      if (!c_pay_r && c_wstrb_r[byte_index]) begin
        c_merged[VA_LO+byte_index*8+:8] = c_wdata_r[byte_index*8+:8];
      end
    end
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (!c_pay_r && c_wstrb_r[LAUNCH_BYTE+byte_index]) begin
        c_merged[LAUNCH_LO+byte_index*8+:8] = c_wdata_r[(LAUNCH_BYTE+byte_index)*8+:8];
      end
    end
    c_merged[COUNT_LO+:COUNT_W] = c_launch_r ? c_count + 1'b1 : c_count;
  end

  // Launches that could not go straight out wait in the backlog
  assign c_queue = c_launch_ok_r && !c_direct_r;

  always_comb begin
    o_rb_rsp = '0;
    o_rb_rsp.err = c_err_r;
    if (c_stat_rd_r) begin
      o_rb_rsp.rdata[2:0]   = c_state_r;
      o_rb_rsp.rdata[15:8]  = 8'(c_code_r);
      o_rb_rsp.rdata[31:16] = c_count;
    end
  end

  // ---------------------------------------------------------------------------
  // PAYLOAD AND COMMAND RAM
  // The macros have no write mask, so every line write is read-modify-write: the line is read in
  // stage B and merged with the strobes in stage C. The read port is shared with the send engine.
  assign ram_rd_en   = b_read || s0_read;
  assign ram_rd_addr = b_read ? b_line_r : (s0_backlog_read ? backlog_line : resend_line);

  kh_ram_1r1w #(
      .DEPTH(NUM_LINE),
      .WIDTH(RAM_W)
  ) u_line_ram (
      .i_clk    (i_clk),
      .i_wr_en  (c_commit_r),
      .i_wr_addr(c_line_r),
      .i_wr_data(c_merged),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // The RAM returns old data when a line is read and written in one cycle, so forward the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_hit_r <= 1'b0;
    end else begin
      fwd_hit_r <= c_commit_r && ram_rd_en && c_line_r == ram_rd_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_commit_r) begin
      fwd_data_r <= c_merged;
    end
  end

  assign line_data = fwd_hit_r ? fwd_data_r : ram_rd_data;

  // ---------------------------------------------------------------------------
  // SEND ENGINE: BACKLOG AND RESENDS
  kh_fifo_ram #(
      .WIDTH(LINE_W),
      .DEPTH(NUM_LINE)
  ) u_backlog (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(c_queue && (!queued_r[c_line_r] || (backlog_pop && backlog_line == c_line_r))),
      .o_ready(backlog_push_ready),
      .i_data (c_line_r),
      .o_valid(backlog_valid),
      .i_ready(backlog_pop),
      .o_data (backlog_line),
      .o_count(backlog_count)
  );

  assign out_room = 32'(desc_count) + 32'(x_valid) < OUT_DEPTH &&
      32'(data_count) + 32'(x_valid) < OUT_DEPTH;
  assign s0_free = i_rst_n && !b_read && out_room;

  // Resends and backlog launches take turns when both wait
  assign resend_slot = turn_resend_r || !backlog_valid;
  assign o_resend_ready = s0_free && cancel_ready && resend_slot;
  assign resend_take = i_resend_valid && o_resend_ready;
  assign resend_line = {VI_IDX_W'(i_resend.owner.slot), CHAN_W'(i_resend.owner.number)};
  assign resend_live = vi_live(i_resend.owner.slot) && state_r[resend_line] == CH_ONGOING;
  assign cancel_push = resend_take && !resend_live;

  assign backlog_live = pend_r[backlog_line] && vi_live(VI_W'(line_vi(backlog_line)));
  assign backlog_ready = backlog_valid && (!backlog_live || i_tag_valid);
  assign backlog_pop = s0_free && !(i_resend_valid && resend_slot) && backlog_ready;
  assign s0_backlog_read = backlog_pop && backlog_live;
  assign s0_read = s0_backlog_read || (resend_take && resend_live);

  assign o_tag_ready = b_direct || s0_backlog_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_resend_r <= 1'b1;
      s1_valid_r    <= 1'b0;
    end else begin
      if (resend_take) begin
        turn_resend_r <= 1'b0;
      end else if (backlog_pop) begin
        turn_resend_r <= 1'b1;
      end
      s1_valid_r <= s0_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_backlog_read) begin
      s1_work_r <= '{
          resend: 1'b0,
          line: backlog_line,
          tag: '{attempt: '0, gen: i_tag.gen, index: i_tag.index},
          avoid_path: '0,
          first_time: '0
      };
    end else if (s0_read) begin
      s1_work_r <= '{
          resend: 1'b1,
          line: resend_line,
          tag: i_resend.tag,
          avoid_path: i_resend.avoid_path,
          first_time: i_resend.first_time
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
      .i_data (i_resend.tag),
      .o_valid(o_cancel_valid),
      .i_ready(i_cancel_ready),
      .o_data (o_cancel),
      .o_count(cancel_count)
  );

  // ---------------------------------------------------------------------------
  // SEND STAGE: DESCRIPTOR AND ROTATION
  assign c_work = '{
          resend: 1'b0,
          line: c_line_r,
          tag: c_tag_r,
          avoid_path: '0,
          first_time: '0
      };
  assign x_valid = c_direct_r || s1_valid_r;
  assign x_work = c_direct_r ? c_work : s1_work_r;

  // A direct launch sends the line as just merged, with the command of the launching beat
  assign x_line = c_direct_r ? c_merged : line_data;
  assign x_word = x_line[LAUNCH_LO+:32];
  assign x_va = x_word.mbx ? '0 : x_line[VA_LO+:VA_W];

  always_comb begin
    x_payload = x_line[DATA_W-1:0];
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      if (7'(byte_index) >= x_word.size) begin
        x_payload[byte_index*8+:8] = 8'h00;
      end
    end
  end

  // Byte i of the payload goes to byte (VA + i) mod 64 of the packet's beats
  assign x_offset = x_va[5:0];
  assign x_end = 7'(x_offset) + x_word.size;
  assign {x_data.beat1, x_data.beat0} = {{DATA_W{1'b0}}, x_payload} << {x_offset, 3'b000};
  assign x_data.two = x_end > 7'(BEAT_BYTES);

  always_comb begin
    x_desc = '0;
    x_desc.opcode = x_word.mbx ? OP_MBX : OP_WRITE;
    x_desc.dst_node = x_word.dst_node;
    x_desc.dst_vi = x_word.dst_vi;
    x_desc.src_vi = VI_W'(line_vi(x_work.line));
    x_desc.pdid = pdid_r[line_vi(x_work.line)];
    x_desc.tag = x_work.tag;
    x_desc.va = x_va;
    x_desc.len = LEN_W'(x_word.size);
    x_desc.owner.kind = OWN_PKT;
    x_desc.owner.slot = 8'(line_vi(x_work.line));
    x_desc.owner.number = 24'(x_work.line[CHAN_W-1:0]);
    x_desc.retransmit = x_work.resend;
    x_desc.avoid_valid = x_work.resend;
    x_desc.avoid_path = x_work.avoid_path;
    x_desc.first_time = x_work.first_time;
  end

  // ---------------------------------------------------------------------------
  // OUTPUT QUEUES
  assign desc_pop = o_desc_valid && i_desc_ready;

  kh_fifo #(
      .WIDTH($bits(kh_tx_desc_t)),
      .DEPTH(OUT_DEPTH)
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(x_valid),
      .o_ready(desc_push_ready),
      .i_data (x_desc),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(desc_count)
  );

  kh_fifo #(
      .WIDTH($bits(out_data_t)),
      .DEPTH(OUT_DEPTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(x_valid),
      .o_ready(data_push_ready),
      .i_data (x_data),
      .o_valid(data_head_valid),
      .i_ready(data_pop),
      .o_data (data_head),
      .o_count(data_count)
  );

  assign o_data_valid = data_head_valid;
  assign o_data.data = beat_r ? data_head.beat1 : data_head.beat0;
  assign o_data.last = beat_r || !data_head.two;
  assign data_pop = o_data_valid && i_data_ready && o_data.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= 1'b0;
    end else if (o_data_valid && i_data_ready) begin
      beat_r <= !o_data.last;
    end
  end

  // ---------------------------------------------------------------------------
  // CONTEXT AND CHANNEL STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int vi = 0; vi < NUM_VI; vi++) begin
        enable_r[vi] <= 1'b0;
      end
      for (int line = 0; line < NUM_LINE; line++) begin
        state_r[line]     <= CH_IDLE;
        code_r[line]      <= '0;
        pend_r[line]      <= 1'b0;
        queued_r[line]    <= 1'b0;
        count_clr_r[line] <= 1'b1;
      end
    end else begin
      // Completions
      if (i_done_valid && enable_r[VI_IDX_W'(i_done.vi)] &&
          state_r[{VI_IDX_W'(i_done.vi), i_done.chan}] == CH_ONGOING) begin
        state_r[{VI_IDX_W'(i_done.vi), i_done.chan}] <= i_done.state;
        code_r[{VI_IDX_W'(i_done.vi), i_done.chan}]  <= CODE_W'(i_done.code);
      end

      // Launches
      if (b_launch) begin
        state_r[b_line_r]     <= b_bad ? CH_NACKED : CH_ONGOING;
        code_r[b_line_r]      <= b_bad ? CODE_W'(ST_BAD_DESC) : '0;
        count_clr_r[b_line_r] <= 1'b0;
      end

      // Backlog
      if (backlog_pop) begin
        queued_r[backlog_line] <= 1'b0;
        pend_r[backlog_line]   <= 1'b0;
      end
      if (c_queue) begin
        queued_r[c_line_r] <= 1'b1;
        pend_r[c_line_r]   <= 1'b1;
      end

      // Context line snoop, ENABLE rising resets the VI's channels
      if (b_ctx_wr && b_wstrb_r[0]) begin
        enable_r[VI_IDX_W'(b_vi_r)] <= b_wdata_r[0];
        if (b_wdata_r[0] && !enable_r[VI_IDX_W'(b_vi_r)]) begin
          for (int chan = 0; chan < NUM_CHAN; chan++) begin
            state_r[{VI_IDX_W'(b_vi_r), CHAN_W'(chan)}]     <= CH_IDLE;
            code_r[{VI_IDX_W'(b_vi_r), CHAN_W'(chan)}]      <= '0;
            count_clr_r[{VI_IDX_W'(b_vi_r), CHAN_W'(chan)}] <= 1'b1;
            pend_r[{VI_IDX_W'(b_vi_r), CHAN_W'(chan)}]      <= 1'b0;
          end
        end
      end

      // Teardown stops what has not taken a tag yet
      if (i_teardown.valid && 32'(i_teardown.vi) < NUM_VI) begin
        enable_r[VI_IDX_W'(i_teardown.vi)] <= 1'b0;
        for (int chan = 0; chan < NUM_CHAN; chan++) begin
          pend_r[{VI_IDX_W'(i_teardown.vi), CHAN_W'(chan)}] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_ctx_wr) begin
      if (b_wstrb_r[2]) begin
        pdid_r[VI_IDX_W'(b_vi_r)][7:0] <= b_wdata_r[23:16];
      end
      if (b_wstrb_r[3]) begin
        pdid_r[VI_IDX_W'(b_vi_r)][15:8] <= b_wdata_r[31:24];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TEARDOWN
  // Packets that already hold a tag are sent and fenced by kh_rel. Busy lasts until everything
  // ahead of the teardown in the output queues has left.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_desc_r   <= '0;
      td_data_r   <= '0;
      td_cancel_r <= '0;
    end else if (i_teardown.valid) begin
      td_desc_r   <= TD_COUNT_W'(desc_count) + TD_COUNT_W'(x_valid) + TD_COUNT_W'(s0_read || b_direct);
      td_data_r   <= TD_COUNT_W'(data_count) + TD_COUNT_W'(x_valid) + TD_COUNT_W'(s0_read || b_direct);
      td_cancel_r <= TD_COUNT_W'(cancel_count) + TD_COUNT_W'(cancel_push);
    end else begin
      if (desc_pop && td_desc_r != '0) begin
        td_desc_r <= td_desc_r - 1'b1;
      end
      if (data_pop && td_data_r != '0) begin
        td_data_r <= td_data_r - 1'b1;
      end
      if (o_cancel_valid && i_cancel_ready && td_cancel_r != '0) begin
        td_cancel_r <= td_cancel_r - 1'b1;
      end
    end
  end

  assign o_td_busy = td_desc_r != '0 || td_data_r != '0 || td_cancel_r != '0;

  // ---------------------------------------------------------------------------
  // COUNTERS AND LOG
  always_comb begin
    o_ctr = '0;
    o_ctr[CTR_PKT_LAUNCH] = b_launch_ok;
    o_ctr[CTR_PKT_BAD_CMD] = b_launch && b_bad;
  end

  // The packetizer has no log records of its own
  assign o_log_valid = 1'b0;
  assign o_log = '0;
  assign o_log_lost = 1'b0;

  // ---------------------------------------------------------------------------
  // ECC (not yet built)
  assign o_ecc = '0;

  // ASSERTIONS
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(b_read && s0_read));
  a_one_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(c_direct_r && s1_valid_r));
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid |-> desc_push_ready);
  a_data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid |-> data_push_ready);
  a_backlog_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_queue |-> backlog_push_ready);
  a_backlog_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(backlog_count) <= NUM_LINE);
  a_tag_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_ready |-> i_tag_valid);
  a_cancel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel_push |-> cancel_ready);
  a_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));
  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_valid && !i_data_ready |=> o_data_valid && $stable(
      o_data
  ));
  a_pending_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_queue |=> queued_r[$past(c_line_r)]);

endmodule
