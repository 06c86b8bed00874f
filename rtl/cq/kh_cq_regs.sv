// CQ register path: CQ_HEAD and CQ_TAIL accesses, head credits and the context line snoop.
module kh_cq_regs
  import kh_pkg::*;
  import kh_cq_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  kh_rb_req_t              i_rb_req,
    output kh_rb_rsp_t              o_rb_rsp,
    input  logic       [NUM_VI-1:0] i_enable,
    input  logic       [NUM_VI-1:0] i_room,

    // Request cycle
    output logic                      o_hit,
    output logic                      o_ctx_write_now,
    output logic [$clog2(NUM_VI)-1:0] o_now_index,

    // Words read in the request cycle
    input logic [$bits(kh_cq_head_word_t)-1:0] i_head_data,
    input logic                                i_head_bad,
    input logic [                        31:0] i_tail_data,
    input logic                                i_tail_bad,
    input logic [ $bits(kh_cq_ctx_word_t)-1:0] i_ctx_data,
    input logic                                i_ctx_bad,

    // Last write of each RAM
    input logic                                  i_last_head_valid,
    input logic             [$clog2(NUM_VI)-1:0] i_last_head_index,
    input kh_cq_head_word_t                      i_last_head_data,
    input logic                                  i_last_tail_valid,
    input logic             [$clog2(NUM_VI)-1:0] i_last_tail_index,
    input logic             [              31:0] i_last_tail_data,
    input logic                                  i_last_ctx_valid,
    input logic             [$clog2(NUM_VI)-1:0] i_last_ctx_index,
    input kh_cq_ctx_word_t                       i_last_ctx_data,

    // Merge stage
    output logic             [$clog2(NUM_VI)-1:0] o_index,
    output logic                                  o_ctx_write,
    output logic                                  o_enabled,
    output logic                                  o_head_used,
    output logic                                  o_tail_used,
    output logic                                  o_ctx_used,
    output logic                                  o_head_bad,
    output logic                                  o_tail_bad,
    output logic                                  o_ctx_bad,
    output logic                                  o_cq_bad,
    output kh_cq_head_word_t                      o_head_word,
    output logic             [              31:0] o_tail,
    output logic             [              31:0] o_head_new,
    output logic                                  o_head_commit,
    output logic                                  o_ctx_enable,
    output logic                                  o_ctx_enable_rise,
    output kh_cq_ctx_word_t                       o_ctx_word,

    // Head credit, one cycle after the merge stage
    output logic                      o_credit_valid,
    output logic [$clog2(NUM_VI)-1:0] o_credit_index,
    output logic                      o_credit_two
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);

  // Byte offsets in the privileged context line
  localparam int unsigned CTRL_BYTE = 0;
  localparam int unsigned CQ_LOG2_BYTE = 18;
  localparam int unsigned CQ_BASE_BYTE = 32;

  function automatic logic in_range(input logic [VI_W-1:0] vi);
    return 32'(vi) < NUM_VI;
  endfunction

  // REQUEST CYCLE
  // Head and tail are read in the request cycle, so the range check has a whole cycle
  // for its two subtractions.
  logic rb_hit;
  logic rb_ctx_write_now;

  assign rb_ctx_write_now = i_rb_req.valid && i_rb_req.write && i_rb_req.region == RB_CONTEXT
      && in_range(
      i_rb_req.vi
  );
  assign rb_hit = rb_ctx_write_now || (i_rb_req.valid && i_rb_req.region == RB_CQ && in_range(
      i_rb_req.vi
  ));

  assign o_hit = rb_hit;
  assign o_ctx_write_now = rb_ctx_write_now;
  assign o_now_index = VI_IDX_W'(i_rb_req.vi);

  // MERGE STAGE
  // Privilege, channel and line are decided by kh_host_if
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rb_req_t                      rb_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            rb_valid_r;
  logic             [VI_IDX_W-1:0] rb_index;
  logic                            rb_cq;
  logic                            rb_ctx_write;
  logic                            rb_written;
  logic                            rb_enabled;
  logic                            rb_head_fwd;
  logic                            rb_tail_fwd;
  logic                            rb_ctx_fwd;
  logic                            rb_head_used;
  logic                            rb_tail_used;
  logic                            rb_ctx_used;
  logic                            rb_head_bad;
  logic                            rb_tail_bad;
  logic                            rb_ctx_bad;
  logic                            rb_cq_bad;
  kh_cq_head_word_t                rb_head_word;
  logic             [        31:0] rb_tail;
  kh_cq_ctx_word_t                 rb_ctx_word;
  logic             [        31:0] head_new;
  logic             [        31:0] head_diff;
  logic             [        31:0] head_limit;
  logic                            head_write_ok;
  logic                            head_commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_valid_r <= 1'b0;
    end else begin
      rb_valid_r <= rb_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    rb_r <= i_rb_req;
  end

  assign rb_index = VI_IDX_W'(rb_r.vi);
  assign rb_cq = rb_valid_r && rb_r.region == RB_CQ;
  assign rb_ctx_write = rb_valid_r && rb_r.write && rb_r.region == RB_CONTEXT;
  assign rb_enabled = i_enable[rb_index];
  assign rb_written = rb_enabled || i_room[rb_index];

  // Words of a VI never written since reset read as zero, and their ECC verdict is ignored
  assign rb_head_fwd = i_last_head_valid && i_last_head_index == rb_index;
  assign rb_tail_fwd = i_last_tail_valid && i_last_tail_index == rb_index;
  assign rb_ctx_fwd = i_last_ctx_valid && i_last_ctx_index == rb_index;
  assign rb_head_used = rb_valid_r && rb_written && !rb_head_fwd;
  assign rb_tail_used = rb_valid_r && rb_written && !rb_tail_fwd;
  assign rb_ctx_used = rb_ctx_write && rb_written && !rb_ctx_fwd;
  assign rb_head_bad = rb_head_used && i_head_bad;
  assign rb_tail_bad = rb_tail_used && i_tail_bad;
  assign rb_ctx_bad = rb_ctx_used && i_ctx_bad;
  assign rb_cq_bad = rb_cq && (rb_head_bad || rb_tail_bad);

  // A context write merges an uncorrectable word into zero, because the VI is disabled
  // and the line is rewritten by software.
  always_comb begin
    if (rb_head_fwd) begin
      rb_head_word = i_last_head_data;
    end else if (rb_written && !i_head_bad) begin
      rb_head_word = kh_cq_head_word_t'(i_head_data);
    end else begin
      rb_head_word = '0;
    end

    if (rb_tail_fwd) begin
      rb_tail = i_last_tail_data;
    end else if (rb_written && !i_tail_bad) begin
      rb_tail = i_tail_data;
    end else begin
      rb_tail = '0;
    end

    if (rb_ctx_fwd) begin
      rb_ctx_word = i_last_ctx_data;
    end else if (rb_written && !i_ctx_bad) begin
      rb_ctx_word = kh_cq_ctx_word_t'(i_ctx_data);
    end else begin
      rb_ctx_word = '0;
    end
  end

  // HEAD WRITE CHECK
  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      head_new[byte_index*8+:8] = rb_r.wstrb[byte_index] ? rb_r.wdata[byte_index*8+:8]
                                                         : rb_head_word.head[byte_index*8+:8];
    end
  end

  // The new head must lie between the old head and the published tail
  assign head_diff = head_new - rb_head_word.head;
  assign head_limit = rb_tail - rb_head_word.head;
  assign head_write_ok = head_diff <= head_limit;
  assign head_commit = rb_cq && rb_r.write && head_write_ok && !rb_cq_bad && rb_written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rb_rsp <= '0;
    end else begin
      o_rb_rsp <= '0;
      if (rb_cq) begin
        if (rb_cq_bad) begin
          o_rb_rsp.err <= 1'b1;
        end else if (rb_r.write) begin
          o_rb_rsp.err <= !head_write_ok;
        end else begin
          o_rb_rsp.rdata[31:0]  <= rb_head_word.head;
          o_rb_rsp.rdata[95:64] <= rb_tail;
        end
      end
    end
  end

  // Freed slots return to the room flops one cycle after the head moves
  logic                credit_valid_r;
  logic [VI_IDX_W-1:0] credit_index_r;
  logic                credit_two_r;  // two or more slots freed

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_valid_r <= 1'b0;
      credit_index_r <= '0;
      credit_two_r   <= 1'b0;
    end else begin
      credit_valid_r <= head_commit && head_diff != '0 && rb_enabled;
      credit_index_r <= rb_index;
      credit_two_r   <= head_diff > 32'd1;
    end
  end

  assign o_credit_valid = credit_valid_r;
  assign o_credit_index = credit_index_r;
  assign o_credit_two   = credit_two_r;

  // CONTEXT SNOOP
  logic            ctx_enable_nxt;
  logic            ctx_enable_rise;
  kh_cq_ctx_word_t ctx_word_nxt;

  function automatic logic [7:0] merge_byte(input logic [7:0] old_value, input int unsigned index);
    return rb_r.wstrb[index] ? rb_r.wdata[index*8+:8] : old_value;
  endfunction

  always_comb begin
    logic [63:0] base_word;
    logic [ 4:0] log2_written;
    ctx_enable_nxt = rb_r.wstrb[CTRL_BYTE] ? rb_r.wdata[CTRL_BYTE*8] : rb_enabled;
    ctx_word_nxt.asid = {
      merge_byte(rb_ctx_word.asid[15:8], CTRL_BYTE + 5),
      merge_byte(rb_ctx_word.asid[7:0], CTRL_BYTE + 4)
    };

    // Sizes above the specified 16 are held at 16
    log2_written = rb_r.wdata[CQ_LOG2_BYTE*8+:5];
    if (32'(log2_written) > CQ_MAX_LOG2) begin
      log2_written = 5'(CQ_MAX_LOG2);
    end
    ctx_word_nxt.log2 = rb_r.wstrb[CQ_LOG2_BYTE] ? log2_written : rb_ctx_word.log2;

    base_word = {16'b0, rb_ctx_word.base, 5'b0};
    for (int byte_index = 0; byte_index < 6; byte_index++) begin
      base_word[byte_index*8+:8] =
          merge_byte(base_word[byte_index*8+:8], CQ_BASE_BYTE + byte_index);
    end
    ctx_word_nxt.base = base_word[VA_W-1:5];
    ctx_enable_rise   = rb_ctx_write && ctx_enable_nxt && !rb_enabled;
  end

  // MERGE STAGE OUTPUTS
  assign o_index = rb_index;
  assign o_ctx_write = rb_ctx_write;
  assign o_enabled = rb_enabled;
  assign o_head_used = rb_head_used;
  assign o_tail_used = rb_tail_used;
  assign o_ctx_used = rb_ctx_used;
  assign o_head_bad = rb_head_bad;
  assign o_tail_bad = rb_tail_bad;
  assign o_ctx_bad = rb_ctx_bad;
  assign o_cq_bad = rb_cq_bad;
  assign o_head_word = rb_head_word;
  assign o_tail = rb_tail;
  assign o_head_new = head_new;
  assign o_head_commit = head_commit;
  assign o_ctx_enable = ctx_enable_nxt;
  assign o_ctx_enable_rise = ctx_enable_rise;
  assign o_ctx_word = ctx_word_nxt;

  // ASSERTIONS
  a_ctx_write_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rb_ctx_write |-> !rb_enabled);

endmodule
