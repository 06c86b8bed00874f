// Global registers and context line read-back, answering on the register bus.
module kh_host_regs
  import kh_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI,
    parameter int unsigned NUM_TRACK = LARGE_NUM_TRACK,
    parameter int unsigned NUM_PATH = LARGE_NUM_PATH,
    parameter int unsigned NUM_DEDUP = LARGE_NUM_DEDUP
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  kh_rb_req_t               i_rb_req,
    output kh_rb_rsp_t               o_rb_rsp,
    input  logic        [NUM_VI-1:0] i_enable,
    input  logic        [      15:0] i_path_status,
    input  logic                     i_mbx_quiet,
    input  logic                     i_td_busy,
    input  logic        [TIME_W-1:0] i_time,
    output kh_cfg_t                  o_cfg,
    output kh_ecc_rpt_t              o_ecc
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);
  localparam int unsigned CTX_WORDS = 5;
  localparam int unsigned CTX_BITS = CTX_WORDS * 64;
  localparam int unsigned CTX_BYTES = CTX_WORDS * 8;
  localparam int unsigned WORDS_PER_LINE = 8;

  // Writable bits of the context words, the rest reads zero
  localparam logic [CTX_BITS-1:0] CTX_FIELDS = {
    64'h0000_FFFF_FFFF_FFE0,  // CTX_CQ_BASE
    64'h0000_FFFF_FFFF_FFC0,  // CTX_MBX_BASE
    64'h0000_0000_001F_1F1F,  // CTX_SIZES
    64'h0000_FFFF_FFFF_FFC0,  // CTX_DESC_BASE
    64'h0000_FFFF_FFFF_0001  // CTX_CTRL
  };

  localparam logic [63:0] BUILD_WORD = {
    8'd0, 16'(NUM_DEDUP), 8'(NUM_PATH), 16'(NUM_TRACK), 16'(NUM_VI)
  };

  // Widest context word or global register in each 64-bit slot of a line, BUILD aside.
  // The bits above read zero and get no flop, and BUILD is a constant ORed in after the
  // answer register.
  localparam int unsigned SLOT_W[WORDS_PER_LINE] = '{48, 48, 31, 48, 48, 16, 32, 24};

  function automatic logic [DATA_W-1:0] slot_mask();
    logic [DATA_W-1:0] mask = '0;
    for (int slot = 0; slot < WORDS_PER_LINE; slot++) begin
      mask[slot*64+:64] = (64'd1 << SLOT_W[slot]) - 64'd1;
    end
    return mask;
  endfunction

  localparam logic [DATA_W-1:0] SLOT_MASK = slot_mask();

  // STAGE ONE
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rb_req_t req_r;  // privilege and channel are already checked at decode
  /* verilator lint_on UNUSEDSIGNAL */
  logic ctx_access;
  logic ctx_whole;
  logic ctx_read_en;
  logic ctx_read_r;
  logic ctx_corrected;
  logic ctx_bad;
  logic ctx_used;
  logic ctx_error;
  logic [VI_IDX_W-1:0] ctx_index;
  logic [VI_IDX_W-1:0] ctx_index_r;
  logic [CTX_BITS-1:0] ram_data;
  logic [CTX_BITS-1:0] ctx_base;
  logic [CTX_BITS-1:0] ctx_merged;
  logic [CTX_BITS-1:0] ctx_strobe_bits;
  logic ctx_write;
  logic [NUM_VI-1:0] written_r;  // line holds data written since reset
  logic bypass_valid_r;
  logic [VI_IDX_W-1:0] bypass_index_r;
  logic [CTX_BITS-1:0] bypass_data_r;

  kh_cfg_t cfg_r;
  kh_cfg_t cfg_nxt;
  logic [NUM_GLOBAL_WORDS-1:0][63:0] global_words;
  logic [DATA_W-1:0] global_line;
  logic [DATA_W-1:0] ctx_line;

  // A write of every byte of the line is blind, so a bad word cannot block a rewrite
  assign ctx_access  = i_rb_req.valid && i_rb_req.region == RB_CONTEXT;
  assign ctx_whole   = i_rb_req.write && (&i_rb_req.wstrb[CTX_BYTES-1:0]);
  assign ctx_index   = VI_IDX_W'(i_rb_req.vi);
  assign ctx_read_en = ctx_access && !ctx_whole;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r.valid <= 1'b0;
    end else begin
      req_r.valid <= i_rb_req.valid
          && (i_rb_req.region == RB_CONTEXT || i_rb_req.region == RB_GLOBAL);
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
    ctx_index_r  <= ctx_index;
  end

  // CONTEXT LINES
  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (CTX_BITS),
      .OUT_REG(1'b0)
  ) u_ctx_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (ctx_write),
      .i_wr_addr          (ctx_index_r),
      .i_wr_data          (ctx_merged),
      .i_rd_en            (ctx_read_en),
      .i_rd_addr          (ctx_index),
      .o_rd_valid         (ctx_read_r),
      .o_rd_data          (ram_data),
      .o_err_corrected    (ctx_corrected),
      .o_err_uncorrectable(ctx_bad)
  );

  // The RAM returns old data when the line was written in the read cycle, so
  // the write of the previous beat is forwarded here. An unwritten line and an
  // uncorrectable one merge as zero, and a miscorrected word still sets no bit outside
  // the fields.
  assign ctx_used = ctx_read_r && written_r[ctx_index_r]
      && !(bypass_valid_r && bypass_index_r == ctx_index_r);
  assign ctx_error = ctx_used && ctx_bad;

  always_comb begin
    if (bypass_valid_r && bypass_index_r == ctx_index_r) begin
      ctx_base = bypass_data_r;
    end else if (!written_r[ctx_index_r] || ctx_bad || !ctx_read_r) begin
      ctx_base = '0;
    end else begin
      ctx_base = ram_data & CTX_FIELDS;
    end
  end

  always_comb begin
    for (int byte_index = 0; byte_index < CTX_BYTES; byte_index++) begin
      ctx_strobe_bits[byte_index*8+:8] = {8{req_r.wstrb[byte_index]}};
    end
  end

  assign ctx_write = req_r.valid && req_r.region == RB_CONTEXT && req_r.write;
  assign ctx_merged = (ctx_base & ~(ctx_strobe_bits & CTX_FIELDS))
      | (req_r.wdata[CTX_BITS-1:0] & ctx_strobe_bits & CTX_FIELDS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r      <= '0;
      bypass_valid_r <= 1'b0;
    end else begin
      bypass_valid_r <= ctx_write;
      if (ctx_write) begin
        written_r[ctx_index_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctx_write) begin
      bypass_index_r <= ctx_index_r;
      bypass_data_r  <= ctx_merged;
    end
  end

  // ENABLE lives in flops because a teardown clears it without a bus write
  always_comb begin
    ctx_line = '0;
    ctx_line[CTX_BITS-1:0] = ctx_base;
    ctx_line[0] = i_enable[ctx_index_r];
  end

  // GLOBAL REGISTERS
  always_comb begin
    global_words = '0;
    global_words[G_NODE_ID][NODE_W-1:0] = cfg_r.node_id;
    global_words[G_INCARNATION][INC_W-1:0] = cfg_r.incarnation;
    global_words[G_TIMEOUT][23:0] = cfg_r.timeout;
    global_words[G_BACKOFF_BASE][23:0] = cfg_r.backoff_base;
    global_words[G_BACKOFF_MAX][3:0] = cfg_r.backoff_max;
    global_words[G_RETRY_LIMIT][3:0] = cfg_r.retry_limit;
    global_words[G_LIFETIME][TIME_W-1:0] = cfg_r.lifetime;
    global_words[G_FABRIC_LAT][23:0] = cfg_r.fabric_lat;
    global_words[G_RX_HOLD][23:0] = cfg_r.rx_hold;
    global_words[G_READ_TIMEOUT][TIME_W-1:0] = cfg_r.read_timeout;
    global_words[G_PATH_FAIL_CNT][7:0] = cfg_r.path_fail_cnt;
    global_words[G_PATH_HOLDDOWN][23:0] = cfg_r.path_holddown;
    global_words[G_PATH_ENABLE][15:0] = cfg_r.path_enable;
    global_words[G_PATH_STATUS][15:0] = i_path_status;
    global_words[G_STATUS][1:0] = {i_td_busy, i_mbx_quiet};
    global_words[G_TIME][TIME_W-1:0] = i_time;
    global_words[G_DRAIN][23:0] = cfg_r.drain;
    global_words[G_OP_DEADLINE][DEADLINE_W-1:0] = cfg_r.op_deadline;
  end

  always_comb begin
    global_line = '0;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      if (int'(req_r.line) * WORDS_PER_LINE + word < NUM_GLOBAL_WORDS) begin
        global_line[word*64+:64] = global_words[int'(req_r.line)*WORDS_PER_LINE+word];
      end
    end
  end

  // Merge the written bytes of one word into its old value
  function automatic logic [63:0] merge_word(input logic [63:0] old_word, input kh_global_e name);
    logic [63:0] result;
    int word;
    int slot;
    word   = int'(name);
    result = old_word;
    slot   = word % WORDS_PER_LINE;
    if (int'(req_r.line) == word / WORDS_PER_LINE) begin
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        if (req_r.wstrb[slot*8+byte_index]) begin
          result[byte_index*8+:8] = req_r.wdata[slot*64+byte_index*8+:8];
        end
      end
    end
    return result;
  endfunction

  function automatic logic word_touched(input kh_global_e name);
    int word;
    word = int'(name);
    return int'(req_r.line) == word / WORDS_PER_LINE && |req_r.wstrb[(word%WORDS_PER_LINE)*8+:8];
  endfunction

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    logic [63:0] value;  // fields are narrower than their words
    /* verilator lint_on UNUSEDSIGNAL */
    value   = '0;
    cfg_nxt = cfg_r;
    if (req_r.valid && req_r.region == RB_GLOBAL && req_r.write) begin
      value = merge_word(global_words[G_NODE_ID], G_NODE_ID);
      cfg_nxt.node_id = value[NODE_W-1:0];
      value = merge_word(global_words[G_INCARNATION], G_INCARNATION);
      cfg_nxt.incarnation = value[INC_W-1:0];
      value = merge_word(global_words[G_TIMEOUT], G_TIMEOUT);
      cfg_nxt.timeout = value[23:0];
      value = merge_word(global_words[G_BACKOFF_BASE], G_BACKOFF_BASE);
      cfg_nxt.backoff_base = value[23:0];
      value = merge_word(global_words[G_BACKOFF_MAX], G_BACKOFF_MAX);
      cfg_nxt.backoff_max = value[3:0];
      value = merge_word(global_words[G_RETRY_LIMIT], G_RETRY_LIMIT);
      cfg_nxt.retry_limit = value[3:0];
      value = merge_word(global_words[G_LIFETIME], G_LIFETIME);
      cfg_nxt.lifetime = value[TIME_W-1:0];
      value = merge_word(global_words[G_FABRIC_LAT], G_FABRIC_LAT);
      cfg_nxt.fabric_lat = value[23:0];
      value = merge_word(global_words[G_RX_HOLD], G_RX_HOLD);
      cfg_nxt.rx_hold = value[23:0];
      value = merge_word(global_words[G_READ_TIMEOUT], G_READ_TIMEOUT);
      cfg_nxt.read_timeout = value[TIME_W-1:0];
      value = merge_word(global_words[G_PATH_FAIL_CNT], G_PATH_FAIL_CNT);
      cfg_nxt.path_fail_cnt = value[7:0];
      value = merge_word(global_words[G_PATH_HOLDDOWN], G_PATH_HOLDDOWN);
      cfg_nxt.path_holddown = value[23:0];
      value = merge_word(global_words[G_PATH_ENABLE], G_PATH_ENABLE);
      cfg_nxt.path_enable = value[15:0];
      value = merge_word(global_words[G_DRAIN], G_DRAIN);
      cfg_nxt.drain = value[23:0];
      value = merge_word(global_words[G_OP_DEADLINE], G_OP_DEADLINE);
      cfg_nxt.op_deadline = value[DEADLINE_W-1:0];
      if (word_touched(G_LIFETIME)) begin
        cfg_nxt.lifetime_written = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '{
          node_id: '0,
          incarnation: '0,
          timeout: 24'd16384,
          backoff_base: 24'd4096,
          backoff_max: 4'd4,
          retry_limit: 4'd8,
          lifetime: 32'd1048576,
          fabric_lat: 24'd4096,
          rx_hold: 24'd2048,
          read_timeout: 32'd4194304,
          path_fail_cnt: 8'd4,
          path_holddown: 24'd65536,
          path_enable: 16'((32'd1 << NUM_PATH) - 32'd1),
          drain: 24'd20480,
          op_deadline: 31'd33554432,
          lifetime_written: 1'b0
      };
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  assign o_cfg = cfg_r;

  // ANSWER
  // A context read that meets an uncorrectable word answers err with zero data.
  logic              rsp_err_r;
  logic              rsp_build_r;
  logic [DATA_W-1:0] rsp_line;
  logic              rsp_read;

  assign rsp_read = req_r.valid && !req_r.write;

  always_comb begin
    rsp_line = '0;
    if (rsp_read && req_r.region == RB_CONTEXT) begin
      rsp_line = ctx_error ? '0 : ctx_line;
    end else if (rsp_read) begin
      rsp_line = global_line;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_err_r   <= 1'b0;
      rsp_build_r <= 1'b0;
    end else begin
      rsp_err_r <= rsp_read && req_r.region == RB_CONTEXT && ctx_error;
      rsp_build_r <= rsp_read && req_r.region == RB_GLOBAL
          && int'(req_r.line) == int'(G_BUILD) / WORDS_PER_LINE;
    end
  end

  for (genvar slot = 0; slot < WORDS_PER_LINE; slot++) begin : g_slot
    logic [SLOT_W[slot]-1:0] data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        data_r <= '0;
      end else begin
        data_r <= rsp_line[slot*64+:SLOT_W[slot]];
      end
    end

    if (slot == int'(G_BUILD) % WORDS_PER_LINE) begin : g_build
      assign o_rb_rsp.rdata[slot*64+:64] = 64'(data_r) | (rsp_build_r ? BUILD_WORD : '0);
    end else begin : g_plain
      assign o_rb_rsp.rdata[slot*64+:64] = 64'(data_r);
    end
  end

  assign o_rb_rsp.err = rsp_err_r;

  // ECC REPORT
  // One context read per cycle, and the RAM code is a constant added after the register
  logic                ecc_corrected_r;
  logic                ecc_bad_r;
  logic [VI_IDX_W-1:0] ecc_index_r;
  logic                ecc_disable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corrected_r <= 1'b0;
      ecc_bad_r       <= 1'b0;
      ecc_index_r     <= '0;
      ecc_disable_r   <= 1'b0;
    end else begin
      ecc_corrected_r <= ctx_used && ctx_corrected;
      ecc_bad_r       <= ctx_error;
      ecc_index_r     <= ctx_error ? ctx_index_r : '0;
      ecc_disable_r   <= ctx_error && i_enable[ctx_index_r];
    end
  end

  always_comb begin
    o_ecc = '0;
    o_ecc.corrected = ECC_CNT_W'(ecc_corrected_r);
    o_ecc.uncorrected = ECC_CNT_W'(ecc_bad_r);
    o_ecc.ram = ecc_bad_r ? ECC_RAM_HOST_CTX : '0;
    o_ecc.index = ECC_INDEX_W'(ecc_index_r);
    o_ecc.disable_vi = ecc_disable_r;
  end

  // ASSERTIONS
  a_ctx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctx_access |-> 32'(i_rb_req.vi) < NUM_VI);

  a_slot_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rsp_line & ~SLOT_MASK) == '0);

  a_global_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r.valid && req_r.region == RB_GLOBAL |-> 32'(req_r.line) * WORDS_PER_LINE < NUM_GLOBAL_WORDS);

endmodule
