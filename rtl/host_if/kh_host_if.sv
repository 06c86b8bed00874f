// Host AXI4 slave, access rules and register bus driver.
module kh_host_if
  import kh_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI,
    parameter int unsigned NUM_TRACK = LARGE_NUM_TRACK,
    parameter int unsigned NUM_PATH = LARGE_NUM_PATH,
    parameter int unsigned NUM_DEDUP = LARGE_NUM_DEDUP
) (
    input logic i_clk,
    input logic i_rst_n,

    // HOST AXI4 SLAVE
    input  logic                   i_s_awvalid,
    output logic                   o_s_awready,
    input  logic [  HOST_ID_W-1:0] i_s_awid,
    input  logic [HOST_ADDR_W-1:0] i_s_awaddr,
    input  logic [            7:0] i_s_awlen,
    input  logic [            2:0] i_s_awsize,
    input  logic [            1:0] i_s_awburst,
    input  logic [            2:0] i_s_awprot,
    input  logic                   i_s_wvalid,
    output logic                   o_s_wready,
    input  logic [     DATA_W-1:0] i_s_wdata,
    input  logic [     STRB_W-1:0] i_s_wstrb,
    input  logic                   i_s_wlast,
    output logic                   o_s_bvalid,
    input  logic                   i_s_bready,
    output logic [  HOST_ID_W-1:0] o_s_bid,
    output logic [            1:0] o_s_bresp,
    input  logic                   i_s_arvalid,
    output logic                   o_s_arready,
    input  logic [  HOST_ID_W-1:0] i_s_arid,
    input  logic [HOST_ADDR_W-1:0] i_s_araddr,
    input  logic [            7:0] i_s_arlen,
    input  logic [            2:0] i_s_arsize,
    input  logic [            1:0] i_s_arburst,
    input  logic [            2:0] i_s_arprot,
    output logic                   o_s_rvalid,
    input  logic                   i_s_rready,
    output logic [  HOST_ID_W-1:0] o_s_rid,
    output logic [     DATA_W-1:0] o_s_rdata,
    output logic [            1:0] o_s_rresp,
    output logic                   o_s_rlast,

    // REGISTER BUS
    output kh_rb_req_t o_rb_req,
    input  kh_rb_rsp_t i_rb_rsp,
    input  logic       i_rb_hold, // take no beat in this cycle

    // CONFIGURATION AND STATUS
    output kh_cfg_t                   o_cfg,
    output logic         [TIME_W-1:0] o_time,
    input  kh_td_state_t              i_td_state,
    input  logic         [      15:0] i_path_status,
    input  logic                      i_mbx_quiet,
    // The cause of a teardown does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_teardown_t              i_teardown,
    /* verilator lint_on UNUSEDSIGNAL */

    // COUNTERS AND LOG
    output kh_ctr_vec_t o_ctr,
    output logic        o_log_valid,
    input  logic        i_log_ready,
    output kh_log_rec_t o_log,
    output logic        o_log_lost,

    // ECC REPORT
    output kh_ecc_rpt_t o_ecc
);

  localparam int unsigned QUEUE_DEPTH = 4;  // address requests waiting per direction
  localparam int unsigned B_DEPTH = 8;
  localparam int unsigned R_DEPTH = 8;  // covers the five-cycle beat pipeline at full rate
  localparam int unsigned LOG_DEPTH = 4;
  localparam int unsigned B_CNT_W = $clog2(B_DEPTH + 1);
  localparam int unsigned R_CNT_W = $clog2(R_DEPTH + 1);
  localparam int unsigned COUNTER_LINES = (NUM_COUNTERS * 8 + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int unsigned SIDE_STAGES = RB_LATENCY + 1;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Refusal reasons decided here, 5 and 9 come back from the owners
  typedef enum logic [3:0] {
    RSN_NONE        = 4'd0,
    RSN_PRIV_AREA   = 4'd1,
    RSN_VI_OFF      = 4'd2,
    RSN_NO_REG      = 4'd3,
    RSN_READ_ONLY   = 4'd4,
    RSN_ONGOING     = 4'd5,
    RSN_CTX_LOCKED  = 4'd6,
    RSN_TD_REFUSED  = 4'd7,
    RSN_LAUNCH_STRB = 4'd8,
    RSN_RING_RANGE  = 4'd9,
    RSN_ECC         = 4'd10
  } reason_e;

  // Privileged 4 KiB blocks, address bits 19:12
  localparam logic [7:0] BLK_CTX_LAST = 8'h03;
  localparam logic [7:0] BLK_GLOBAL = 8'h08;
  localparam logic [7:0] BLK_TEARDOWN = 8'h09;
  localparam logic [7:0] BLK_ERRLOG = 8'h0A;
  localparam logic [7:0] BLK_COUNTER = 8'h0B;

  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic                 last;
    logic [HOST_ID_W-1:0] id;
    reason_e              reason;
    kh_rb_region_e        region;
    logic [VI_W-1:0]      vi;
    logic [WINDOW_W-1:0]  addr;
  } side_t;

  typedef struct packed {
    logic [HOST_ID_W-1:0] id;
    logic [DATA_W-1:0]    data;
    logic [1:0]           resp;
    logic                 last;
  } rbeat_t;

  typedef struct packed {
    logic [HOST_ID_W-1:0] id;
    logic [1:0]           resp;
  } bresp_t;

  // BURSTS
  logic                 wr_beat_valid;
  logic [ WINDOW_W-1:0] wr_beat_addr;
  logic [HOST_ID_W-1:0] wr_beat_id;
  logic                 wr_beat_priv;
  logic                 wr_beat_last;
  logic                 wr_load;
  logic                 wr_take;
  logic                 rd_beat_valid;
  logic [ WINDOW_W-1:0] rd_beat_addr;
  logic [HOST_ID_W-1:0] rd_beat_id;
  logic                 rd_beat_priv;
  logic                 rd_beat_last;
  logic                 rd_take;
  logic [  B_CNT_W-1:0] b_reserved_r;
  logic [  R_CNT_W-1:0] r_reserved_r;
  logic                 b_room;
  logic                 r_room;

  logic [          1:0] arb_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          1:0] arb_grant;  // the write side reads its grant as not granted to reads
  logic                 arb_index;  // grant vector is enough for two requesters
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 arb_valid;

  kh_host_burst #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_wr_burst (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ax_valid  (i_s_awvalid),
      .o_ax_ready  (o_s_awready),
      .i_ax_id     (i_s_awid),
      .i_ax_addr   (i_s_awaddr),
      .i_ax_len    (i_s_awlen),
      .i_ax_size   (i_s_awsize),
      .i_ax_burst  (i_s_awburst),
      .i_ax_prot   (i_s_awprot),
      .i_load_allow(b_room),
      .o_load      (wr_load),
      .o_beat_valid(wr_beat_valid),
      .o_beat_addr (wr_beat_addr),
      .o_beat_id   (wr_beat_id),
      .o_beat_priv (wr_beat_priv),
      .o_beat_last (wr_beat_last),
      .i_beat_take (wr_take)
  );

  // Reads need no start credit, so the load strobe is left open
  /* verilator lint_off PINCONNECTEMPTY */
  kh_host_burst #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_rd_burst (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ax_valid  (i_s_arvalid),
      .o_ax_ready  (o_s_arready),
      .i_ax_id     (i_s_arid),
      .i_ax_addr   (i_s_araddr),
      .i_ax_len    (i_s_arlen),
      .i_ax_size   (i_s_arsize),
      .i_ax_burst  (i_s_arburst),
      .i_ax_prot   (i_s_arprot),
      .i_load_allow(1'b1),
      .o_load      (),
      .o_beat_valid(rd_beat_valid),
      .o_beat_addr (rd_beat_addr),
      .o_beat_id   (rd_beat_id),
      .o_beat_priv (rd_beat_priv),
      .o_beat_last (rd_beat_last),
      .i_beat_take (rd_take)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A write burst holds a B slot from its start, a read beat an R slot from its issue
  assign b_room = b_reserved_r != B_CNT_W'(B_DEPTH);
  assign r_room = r_reserved_r != R_CNT_W'(R_DEPTH);

  // BEAT ARBITRATION
  // A hold leaves the register bus free three cycles later, for packetizer work that waits
  // behind register accesses.
  assign arb_req[0] = wr_beat_valid && i_s_wvalid && !i_rb_hold;
  assign arb_req[1] = rd_beat_valid && r_room && !i_rb_hold;

  kh_rr_arb #(
      .N(2)
  ) u_beat_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (arb_req),
      .i_accept     (arb_valid),
      .o_grant      (arb_grant),
      .o_grant_index(arb_index),
      .o_valid      (arb_valid)
  );

  assign o_s_wready = wr_beat_valid && !arb_grant[1] && !i_rb_hold && i_rst_n;
  assign wr_take = o_s_wready && i_s_wvalid;
  assign rd_take = arb_grant[1];

  // DECODE STAGE
  logic                 d_valid_r;
  logic                 d_write_r;
  logic                 d_priv_r;
  logic                 d_last_r;
  logic [HOST_ID_W-1:0] d_id_r;
  logic [ WINDOW_W-1:0] d_addr_r;
  logic [   DATA_W-1:0] d_wdata_r;
  logic [   STRB_W-1:0] d_wstrb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= wr_take || rd_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_take) begin
      d_write_r <= 1'b1;
      d_priv_r  <= wr_beat_priv;
      d_last_r  <= wr_beat_last;
      d_id_r    <= wr_beat_id;
      d_addr_r  <= wr_beat_addr;
      d_wdata_r <= i_s_wdata;
      d_wstrb_r <= i_s_wstrb;
    end else if (rd_take) begin
      d_write_r <= 1'b0;
      d_priv_r  <= rd_beat_priv;
      d_last_r  <= rd_beat_last;
      d_id_r    <= rd_beat_id;
      d_addr_r  <= rd_beat_addr;
      d_wstrb_r <= '0;
    end
  end

  logic          [NUM_VI-1:0] enable_r;
  logic                       td_wait_r;  // TD_START sent, busy for its VI not yet seen
  logic          [  VI_W-1:0] td_wait_vi_r;
  logic          [       7:0] block;
  logic          [       5:0] line;
  logic          [  VI_W-1:0] user_vi;
  logic          [  VI_W-1:0] ctx_vi;
  logic          [  VI_W-1:0] td_vi;
  logic                       user_vi_ok;
  logic                       ctx_vi_ok;
  logic                       td_vi_ok;
  logic                       user_enabled;
  logic                       ctx_locked;
  logic                       td_start;
  logic                       td_busy_any;
  logic                       launch_touched;
  kh_rb_region_e              region;
  logic          [  VI_W-1:0] vi;
  logic          [CHAN_W-1:0] chan;
  reason_e                    reason;

  assign block = d_addr_r[19:12];
  assign line = d_addr_r[11:6];
  assign user_vi = d_addr_r[19:12];
  assign ctx_vi = d_addr_r[13:6];
  assign td_vi = d_wdata_r[VI_W-1:0];
  assign user_vi_ok = 32'(user_vi) < NUM_VI;
  assign ctx_vi_ok = 32'(ctx_vi) < NUM_VI;
  assign td_vi_ok = 32'(td_vi) < NUM_VI;
  assign user_enabled = user_vi_ok && enable_r[user_vi[$clog2(NUM_VI)-1:0]];
  assign td_busy_any = i_td_state.busy || td_wait_r;
  assign ctx_locked = (ctx_vi_ok && enable_r[ctx_vi[$clog2(
      NUM_VI
  )-1:0]]) || (i_td_state.busy && i_td_state.vi == ctx_vi) || (td_wait_r && td_wait_vi_r == ctx_vi);
  assign td_start = d_write_r && d_wstrb_r[0];
  assign launch_touched = |d_wstrb_r[15:8];

  always_comb begin
    region = RB_NONE;
    vi = '0;
    chan = '0;
    reason = RSN_NONE;
    if (!d_addr_r[20]) begin
      // User page
      vi   = user_vi;
      chan = d_addr_r[9:8];
      if (line[5:4] == 2'b00) begin
        case (line[1:0])
          2'd0: region = RB_PAYLOAD;
          2'd1: region = RB_COMMAND;
          2'd2: region = RB_STATUS;
          default: region = RB_NONE;
        endcase
      end else begin
        case (line)
          6'h10:   region = RB_DOORBELL;
          6'h11:   region = RB_MBX;
          6'h12:   region = RB_CQ;
          default: region = RB_NONE;
        endcase
      end
      if (!d_priv_r && !user_enabled) begin
        reason = RSN_VI_OFF;
      end else if (!user_vi_ok || region == RB_NONE) begin
        reason = RSN_NO_REG;
      end else if (d_write_r && region == RB_STATUS) begin
        reason = RSN_READ_ONLY;
      end else if (d_write_r && region == RB_COMMAND && launch_touched
                   && d_wstrb_r[11:8] != 4'hF) begin
        reason = RSN_LAUNCH_STRB;
      end
    end else if (!d_priv_r) begin
      reason = RSN_PRIV_AREA;
    end else if (block <= BLK_CTX_LAST) begin
      region = RB_CONTEXT;
      vi = ctx_vi;
      if (!ctx_vi_ok) begin
        reason = RSN_NO_REG;
      end else if (d_write_r && ctx_locked) begin
        reason = RSN_CTX_LOCKED;
      end
    end else if (block == BLK_GLOBAL) begin
      region = RB_GLOBAL;
      if (32'(line) * 8 >= NUM_GLOBAL_WORDS) begin
        reason = RSN_NO_REG;
      end
    end else if (block == BLK_TEARDOWN) begin
      region = RB_TEARDOWN;
      if (td_start) begin
        vi = td_vi;
      end
      if (line != '0) begin
        reason = RSN_NO_REG;
      end else if (td_start && (td_busy_any || !td_vi_ok || !enable_r[td_vi[$clog2(
              NUM_VI
          )-1:0]])) begin
        reason = RSN_TD_REFUSED;
      end
    end else if (block == BLK_ERRLOG) begin
      region = RB_ERRLOG;
      if (line != '0) begin
        reason = RSN_NO_REG;
      end else if (d_write_r) begin
        reason = RSN_READ_ONLY;
      end
    end else if (block == BLK_COUNTER) begin
      region = RB_COUNTER;
      if (32'(line) >= COUNTER_LINES) begin
        reason = RSN_NO_REG;
      end
    end else begin
      reason = RSN_NO_REG;
    end
  end

  // ENABLE BITS
  // Enable and teardown take effect at decode, so the next beat already sees them.
  logic d_commit;

  assign d_commit = d_valid_r && reason == RSN_NONE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= '0;
      td_wait_r    <= 1'b0;
      td_wait_vi_r <= '0;
    end else begin
      if (d_commit && d_write_r && region == RB_CONTEXT && d_wstrb_r[0] && d_wdata_r[0]) begin
        enable_r[ctx_vi[$clog2(NUM_VI)-1:0]] <= 1'b1;
      end
      if (d_commit && region == RB_TEARDOWN && td_start) begin
        enable_r[td_vi[$clog2(NUM_VI)-1:0]] <= 1'b0;
        td_wait_r    <= 1'b1;
        td_wait_vi_r <= td_vi;
      end else if (i_td_state.busy && i_td_state.vi == td_wait_vi_r) begin
        td_wait_r <= 1'b0;
      end
      if (i_teardown.valid && 32'(i_teardown.vi) < NUM_VI) begin
        enable_r[i_teardown.vi[$clog2(NUM_VI)-1:0]] <= 1'b0;
      end
    end
  end

  // BUS STAGE
  kh_rb_req_t rb_req_r;
  side_t      side_r   [SIDE_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_req_r.valid <= 1'b0;
      for (int stage = 0; stage < SIDE_STAGES; stage++) begin
        side_r[stage].valid <= 1'b0;
      end
    end else begin
      rb_req_r.valid  <= d_commit;
      side_r[0].valid <= d_valid_r;
      for (int stage = 1; stage < SIDE_STAGES; stage++) begin
        side_r[stage].valid <= side_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rb_req_r.write   <= d_write_r;
    rb_req_r.priv    <= d_priv_r;
    rb_req_r.region  <= region;
    rb_req_r.vi      <= vi;
    rb_req_r.chan    <= chan;
    rb_req_r.line    <= line;
    rb_req_r.wdata   <= d_wdata_r;
    rb_req_r.wstrb   <= d_wstrb_r;
    side_r[0].write  <= d_write_r;
    side_r[0].last   <= d_last_r;
    side_r[0].id     <= d_id_r;
    side_r[0].reason <= reason;
    side_r[0].region <= region;
    side_r[0].vi     <= vi;
    side_r[0].addr   <= d_addr_r;
    for (int stage = 1; stage < SIDE_STAGES; stage++) begin
      side_r[stage].write  <= side_r[stage-1].write;
      side_r[stage].last   <= side_r[stage-1].last;
      side_r[stage].id     <= side_r[stage-1].id;
      side_r[stage].reason <= side_r[stage-1].reason;
      side_r[stage].region <= side_r[stage-1].region;
      side_r[stage].vi     <= side_r[stage-1].vi;
      side_r[stage].addr   <= side_r[stage-1].addr;
    end
  end

  always_comb begin
    o_rb_req = rb_req_r;
    o_rb_req.valid = rb_req_r.valid && i_rst_n;
  end

  // OWN REGISTERS
  kh_rb_rsp_t              own_rsp;
  kh_cfg_t                 cfg;
  logic       [TIME_W-1:0] time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  assign o_time = time_r;

  kh_host_regs #(
      .NUM_VI   (NUM_VI),
      .NUM_TRACK(NUM_TRACK),
      .NUM_PATH (NUM_PATH),
      .NUM_DEDUP(NUM_DEDUP)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rb_req     (rb_req_r),
      .o_rb_rsp     (own_rsp),
      .i_enable     (enable_r),
      .i_path_status(i_path_status),
      .i_mbx_quiet  (i_mbx_quiet),
      .i_td_busy    (i_td_state.busy),
      .i_time       (time_r),
      .o_cfg        (cfg),
      .o_ecc        (o_ecc)
  );

  assign o_cfg = cfg;

  // ANSWER STAGE
  side_t               resp_side;
  logic                resp_err;
  logic   [DATA_W-1:0] resp_data;
  logic   [       3:0] resp_code;
  logic                b_err_r;  // a beat of the current write burst was refused
  rbeat_t              r_push_data;
  bresp_t              b_push_data;
  logic                r_push;
  logic                b_push;
  logic                r_push_ready;
  logic                b_push_ready;
  rbeat_t              r_head;
  bresp_t              b_head;
  logic                r_pop;
  logic                b_pop;
  logic                r_valid;
  logic                b_valid;

  assign resp_side = side_r[SIDE_STAGES-1];
  assign resp_err  = resp_side.reason != RSN_NONE || i_rb_rsp.err || own_rsp.err;
  assign resp_data = resp_err ? '0 : (i_rb_rsp.rdata | own_rsp.rdata);

  always_comb begin
    if (resp_side.reason != RSN_NONE) begin
      resp_code = resp_side.reason;
    end else if (own_rsp.err) begin
      resp_code = RSN_ECC;
    end else if (resp_side.region == RB_PAYLOAD || resp_side.region == RB_COMMAND) begin
      resp_code = RSN_ONGOING;
    end else begin
      resp_code = RSN_RING_RANGE;
    end
  end

  assign r_push = resp_side.valid && !resp_side.write;
  assign r_push_data = '{
          id: resp_side.id,
          data: resp_data,
          resp: resp_err ? RESP_SLVERR : RESP_OKAY,
          last: resp_side.last
      };

  assign b_push = resp_side.valid && resp_side.write && resp_side.last;
  assign b_push_data = '{id: resp_side.id, resp: (resp_err || b_err_r) ? RESP_SLVERR : RESP_OKAY};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_err_r <= 1'b0;
    end else if (resp_side.valid && resp_side.write) begin
      b_err_r <= !resp_side.last && (b_err_r || resp_err);
    end
  end

  // RESPONSE QUEUES
  // Room is reserved ahead, so the occupancy outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  kh_fifo #(
      .WIDTH($bits(rbeat_t)),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r_push),
      .o_ready(r_push_ready),
      .i_data (r_push_data),
      .o_valid(r_valid),
      .i_ready(i_s_rready),
      .o_data (r_head),
      .o_count()
  );

  kh_fifo #(
      .WIDTH($bits(bresp_t)),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(b_push),
      .o_ready(b_push_ready),
      .i_data (b_push_data),
      .o_valid(b_valid),
      .i_ready(i_s_bready),
      .o_data (b_head),
      .o_count()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Synchronous reset clears the queues one edge late, so valids are gated by reset as well
  assign o_s_rvalid = r_valid && i_rst_n;
  assign o_s_bvalid = b_valid && i_rst_n;
  assign o_s_rid = r_head.id;
  assign o_s_rdata = r_head.data;
  assign o_s_bid = b_head.id;

  // Queue storage is not reset, so response and last are forced known while no beat is offered
  assign o_s_rresp = o_s_rvalid ? r_head.resp : 2'b00;
  assign o_s_rlast = o_s_rvalid && r_head.last;
  assign o_s_bresp = o_s_bvalid ? b_head.resp : 2'b00;
  assign r_pop = o_s_rvalid && i_s_rready;
  assign b_pop = o_s_bvalid && i_s_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_reserved_r <= '0;
      r_reserved_r <= '0;
    end else begin
      b_reserved_r <= b_reserved_r + B_CNT_W'(wr_load) - B_CNT_W'(b_pop);
      r_reserved_r <= r_reserved_r + R_CNT_W'(rd_take) - R_CNT_W'(r_pop);
    end
  end

  // COUNTER AND LOG
  kh_log_rec_t log_rec;
  logic        log_push;
  logic        log_push_ready;
  logic        slverr_r;
  logic        log_lost_r;
  logic        log_valid;

  assign log_push = resp_side.valid && resp_err;
  assign log_rec = '{
          kind: LOG_HOST_SLVERR,
          vi: resp_side.vi,
          node: '0,
          tag: 32'(resp_side.addr),
          code: 8'(resp_code)
      };

  // A full log queue drops, so its occupancy is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  kh_fifo #(
      .WIDTH($bits(kh_log_rec_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_push),
      .o_ready(log_push_ready),
      .i_data (log_rec),
      .o_valid(log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slverr_r   <= 1'b0;
      log_lost_r <= 1'b0;
    end else begin
      slverr_r   <= log_push;
      log_lost_r <= log_push && !log_push_ready;
    end
  end

  always_comb begin
    o_ctr = '0;
    o_ctr[CTR_HOST_SLVERR] = slverr_r;
  end

  assign o_log_valid = log_valid && i_rst_n;
  assign o_log_lost  = log_lost_r;

  // ASSERTIONS
  a_r_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_push |-> r_push_ready);

  a_b_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_push |-> b_push_ready);

  a_r_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_reserved_r <= R_CNT_W'(R_DEPTH));

  a_b_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_reserved_r <= B_CNT_W'(B_DEPTH));

  a_bus_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rb_req.valid |-> o_rb_req.region != RB_NONE);

  a_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_take && rd_take));

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_take |-> i_s_wlast == wr_beat_last);

  a_reset_quiet :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_s_awready && !o_s_wready && !o_s_arready && !o_s_bvalid && !o_s_rvalid
      && !o_log_valid);

  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable(
      o_s_bid
  ) && $stable(
      o_s_bresp
  ));

  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      o_s_rdata
  ) && $stable(
      o_s_rlast
  ));

endmodule
