// Packet geometry, plan and CQ record build, and the scheduler output queues.
module kh_tx_plan
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    parameter  int NUM_VI     = LARGE_NUM_VI,
    parameter  int NUM_ENT    = LARGE_NUM_MSG + LARGE_NUM_SERVED,
    parameter  int NUM_RCHUNK = LARGE_NUM_RCHUNK,
    localparam int ENT_W      = $clog2(NUM_ENT)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_VI-1:0] i_enable,

    input logic i_item_valid,
    input kh_tx_item_t i_item,
    input kh_tx_entry_t i_entry,  // table word of the item, one cycle after it
    input logic i_entry_bad,  // uncorrectable, with i_entry
    output logic o_err_drop,
    output logic o_credit_ok,
    output logic [NUM_VC-1:0] o_resend_credit_ok,
    output logic o_busy,
    output logic o_stale,  // resend in stage 1 is turned into a cancel
    output logic [ENT_W-1:0] o_stale_ent,
    output logic o_drop,  // and gives back its take a stage later
    output logic [ENT_W-1:0] o_drop_ent,

    output logic                     o_plan_valid,
    input  logic                     i_plan_ready,
    output kh_tx_plan_t              o_plan,
    output logic        [NUM_VC-1:0] o_resend_plan_valid,
    input  logic        [NUM_VC-1:0] i_resend_plan_ready,
    output kh_tx_plan_t [NUM_VC-1:0] o_resend_plan,

    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output kh_cq_rec_t o_rec,

    output logic        o_log_valid,
    input  logic        i_log_ready,
    output kh_log_rec_t o_log,
    output logic        o_log_lost
);

  localparam int VI_IDX_W = $clog2(NUM_VI);
  localparam int RC_W = $clog2(NUM_RCHUNK);
  localparam int PLAN_DEPTH = 8;
  localparam int REC_DEPTH = 8;
  localparam int RESEND_DEPTH = 4;

  function automatic logic is_resend(kh_tx_item_e kind);
    return kind == IT_RESEND || kind == IT_CANCEL;
  endfunction

  // CREDITS
  // Credits cover every item already in the three stages.
  logic                                                        s1_valid_r;
  logic                                                        s2_valid_r;
  logic                                                        s3_valid_r;
  logic [                     4:0]                             stages_busy;
  logic [$clog2(PLAN_DEPTH+1)-1:0]                             plan_count;
  logic [ $clog2(REC_DEPTH+1)-1:0]                             rec_count;
  logic [              NUM_VC-1:0][$clog2(RESEND_DEPTH+1)-1:0] resend_count;
  logic [              NUM_VC-1:0][                       2:0] resends_busy;
  logic                                                        rec_fifo_valid;

  assign stages_busy = 5'(s1_valid_r) + 5'(s2_valid_r) + 5'(s3_valid_r);
  // Held low in reset, so no done or resend is taken then
  assign o_credit_ok = i_rst_n && 32'(plan_count) + 32'(stages_busy) < PLAN_DEPTH &&
      32'(rec_count) + 32'(stages_busy) < REC_DEPTH;
  assign o_busy = rec_fifo_valid || s1_valid_r || s2_valid_r || s3_valid_r;

  // STAGES 1 TO 3: PACKET GEOMETRY
  // Packet n starts at offset n * 2^S - (cut_va mod 2^S), so no multiply is needed.
  kh_tx_item_t              s1_r;
  kh_tx_item_t              s2_r;
  // verilator lint_off UNUSEDSIGNAL
  kh_tx_item_t              s3_r;  // the known-bad flag travels as s3_bad_r
  // verilator lint_on UNUSEDSIGNAL
  kh_tx_entry_t             s2_data_r;
  // verilator lint_off UNUSEDSIGNAL
  kh_tx_entry_t             s3_data_r;  // the VAs are used from stage 2 only
  // verilator lint_on UNUSEDSIGNAL
  logic         [  LEN_W:0] s2_offset_r;
  logic         [ VA_W-1:0] s3_cut_r;
  logic                     s2_bad_r;
  logic                     s3_bad_r;
  logic         [ VA_W-1:0] s3_other_r;
  logic         [LEN_W-1:0] s3_remain_r;
  logic                     s1_read;
  // verilator lint_off UNUSEDSIGNAL
  logic         [LEN_W+8:0] s1_offset;  // offsets stay below 2^33
  // verilator lint_on UNUSEDSIGNAL
  logic         [     15:0] s1_low;
  logic                     s1_stale;
  logic                     s2_stale_r;

  assign s1_read = s1_r.ekind == EK_READ;

  // A copy that first left before the entry was allocated belongs to an earlier message or job
  // of the entry, so it is cancelled instead of being rebuilt from this word.
  assign s1_stale = s1_valid_r && s1_r.kind == IT_RESEND && !i_entry_bad && time_before(
      s1_r.resend.first_time, i_entry.alloc_time
  );
  assign o_stale = s1_stale;
  assign o_stale_ent = ENT_W'(s1_r.entry);
  assign o_drop = s2_valid_r && s2_stale_r;
  assign o_drop_ent = ENT_W'(s2_r.entry);

  // Resend credits count only the resends of their VC in the stages
  always_comb begin
    for (int v = 0; v < NUM_VC; v++) begin
      resends_busy[v] =
          3'(s1_valid_r && is_resend(s1_r.kind) && resend_vc(s1_r.resend.owner.kind) == 1'(v)) +
          3'(s2_valid_r && is_resend(s2_r.kind) && resend_vc(s2_r.resend.owner.kind) == 1'(v)) +
          3'(s3_valid_r && is_resend(s3_r.kind) && resend_vc(s3_r.resend.owner.kind) == 1'(v));
      o_resend_credit_ok[v] = i_rst_n && 32'(resend_count[v]) + 32'(resends_busy[v]) < RESEND_DEPTH;
    end
  end

  always_comb begin
    s1_low = s1_read ? i_entry.cut_va[15:0] : {6'd0, i_entry.cut_va[9:0]};
    if (s1_r.number == '0) begin
      s1_offset = '0;
    end else if (s1_read) begin
      s1_offset = {s1_r.number, 16'd0} - (LEN_W + 9)'(s1_low);
    end else begin
      s1_offset = (LEN_W + 9)'({s1_r.number, 10'd0}) - (LEN_W + 9)'(s1_low);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s2_stale_r <= 1'b0;
    end else begin
      s1_valid_r <= i_item_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s2_stale_r <= s1_stale;
    end
  end

  // Bits above the entry and chunk index widths are zero, and are cleared here so that no flop
  // of the stage holds a constant.
  kh_tx_item_t item;

  always_comb begin
    item = i_item;
    item.entry = 8'(i_item.entry[ENT_W-1:0]);
    item.read_tag[7:0] = 8'(i_item.read_tag[RC_W-1:0]);
  end

  always_ff @(posedge i_clk) begin
    s1_r        <= item;
    s2_r        <= s1_r;
    s2_data_r   <= i_entry;
    s2_bad_r    <= i_entry_bad;
    s3_bad_r    <= s2_bad_r;
    s2_offset_r <= (LEN_W + 1)'(s1_offset);
    s3_r        <= s2_r;
    s3_data_r   <= s2_data_r;
    s3_cut_r    <= s2_data_r.cut_va + VA_W'(s2_offset_r);
    s3_other_r  <= s2_data_r.other_va + VA_W'(s2_offset_r);
    s3_remain_r <= s2_data_r.len - LEN_W'(s2_offset_r);
    if (s1_stale) s2_r.kind <= IT_CANCEL;
  end

  // PLAN BUILD
  logic [16:0] s3_room;
  logic [LEN_W-1:0] s3_len;
  kh_tx_plan_t s3_plan;
  kh_cq_rec_t s3_rec;
  logic s3_plan_push;
  logic [NUM_VC-1:0] s3_resend_push;
  logic s3_rec_push;

  always_comb begin
    if (s3_r.ekind == EK_READ) begin
      s3_room = 17'h10000 - 17'(s3_cut_r[15:0]);
    end else begin
      s3_room = 17'(11'h400 - 11'(s3_cut_r[9:0]));
    end
    s3_len = s3_remain_r < LEN_W'(s3_room) ? s3_remain_r : LEN_W'(s3_room);

    s3_plan = '0;
    s3_plan.kind = s3_r.kind;
    s3_plan.entry = s3_r.entry;
    s3_plan.number = s3_r.number;
    s3_plan.asid = s3_data_r.asid;
    s3_plan.attempts = 4'd1;
    s3_plan.desc.dst_node = s3_data_r.node;
    s3_plan.desc.dst_vi = s3_data_r.dst_vi;
    s3_plan.desc.src_vi = s3_data_r.src_vi;
    s3_plan.desc.pdid = s3_data_r.pdid;
    s3_plan.desc.len = s3_len;
    s3_plan.desc.msg_gen = s3_r.gen;
    s3_plan.desc.owner.slot = s3_r.entry;
    s3_plan.desc.owner.number = s3_r.number;
    s3_plan.desc.err_code = ST_OK;
    case (s3_r.ekind)
      EK_READ: begin
        s3_plan.desc.opcode = OP_READ_REQ;
        s3_plan.desc.owner.kind = OWN_CHUNK;
        s3_plan.desc.va = s3_other_r;
        s3_plan.desc.aux_va = s3_cut_r;
        s3_plan.desc.read_tag = s3_r.read_tag;
      end
      EK_SERVED: begin
        s3_plan.desc.opcode = OP_READ_RESP;
        s3_plan.desc.owner.kind = OWN_SERVED;
        s3_plan.desc.va = s3_cut_r;
        s3_plan.src_va = s3_other_r;
        s3_plan.desc.read_tag = s3_data_r.read_tag;
        s3_plan.desc.peer_inc = s3_data_r.peer_inc;
      end
      default: begin
        s3_plan.desc.opcode = OP_WRITE;
        s3_plan.desc.owner.kind = OWN_MSG;
        s3_plan.desc.va = s3_cut_r;
        s3_plan.src_va = s3_other_r;
      end
    endcase
    if (s3_r.kind == IT_RESEND || s3_r.kind == IT_CANCEL) begin
      s3_plan.desc.tag = s3_r.resend.tag;
      s3_plan.desc.retransmit = 1'b1;
      s3_plan.desc.avoid_valid = 1'b1;
      s3_plan.desc.avoid_path = s3_r.resend.avoid_path;
      s3_plan.desc.first_time = s3_r.resend.first_time;
      s3_plan.desc.req_time = s3_r.req_time;
      s3_plan.desc.owner = s3_r.resend.owner;
    end
    if (s3_r.kind == IT_ERR) begin
      s3_plan.desc.opcode = OP_READ_ERR;
      s3_plan.desc.va = '0;
      s3_plan.desc.len = '0;
      s3_plan.desc.owner.kind = OWN_SERVED;
      s3_plan.desc.owner.number = '0;
      s3_plan.desc.err_code = kh_status_e'(s3_r.status);
    end

    // A packet of a bad word is already halted, so it goes on with no payload and is dropped
    // at launch without a source read.
    if (s3_bad_r) begin
      s3_plan.desc.len = '0;
      s3_plan.src_va = '0;
      s3_plan.asid = '0;
    end

    s3_rec.vi = s3_r.vi;
    s3_rec.cookie = s3_data_r.cookie;
    s3_rec.desc_index = s3_data_r.desc_index;
    s3_rec.opcode = s3_data_r.opcode;
    s3_rec.status = kh_status_e'(s3_r.status);
    s3_rec.len = s3_data_r.len;
    if (s3_bad_r) begin
      s3_rec.cookie = '0;
      s3_rec.desc_index = '0;
      s3_rec.opcode = s3_r.ekind == EK_READ ? DESC_READ : DESC_WRITE;
      s3_rec.status = ST_ECC;
      s3_rec.len = '0;
    end

    // A READ_ERR whose reply and table words both failed cannot be addressed
    s3_plan_push = s3_valid_r && s3_r.kind != IT_CQ && !is_resend(s3_r.kind) &&
        !(s3_r.kind == IT_ERR && s3_bad_r);
    for (int v = 0; v < NUM_VC; v++) begin
      s3_resend_push[v] = s3_valid_r && is_resend(s3_r.kind) &&
          resend_vc(s3_r.resend.owner.kind) == 1'(v);
    end
    s3_rec_push = s3_valid_r && s3_r.kind == IT_CQ;
  end

  // OUTPUT QUEUES
  // Resends and cancels have a queue for each VC, so they pass the new packets and the resends
  // of the other VC.
  logic plan_in_ready;
  logic [NUM_VC-1:0] resend_in_ready;
  logic rec_in_ready;
  kh_cq_rec_t rec_fifo;
  logic rec_pop;

  kh_fifo #(
      .WIDTH($bits(kh_tx_plan_t)),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s3_plan_push),
      .o_ready(plan_in_ready),
      .i_data (s3_plan),
      .o_valid(o_plan_valid),
      .i_ready(i_plan_ready),
      .o_data (o_plan),
      .o_count(plan_count)
  );

  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    kh_fifo #(
        .WIDTH($bits(kh_tx_plan_t)),
        .DEPTH(RESEND_DEPTH)
    ) u_resend_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(s3_resend_push[v]),
        .o_ready(resend_in_ready[v]),
        .i_data (s3_plan),
        .o_valid(o_resend_plan_valid[v]),
        .i_ready(i_resend_plan_ready[v]),
        .o_data (o_resend_plan[v]),
        .o_count(resend_count[v])
    );
  end

  kh_fifo #(
      .WIDTH($bits(kh_cq_rec_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s3_rec_push),
      .o_ready(rec_in_ready),
      .i_data (s3_rec),
      .o_valid(rec_fifo_valid),
      .i_ready(rec_pop),
      .o_data (rec_fifo),
      .o_count(rec_count)
  );

  // Records of a VI torn down after they were queued are dropped here
  assign o_rec_valid = rec_fifo_valid && i_enable[VI_IDX_W'(rec_fifo.vi)];
  assign o_rec = rec_fifo;
  assign rec_pop = rec_fifo_valid && (i_rec_ready || !i_enable[VI_IDX_W'(rec_fifo.vi)]);

  // ERROR LOG
  logic log_push;
  logic log_in_ready;
  kh_log_rec_t log_rec;
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] log_count;  // occupancy is not needed
  // verilator lint_on UNUSEDSIGNAL

  assign o_err_drop = s3_valid_r && s3_r.kind == IT_ERR && s3_bad_r;
  assign log_push = s3_valid_r && !s3_bad_r && (s3_r.kind == IT_ERR ||
      (s3_r.kind == IT_CQ && (s3_r.status == ST_SRC_FAULT || s3_r.status == ST_BAD_DESC)));
  assign log_rec.kind = LOG_MSG_FAILED;
  assign log_rec.vi = s3_r.vi;
  assign log_rec.node = s3_data_r.node;
  assign log_rec.tag = s3_r.kind == IT_ERR ? s3_data_r.read_tag : s3_data_r.desc_index;
  assign log_rec.code = s3_r.status;

  kh_fifo #(
      .WIDTH($bits(kh_log_rec_t)),
      .DEPTH(4)
  ) u_log_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_push && log_in_ready),
      .o_ready(log_in_ready),
      .i_data (log_rec),
      .o_valid(o_log_valid),
      .i_ready(i_log_ready),
      .o_data (o_log),
      .o_count(log_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_log_lost <= 1'b0;
    end else begin
      o_log_lost <= log_push && !log_in_ready;
    end
  end

  // ASSERTIONS
  a_plan_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_plan_push |-> plan_in_ready);
  a_resend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3_resend_push & ~resend_in_ready) == '0);
  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_rec_push |-> rec_in_ready);

endmodule
