// Per-VI mailbox context copy, ring pointers and the MBX_HEAD and MBX_TAIL registers.
module kh_mbx_ctx
  import kh_pkg::*;
  import kh_mbx_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  kh_rb_req_t              i_rb_req,
    output kh_rb_rsp_t              o_rb_rsp,
    input  kh_teardown_t            i_teardown,
    // Context read at the head flit, answered the next cycle
    output logic                    o_look_block,      // read port taken, no head this cycle
    input  logic                    i_look_valid,
    // Upper VI bits are zero below NUM_VI
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [VI_W-1:0] i_look_vi,
    /* verilator lint_on UNUSEDSIGNAL */
    output kh_mbx_ctx_t             o_look_ctx,
    // Context write, for packets that have already read their VI
    output logic                    o_fwd_valid,
    output logic         [VI_W-1:0] o_fwd_vi,
    output kh_mbx_ctx_t             o_fwd_ctx,
    // Enable and ring pointers for the next decision
    // Upper VI bits are zero below NUM_VI
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [VI_W-1:0] i_rd_vi,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    o_rd_enable,
    output logic         [    31:0] o_rd_head,
    output logic         [    31:0] o_rd_rtail,
    // Pointer updates
    input  logic                    i_reserve_valid,
    input  logic         [VI_W-1:0] i_reserve_vi,
    input  logic                    i_publish_valid,
    // Upper VI bits are zero below NUM_VI
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [VI_W-1:0] i_publish_vi,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_rollback_valid,
    input  logic         [VI_W-1:0] i_rollback_vi
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);
  localparam int unsigned CTX_W = $bits(kh_mbx_ctx_t);

  // Byte offsets in the privileged context line
  localparam int unsigned CTRL_BYTE = 0;
  localparam int unsigned SIZES_BYTE = 16;
  localparam int unsigned MBX_BASE_BYTE = 24;

  // FLOP STATE
  logic [  NUM_VI-1:0] enable_r;
  logic [  NUM_VI-1:0] written_r;  // context RAM line holds data since reset
  logic [        31:0] head_r                                                [NUM_VI];
  logic [        31:0] rtail_r                                               [NUM_VI];
  logic [        31:0] ptail_r                                               [NUM_VI];

  logic [VI_IDX_W-1:0] rd_index;

  assign rd_index    = VI_IDX_W'(i_rd_vi);
  assign o_rd_enable = enable_r[rd_index];
  assign o_rd_head   = head_r[rd_index];
  assign o_rd_rtail  = rtail_r[rd_index];

  // REGISTER BUS STAGES
  // Privilege, channel and line are decided by kh_host_if
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rb_req_t rb_r;
  kh_rb_req_t merge_r;  // context write, one cycle behind rb_r
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_r    <= '0;
      merge_r <= '0;
    end else begin
      rb_r    <= i_rb_req;
      merge_r <= rb_r;
    end
  end

  logic [VI_IDX_W-1:0] rb_index;
  logic                rb_in_range;
  logic                rb_mbx;
  logic                rb_ctx_write;
  logic [        31:0] head_old;
  logic [        31:0] head_new;
  logic [        31:0] ptail_old;
  logic                head_write_ok;

  assign rb_index = VI_IDX_W'(rb_r.vi);
  assign rb_in_range = 32'(rb_r.vi) < NUM_VI;
  assign rb_mbx = rb_r.valid && rb_r.region == RB_MBX && rb_in_range;
  assign rb_ctx_write = rb_r.valid && rb_r.write && rb_r.region == RB_CONTEXT && rb_in_range;
  assign head_old = head_r[rb_index];
  assign ptail_old = ptail_r[rb_index];

  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      head_new[byte_index*8+:8] = rb_r.wstrb[byte_index] ? rb_r.wdata[byte_index*8+:8]
                                                         : head_old[byte_index*8+:8];
    end
  end

  // The new head must lie between the old head and the published tail
  assign head_write_ok = (head_new - head_old) <= (ptail_old - head_old);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rb_rsp <= '0;
    end else begin
      o_rb_rsp <= '0;
      if (rb_mbx) begin
        if (rb_r.write) begin
          o_rb_rsp.err <= !head_write_ok;
        end else begin
          o_rb_rsp.rdata[31:0]  <= head_old;
          o_rb_rsp.rdata[95:64] <= ptail_old;
        end
      end
    end
  end

  // CONTEXT RAM
  // A context write reads its line in the rb_r cycle and writes the merged line one cycle
  // later. Heads are held off in the read cycle, and a read issued in the cycle of a write to
  // the same VI takes the written line from the bypass register.
  logic                       merge_valid_r;
  logic        [VI_IDX_W-1:0] merge_index;
  logic                       ram_rd_en;
  logic        [VI_IDX_W-1:0] ram_rd_index;
  logic        [   CTX_W-1:0] ram_rd_data;
  logic        [VI_IDX_W-1:0] rd_index_r;
  logic                       rd_written_r;
  logic                       last_valid_r;
  logic        [VI_IDX_W-1:0] last_index_r;
  kh_mbx_ctx_t                last_ctx_r;
  kh_mbx_ctx_t                rd_ctx;
  kh_mbx_ctx_t                merge_ctx;

  assign o_look_block = rb_ctx_write;
  assign ram_rd_en = rb_ctx_write || i_look_valid;
  assign ram_rd_index = rb_ctx_write ? rb_index : VI_IDX_W'(i_look_vi);
  assign merge_index = VI_IDX_W'(merge_r.vi);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_valid_r <= 1'b0;
      last_valid_r  <= 1'b0;
    end else begin
      merge_valid_r <= rb_ctx_write;
      last_valid_r  <= merge_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_rd_en) begin
      rd_index_r   <= ram_rd_index;
      rd_written_r <= written_r[ram_rd_index];
    end
    if (merge_valid_r) begin
      last_index_r <= merge_index;
      last_ctx_r   <= merge_ctx;
    end
  end

  kh_ram_1r1w #(
      .DEPTH(NUM_VI),
      .WIDTH(CTX_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (merge_valid_r),
      .i_wr_addr(merge_index),
      .i_wr_data(merge_ctx),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_index),
      .o_rd_data(ram_rd_data)
  );

  // Lines never written since reset read as zero
  always_comb begin
    if (last_valid_r && last_index_r == rd_index_r) begin
      rd_ctx = last_ctx_r;
    end else if (rd_written_r) begin
      rd_ctx = kh_mbx_ctx_t'(ram_rd_data);
    end else begin
      rd_ctx = '0;
    end
  end

  assign o_look_ctx  = rd_ctx;
  assign o_fwd_valid = merge_valid_r;
  assign o_fwd_vi    = merge_r.vi;
  assign o_fwd_ctx   = merge_ctx;

  // CONTEXT MERGE
  logic ctx_enable_nxt;
  logic ctx_enable_rise;

  function automatic logic [7:0] merge_byte(input logic [7:0] old_value, input int unsigned index);
    return merge_r.wstrb[index] ? merge_r.wdata[index*8+:8] : old_value;
  endfunction

  always_comb begin
    logic [63:0] base_word;
    ctx_enable_nxt = merge_r.wstrb[CTRL_BYTE] ? merge_r.wdata[CTRL_BYTE*8] : enable_r[merge_index];
    merge_ctx.pdid = {
      merge_byte(rd_ctx.pdid[15:8], CTRL_BYTE + 3), merge_byte(rd_ctx.pdid[7:0], CTRL_BYTE + 2)
    };
    merge_ctx.asid = {
      merge_byte(rd_ctx.asid[15:8], CTRL_BYTE + 5), merge_byte(rd_ctx.asid[7:0], CTRL_BYTE + 4)
    };
    merge_ctx.log2 = merge_r.wstrb[SIZES_BYTE+1] ? merge_r.wdata[(SIZES_BYTE+1)*8+:5] : rd_ctx.log2;
    base_word = {16'b0, rd_ctx.base, 6'b0};
    for (int byte_index = 0; byte_index < 6; byte_index++) begin
      base_word[byte_index*8+:8] =
          merge_byte(base_word[byte_index*8+:8], MBX_BASE_BYTE + byte_index);
    end
    merge_ctx.base  = base_word[VA_W-1:6];
    ctx_enable_rise = ctx_enable_nxt && !enable_r[merge_index];
  end

  // PER-VI STATE
  logic [VI_IDX_W-1:0] reserve_index;
  logic [VI_IDX_W-1:0] publish_index;
  logic [VI_IDX_W-1:0] rollback_index;
  logic [VI_IDX_W-1:0] teardown_index;

  assign reserve_index  = VI_IDX_W'(i_reserve_vi);
  assign publish_index  = VI_IDX_W'(i_publish_vi);
  assign rollback_index = VI_IDX_W'(i_rollback_vi);
  assign teardown_index = VI_IDX_W'(i_teardown.vi);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= '0;
      written_r <= '0;
      for (int vi = 0; vi < NUM_VI; vi++) begin
        head_r[vi]  <= '0;
        rtail_r[vi] <= '0;
        ptail_r[vi] <= '0;
      end
    end else begin
      if (i_reserve_valid) begin
        rtail_r[reserve_index] <= rtail_r[reserve_index] + 32'd1;
      end
      if (i_publish_valid) begin
        ptail_r[publish_index] <= ptail_r[publish_index] + 32'd1;
      end
      if (i_rollback_valid) begin
        rtail_r[rollback_index] <= ptail_r[rollback_index];
      end

      if (rb_mbx && rb_r.write && head_write_ok) begin
        head_r[rb_index] <= head_new;
      end

      if (merge_valid_r) begin
        enable_r[merge_index]  <= ctx_enable_nxt;
        written_r[merge_index] <= 1'b1;
        if (ctx_enable_rise) begin
          head_r[merge_index]  <= '0;
          rtail_r[merge_index] <= '0;
          ptail_r[merge_index] <= '0;
        end
      end

      if (i_teardown.valid && 32'(i_teardown.vi) < NUM_VI) begin
        enable_r[teardown_index] <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  a_no_reserve_disabled_race :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reserve_valid && i_rollback_valid |-> i_reserve_vi != i_rollback_vi);
  a_publish_behind_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_publish_valid |-> ptail_r[publish_index] != rtail_r[publish_index]);
  a_ctx_write_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge_valid_r |-> !enable_r[merge_index]);
  a_no_head_read_on_ctx_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rb_ctx_write |-> !i_look_valid);

endmodule
