// Virtualized packetizer: four channels per VI, payload lines in SRAM.
module kh_pkt
  import kh_pkg::*;
  import kh_pkt_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Line, configuration, time and log ready are part of the standard port set, unused here
    input  kh_rb_req_t                 i_rb_req,
    output kh_rb_rsp_t                 o_rb_rsp,
    output logic                       o_rb_hold,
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

  localparam int unsigned LAUNCH_BYTE = 8;  // CH_LAUNCH within the command line

  localparam logic [NODE_W-1:0] NODE_NONE = '1;
  // verilator lint_off UNUSEDSIGNAL
  // The channel bits of the line are not needed for its VI
  function automatic logic [VI_IDX_W-1:0] line_vi(input logic [LINE_W-1:0] line);
    return line[LINE_W-1:CHAN_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // CHANNEL STATE AND ENABLE
  kh_line_state_e b_state;
  logic b_enable;
  kh_line_state_e b_launch_state;
  logic ctx_enable_wr;
  kh_line_state_e done_state;
  logic done_enable;
  logic done_apply;
  logic [LINE_W-1:0] done_line;
  kh_line_state_e resend_state;
  logic resend_enable;
  kh_line_state_e backlog_state;
  logic backlog_enable;
  logic x_enable;
  logic cmd_enable;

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
  logic b_cmd_live;  // command write of a live VI, merged into its command word
  logic b_enable_rise;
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
  kh_launch_word_t b_word;  // mailbox bit is not checked
  // verilator lint_on UNUSEDSIGNAL

  // REGISTER BUS STAGE C
  logic c_commit_r;
  logic c_pay_r;
  logic c_launch_r;
  logic c_launch_ok_r;
  logic c_direct_r;
  logic c_cmd_wr_r;
  logic c_clear_r;
  logic c_stat_rd_r;
  logic c_err_r;
  logic [LINE_W-1:0] c_line_r;
  logic [DATA_W-1:0] c_wdata_r;
  logic [STRB_W-1:0] c_wstrb_r;
  kh_line_state_e c_state_r;
  logic [CODE_W-1:0] c_code;
  logic c_code_used;
  logic [CODE_W-1:0] code_rd_data;
  logic code_corrected;
  logic code_uncorrectable;
  logic code_rd_valid;
  logic code_bad;
  logic pdid_bad;  // reported uncorrectable PDID
  logic [LINE_W-1:0] code_rd_line_r;

  logic [DATA_W-1:0] c_merged;
  logic [COUNT_W-1:0] c_count;
  logic c_queue;

  // PAYLOAD RAM
  logic ram_rd_en;
  logic [LINE_W-1:0] ram_rd_addr;
  logic [DATA_W-1:0] ram_rd_data;
  logic [DATA_W-1:0] line_data;
  logic pay_wr_en;
  logic fwd_hit_r;
  logic [DATA_W-1:0] fwd_data_r;

  // COMMAND WORDS
  logic cmd_rd_en;
  logic [LINE_W-1:0] cmd_rd_line;
  kh_cmd_word_t cmd_word;
  kh_cmd_word_t cmd_merged;
  logic [LINE_W-1:0] cmd_line;
  logic cmd_corrected;
  logic cmd_uncorrectable;
  logic cmd_count_used;  // status read of a channel that has launched
  logic cmd_used;
  logic cmd_bad;  // reported uncorrectable command word
  logic c_launch_bad;  // launch in stage C found its command word uncorrectable

  // ENGINE
  logic backlog_live;
  logic [LINE_W-1:0] backlog_line;
  logic resend_live;
  logic [LINE_W-1:0] resend_line;
  logic tag_avail;
  logic out_room;
  logic s0_backlog_read;
  logic s0_read;
  logic [LINE_W-1:0] s0_line;
  logic s1_valid;

  // DEADLINE
  logic dead_check;
  logic [LINE_W-1:0] dead_line;
  logic dead_expired;
  logic dead_corrected;
  logic dead_uncorrectable;
  kh_line_state_e dead_state;
  logic dead_enable;
  logic dead_used;
  logic dead_end;

  // PDID COPY
  logic pdid_ctx_read;
  logic pdid_rd_valid;
  logic [PDID_W-1:0] pdid_word;
  logic [VI_IDX_W-1:0] pdid_vi;
  logic pdid_merge;
  logic pdid_corrected;
  logic pdid_uncorrectable;
  // Four reads at most, so each count register holds three bits
  logic [2:0] ecc_corrected_r;
  logic [2:0] ecc_uncorrected_r;
  logic [7:0] ecc_ram_r;
  logic [ECC_INDEX_W-1:0] ecc_index_r;
  logic ecc_disable_r;

  // SEND STAGE
  logic x_valid;
  logic x_bad;  // uncorrectable PDID or command word, nothing is sent
  logic x_pdid_bad;
  logic x_resend;
  logic [LINE_W-1:0] x_line;
  logic [VI_IDX_W-1:0] x_vi;

  function automatic logic vi_live(input logic enable, input logic [VI_W-1:0] vi);
    return enable && !(i_teardown.valid && i_teardown.vi == vi);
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

  assign b_ongoing = b_state == LINE_ONGOING || b_state == LINE_QUEUED;
  assign b_err = (b_pay_wr || b_cmd_wr) && !b_priv_r && b_ongoing;
  assign b_commit = (b_pay_wr || b_cmd_wr) && !b_err;

  // A launch while the channel is ongoing (privileged writes only) or its VI is off is ignored
  assign b_word = b_wdata_r[LAUNCH_BYTE*8+:32];
  assign b_launch = b_cmd_wr && !b_err && &b_wstrb_r[LAUNCH_BYTE+:4] && !b_ongoing && vi_live(
      b_enable, b_vi_r
  );
  assign b_bad = b_word.size == '0 || b_word.size > 7'(BEAT_BYTES) ||
      32'(b_word.dst_vi) >= NUM_VI || b_word.dst_node == NODE_NONE;
  assign b_launch_ok = b_launch && !b_bad;

  // Command words of a disabled VI are not written, because ENABLE rising sets them to zero
  assign b_cmd_live = b_cmd_wr && !b_err && vi_live(b_enable, b_vi_r);
  assign ctx_enable_wr = b_ctx_wr && b_wstrb_r[0];
  assign b_enable_rise = ctx_enable_wr && b_wdata_r[0] && !b_enable;

  // A launch goes straight to the send stage whenever the queues have room, even past a backlog,
  // because the backlog gets the read port only between register requests.
  assign b_direct = b_launch_ok && tag_avail && out_room;

  // ---------------------------------------------------------------------------
  // STAGE C: MERGE, WRITE BACK, RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_commit_r    <= 1'b0;
      c_launch_r    <= 1'b0;
      c_launch_ok_r <= 1'b0;
      c_direct_r    <= 1'b0;
      c_cmd_wr_r    <= 1'b0;
      c_clear_r     <= 1'b0;
      c_stat_rd_r   <= 1'b0;
      c_err_r       <= 1'b0;
    end else begin
      c_commit_r    <= b_commit;
      c_launch_r    <= b_launch;
      c_launch_ok_r <= b_launch_ok;
      c_direct_r    <= b_direct;
      c_cmd_wr_r    <= b_cmd_live;
      c_clear_r     <= b_enable_rise;
      c_stat_rd_r   <= b_stat_rd;
      c_err_r       <= b_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_pay_r   <= b_pay_wr;
      c_line_r  <= b_line_r;
      c_wdata_r <= b_wdata_r;
      c_wstrb_r <= b_wstrb_r;
      c_state_r <= b_state;
    end
  end

  // The launch count reads as zero in IDLE and when its word is uncorrectable
  assign c_count = c_state_r == LINE_IDLE || cmd_uncorrectable ? '0 : cmd_word.count;

  always_comb begin
    c_merged = line_data;
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      if (c_wstrb_r[byte_index]) begin
        c_merged[byte_index*8+:8] = c_wdata_r[byte_index*8+:8];
      end
    end
  end

  // Launches that could not go straight out wait in the backlog
  assign c_launch_bad = c_launch_ok_r && cmd_uncorrectable;
  assign c_queue = c_launch_ok_r && !c_direct_r && !cmd_uncorrectable;

  // Status
  assign c_code_used = c_stat_rd_r &&
      (c_state_r == LINE_ACKED || c_state_r == LINE_NACKED || c_state_r == LINE_TIMEOUT);

  always_comb begin
    c_code = '0;
    if (c_state_r == LINE_BAD_DESC) begin
      c_code = CODE_W'(ST_BAD_DESC);
    end else if (c_state_r == LINE_ECC) begin
      c_code = CODE_W'(ST_ECC);
    end else if (c_code_used) begin
      c_code = code_uncorrectable ? CODE_W'(ST_ECC) : code_rd_data;
    end
  end

  always_comb begin
    o_rb_rsp = '0;
    o_rb_rsp.err = c_err_r;
    if (c_stat_rd_r) begin
      case (c_state_r)
        LINE_QUEUED: o_rb_rsp.rdata[2:0] = CH_ONGOING;
        LINE_BAD_DESC, LINE_ECC: o_rb_rsp.rdata[2:0] = CH_NACKED;
        default: o_rb_rsp.rdata[2:0] = c_state_r;
      endcase
      o_rb_rsp.rdata[15:8]  = 8'(c_code);
      o_rb_rsp.rdata[31:16] = c_count;
    end
  end

  // ---------------------------------------------------------------------------
  // COMPLETION CODES
  // Only a completion writes this RAM, and a line is read for its code only in a state that a
  // completion entered, so the word is always whole when used and no written bits are kept. A
  // status read in the cycle of the completion sees the old state and ignores the old code.
  assign done_line  = {VI_IDX_W'(i_done.vi), i_done.chan};
  assign done_apply = i_done_valid && done_enable && done_state == LINE_ONGOING;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_LINE),
      .DATA_W (CODE_W),
      .OUT_REG(1'b0)
  ) u_code (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (done_apply),
      .i_wr_addr          (done_line),
      .i_wr_data          (CODE_W'(i_done.code)),
      .i_rd_en            (b_stat_rd),
      .i_rd_addr          (b_line_r),
      .o_rd_valid         (code_rd_valid),
      .o_rd_data          (code_rd_data),
      .o_err_corrected    (code_corrected),
      .o_err_uncorrectable(code_uncorrectable)
  );

  always_ff @(posedge i_clk) begin
    if (b_stat_rd) begin
      code_rd_line_r <= b_line_r;
    end
  end

  // ---------------------------------------------------------------------------
  // PAYLOAD RAM
  // The macros have no write mask, so every payload write is read-modify-write: the line is read
  // in stage B and merged with the strobes in stage C. A command write reads the line for a
  // direct launch. The read port is shared with the send engine.
  assign ram_rd_en   = b_read || s0_read;
  assign ram_rd_addr = b_read ? b_line_r : s0_line;
  assign pay_wr_en   = c_commit_r && c_pay_r;

  kh_ram_1r1w #(
      .DEPTH(NUM_LINE),
      .WIDTH(DATA_W)
  ) u_line_ram (
      .i_clk    (i_clk),
      .i_wr_en  (pay_wr_en),
      .i_wr_addr(c_line_r),
      .i_wr_data(c_merged),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // The RAM returns old data when a line is read and written in one cycle, so forward the write.
  // The compare takes the address before its multiplexer, whose output carries the tile load.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_hit_r <= 1'b0;
    end else begin
      fwd_hit_r <= pay_wr_en && (b_read ? c_line_r == b_line_r : s0_read && c_line_r == s0_line);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pay_wr_en) begin
      fwd_data_r <= c_merged;
    end
  end

  assign line_data   = fwd_hit_r ? fwd_data_r : ram_rd_data;

  // ---------------------------------------------------------------------------
  // COMMAND WORDS
  // Stage B reads the word for a command write of a live VI and for a status read, and the
  // engine reads it with the payload. Only stage C and ENABLE rising write it, except that the
  // engine zeroes a word that it finds uncorrectable. The engine never reads in a cycle whose
  // stage B beat writes in stage C, so the three writers never meet. The address is selected
  // apart from the payload address, so the two tile loads sit on separate nets.
  assign cmd_rd_en   = b_cmd_live || b_stat_rd || s0_read;
  assign cmd_rd_line = b_cmd_wr || b_stat_rd ? b_line_r : s0_line;

  kh_pkt_cmd #(
      .NUM_VI(NUM_VI)
  ) u_cmd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_valid      (cmd_rd_en),
      .i_rd_line       (cmd_rd_line),
      .i_rd_repair     (s0_read),
      .o_word          (cmd_word),
      .o_line          (cmd_line),
      .o_corrected     (cmd_corrected),
      .o_uncorrectable (cmd_uncorrectable),
      .i_wr_valid      (c_cmd_wr_r),
      .i_wr_launch     (c_launch_r),
      .i_wr_idle       (c_state_r == LINE_IDLE),
      .i_wr_va_strb    (c_wstrb_r[VA_BYTES-1:0]),
      .i_wr_va         (c_wdata_r[VA_W-1:0]),
      .i_wr_launch_strb(c_wstrb_r[LAUNCH_BYTE+:LAUNCH_BYTES]),
      .i_wr_launch_word(c_wdata_r[LAUNCH_BYTE*8+:32]),
      .o_merged        (cmd_merged),
      .i_clear_valid   (c_clear_r),
      .i_clear_vi      (line_vi(c_line_r))
  );

  // ---------------------------------------------------------------------------
  // RESEND INTAKE
  // Every resend is taken in the cycle kh_rel offers it and stamped with that cycle, which kh_net
  // uses for the copy age bound. The queue holds as many resends as kh_rel lets out at once, 24,
  // so it never refuses one.
  localparam int unsigned RESEND_DEPTH = 24;

  typedef struct packed {
    kh_resend_t            resend;
    logic [REQ_TIME_W-1:0] time_stamp;
  } resend_entry_t;

  logic          rs_valid;
  logic          rs_ready;
  resend_entry_t rs_entry;
  resend_entry_t rs_in;

  assign rs_in = '{resend: i_resend, time_stamp: i_time[REQ_TIME_W-1:0]};

  kh_fifo #(
      .WIDTH($bits(resend_entry_t)),
      .DEPTH(RESEND_DEPTH)
  ) u_resend_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_resend_valid),
      .o_ready(o_resend_ready),
      .i_data (rs_in),
      .o_valid(rs_valid),
      .i_ready(rs_ready),
      .o_data (rs_entry),
      // verilator lint_off PINCONNECTEMPTY
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // SEND ENGINE
  // Liveness of the resend and the backlog head
  assign resend_live = vi_live(
      resend_enable, rs_entry.resend.owner.slot
  ) && resend_state == LINE_ONGOING;
  assign backlog_live = backlog_state == LINE_QUEUED && vi_live(
      backlog_enable, VI_W'(line_vi(backlog_line))
  );

  kh_pkt_engine #(
      .NUM_VI(NUM_VI)
  ) u_engine (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_teardown_valid  (i_teardown.valid),
      .o_reg_hold        (o_rb_hold),
      .i_reg_read        (b_read),
      .i_ctx_read        (pdid_ctx_read),
      .i_enable_rise     (b_enable_rise),
      .i_direct          (b_direct),
      .o_tag_avail       (tag_avail),
      .o_out_room        (out_room),
      .i_direct_send     (c_direct_r),
      .i_queue           (c_queue),
      .i_line            (c_line_r),
      .o_read            (s0_read),
      .o_backlog_read    (s0_backlog_read),
      .o_read_line       (s0_line),
      .o_read_stage_valid(s1_valid),
      .o_resend_line     (resend_line),
      .i_resend_live     (resend_live),
      .o_backlog_line    (backlog_line),
      .i_backlog_live    (backlog_live),
      .i_line_data       (line_data),
      .i_cmd_word        (cmd_word),
      .i_cmd_merged      (cmd_merged),
      .i_cmd_bad         (cmd_uncorrectable),
      .i_pdid            (pdid_word),
      .i_pdid_bad        (pdid_uncorrectable),
      .o_send_valid      (x_valid),
      .o_send_bad        (x_bad),
      .o_send_resend     (x_resend),
      .o_send_line       (x_line),
      .o_send_vi         (x_vi),
      .i_tag_valid       (i_tag_valid),
      .o_tag_ready       (o_tag_ready),
      .i_tag             (i_tag),
      .i_resend_valid    (rs_valid),
      .o_resend_ready    (rs_ready),
      .i_resend          (rs_entry.resend),
      .i_resend_time     (rs_entry.time_stamp),
      .o_cancel_valid    (o_cancel_valid),
      .i_cancel_ready    (i_cancel_ready),
      .o_cancel          (o_cancel),
      .o_desc_valid      (o_desc_valid),
      .i_desc_ready      (i_desc_ready),
      .o_desc            (o_desc),
      .o_data_valid      (o_data_valid),
      .i_data_ready      (i_data_ready),
      .o_data            (o_data),
      .o_td_busy         (o_td_busy)
  );

  assign x_pdid_bad = x_valid && pdid_uncorrectable;

  // ---------------------------------------------------------------------------
  // PDID COPY
  // Read in stage B for a direct launch and in the engine's read cycle otherwise, so the word
  // is ready in the send stage.
  assign pdid_rd_valid = b_direct || s0_read;

  kh_pkt_pdid #(
      .NUM_VI(NUM_VI)
  ) u_pdid (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx_valid    (b_ctx_wr),
      .i_ctx_vi       (VI_IDX_W'(b_vi_r)),
      .i_ctx_strb     (b_wstrb_r[3:2]),
      .i_ctx_pdid     (b_wdata_r[31:16]),
      .o_ctx_read     (pdid_ctx_read),
      .i_rd_valid     (pdid_rd_valid),
      .i_rd_vi        (b_direct ? VI_IDX_W'(b_vi_r) : line_vi(s0_line)),
      .o_pdid         (pdid_word),
      .o_vi           (pdid_vi),
      .o_merge        (pdid_merge),
      .o_corrected    (pdid_corrected),
      .o_uncorrectable(pdid_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // DEADLINE
  // A channel is stamped when it becomes ONGOING. A launch reads in stage B and the backlog only
  // in cycles that stage B leaves free, so the two stamps never meet.
  kh_pkt_dead #(
      .NUM_VI(NUM_VI)
  ) u_dead (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tick           (i_time[TIME_W-1:TICK_SHIFT]),
      .i_deadline       (i_cfg.op_deadline),
      .i_stamp_valid    ((b_launch && b_launch_state == LINE_ONGOING) || s0_backlog_read),
      .i_stamp_line     (s0_backlog_read ? s0_line : b_line_r),
      .o_check_valid    (dead_check),
      .o_check_line     (dead_line),
      .o_check_expired  (dead_expired),
      .o_check_corrected(dead_corrected),
      .o_check_bad      (dead_uncorrectable),
      .i_check_used     (dead_used)
  );

  // A completion of the same line in the same cycle wins, and the deadline is dropped
  assign dead_used = dead_check && dead_state == LINE_ONGOING && vi_live(
      dead_enable, VI_W'(line_vi(dead_line))
  );
  assign dead_end = dead_used && dead_expired && !(done_apply && done_line == dead_line);

  // ---------------------------------------------------------------------------
  // CHANNEL STATE AND ENABLE
  // A teardown leaves the backlog entries of its VI in the FIFO, and they are dropped at their
  // turn because the VI is no longer live. A bad PDID in the send stage stops the VI as a
  // teardown does, while a bad command word ends only its own launch.
  assign b_launch_state = b_bad ? LINE_BAD_DESC : (b_direct ? LINE_ONGOING : LINE_QUEUED);

  kh_pkt_state #(
      .NUM_VI(NUM_VI)
  ) u_state (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reg_line      (b_line_r),
      .o_reg_state     (b_state),
      .o_reg_enable    (b_enable),
      .i_launch        (b_launch),
      .i_launch_state  (b_launch_state),
      .i_ctx_write     (ctx_enable_wr),
      .i_ctx_enable    (b_wdata_r[0]),
      .i_ctx_rise      (b_enable_rise),
      .i_done_line     (done_line),
      .o_done_state    (done_state),
      .o_done_enable   (done_enable),
      .i_done_apply    (done_apply),
      .i_done_state    (kh_line_state_e'(i_done.state)),
      .i_resend_line   (resend_line),
      .o_resend_state  (resend_state),
      .o_resend_enable (resend_enable),
      .i_backlog_line  (backlog_line),
      .o_backlog_state (backlog_state),
      .o_backlog_enable(backlog_enable),
      .i_backlog_launch(s0_backlog_read),
      .i_c_line        (c_line_r),
      .i_c_ecc         (c_launch_bad),
      .i_c_queue       (c_queue),
      .i_send_line     (x_line),
      .o_send_enable   (x_enable),
      .i_send_ecc      (x_bad && !x_resend),
      .i_send_disable  (x_pdid_bad),
      .i_cmd_vi        (line_vi(cmd_line)),
      .o_cmd_enable    (cmd_enable),
      .i_dead_line     (dead_line),
      .o_dead_state    (dead_state),
      .o_dead_enable   (dead_enable),
      .i_dead          (dead_end),
      .i_teardown      (i_teardown)
  );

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
  // ECC REPORT
  // Every PDID read is used, by the send stage or by a byte merge, and a code read counts when
  // the status shows it. A command word read counts for a write, a send and a status read of a
  // channel that has launched. An uncorrectable word found by a launch, resend or command write
  // of a VI that is no longer live ends that event quietly, because the VI is being torn down.
  // A launch time counts when its channel is ONGOING on a live VI. Log priority is PDID, command
  // word, code, launch time.
  assign pdid_bad = pdid_uncorrectable && (pdid_merge || vi_live(x_enable, VI_W'(x_vi)));
  assign code_bad = c_code_used && code_uncorrectable;
  assign cmd_count_used = c_stat_rd_r && c_state_r != LINE_IDLE;
  assign cmd_used = cmd_count_used || c_cmd_wr_r || s1_valid;
  assign cmd_bad = cmd_uncorrectable && (cmd_count_used || ((c_cmd_wr_r || s1_valid) && vi_live(
      cmd_enable, VI_W'(line_vi(cmd_line))
  )));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corrected_r   <= '0;
      ecc_uncorrected_r <= '0;
      ecc_ram_r         <= '0;
      ecc_index_r       <= '0;
      ecc_disable_r     <= 1'b0;
    end else begin
      ecc_corrected_r <= 3'(pdid_corrected) + 3'(c_code_used && code_corrected) +
          3'(cmd_used && cmd_corrected) + 3'(dead_used && dead_corrected);
      ecc_uncorrected_r <= 3'(pdid_bad) + 3'(code_bad) + 3'(cmd_bad) +
          3'(dead_used && dead_uncorrectable);
      if (pdid_bad) begin
        ecc_ram_r   <= ECC_RAM_PKT_CTX;
        ecc_index_r <= ECC_INDEX_W'(pdid_vi);
      end else if (cmd_bad) begin
        ecc_ram_r   <= ECC_RAM_PKT_CMD;
        ecc_index_r <= ECC_INDEX_W'(cmd_line);
      end else if (code_bad) begin
        ecc_ram_r   <= ECC_RAM_PKT_CODE;
        ecc_index_r <= ECC_INDEX_W'(code_rd_line_r);
      end else if (dead_used && dead_uncorrectable) begin
        ecc_ram_r   <= ECC_RAM_PKT_TIME;
        ecc_index_r <= ECC_INDEX_W'(dead_line);
      end else begin
        ecc_ram_r   <= '0;
        ecc_index_r <= '0;
      end
      ecc_disable_r <= pdid_bad && !pdid_merge;
    end
  end

  always_comb begin
    o_ecc             = '0;
    o_ecc.corrected   = ECC_CNT_W'(ecc_corrected_r);
    o_ecc.uncorrected = ECC_CNT_W'(ecc_uncorrected_r);
    o_ecc.ram         = ecc_ram_r;
    o_ecc.index       = ecc_index_r;
    o_ecc.disable_vi  = ecc_disable_r;
  end

  // ASSERTIONS
  a_code_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_stat_rd_r |-> code_rd_valid);
  a_pdid_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(x_valid && pdid_merge));
  a_pdid_same_vi :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid |-> pdid_vi == x_vi);
  a_cmd_same_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid |-> cmd_line == x_line);
  a_one_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(s0_backlog_read && b_launch && b_launch_state == LINE_ONGOING));
  a_cmd_read_for_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_cmd_wr_r |-> cmd_line == c_line_r);

endmodule
