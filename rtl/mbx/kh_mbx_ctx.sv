// Per-VI mailbox context copy in a SECDED RAM, with the ENABLE and written-since-reset bits.
module kh_mbx_ctx
  import kh_pkg::*;
  import kh_mbx_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  kh_rb_req_t                i_rb_req,
    // The teardown cause does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_teardown_t              i_teardown,
    /* verilator lint_on UNUSEDSIGNAL */
    // Context read at the head flit, answered the next cycle
    output logic                      o_look_block,           // read port taken, no head this cycle
    input  logic                      i_look_valid,
    // Upper VI bits are zero below NUM_VI
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [  VI_W-1:0] i_look_vi,
    /* verilator lint_on UNUSEDSIGNAL */
    output kh_mbx_ctx_t               o_look_ctx,
    output logic                      o_look_corrected,
    output logic                      o_look_uncorrectable,
    // Context write, for packets that have already read their VI
    output logic                      o_fwd_valid,
    output logic         [  VI_W-1:0] o_fwd_vi,
    output kh_mbx_ctx_t               o_fwd_ctx,
    // Pointer words of the written VI go to zero
    output logic                      o_zero_valid,
    // Read of the context line for a merge
    output logic                      o_merge_corrected,
    output logic                      o_merge_uncorrectable,
    // ENABLE cleared by an uncorrectable word found by the unit
    input  logic                      i_disable_valid,
    input  logic         [  VI_W-1:0] i_disable_vi,
    output logic         [NUM_VI-1:0] o_enable,
    output logic         [NUM_VI-1:0] o_written
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);
  localparam int unsigned CTX_W = $bits(kh_mbx_ctx_t);

  // Byte offsets in the privileged context line
  localparam int unsigned CTRL_BYTE = 0;
  localparam int unsigned SIZES_BYTE = 16;
  localparam int unsigned MBX_BASE_BYTE = 24;

  // FLOP STATE
  logic [NUM_VI-1:0] enable_r;
  logic [NUM_VI-1:0] written_r;  // context line and pointer words hold data since reset

  assign o_enable  = enable_r;
  assign o_written = written_r;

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
  logic                rb_ctx_write;

  assign rb_index = VI_IDX_W'(rb_r.vi);
  assign rb_ctx_write = rb_r.valid && rb_r.write && rb_r.region == RB_CONTEXT &&
      32'(rb_r.vi) < NUM_VI;

  // CONTEXT RAM
  // A context write reads its line in the rb_r cycle and writes the merged line one cycle
  // later. Heads are held off in the read cycle, and a read issued in the cycle of a write to
  // the same VI takes the written line from the bypass register.
  logic                       merge_valid_r;
  logic        [VI_IDX_W-1:0] merge_index;
  logic                       ram_rd_en;
  logic        [VI_IDX_W-1:0] ram_rd_index;
  logic        [   CTX_W-1:0] ram_rd_data;
  // The read valid duplicates the request kept in rd_index_r
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       ram_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       ram_corrected;
  logic                       ram_uncorrectable;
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

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (CTX_W),
      .OUT_REG(1'b0)
  ) u_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (merge_valid_r),
      .i_wr_addr          (merge_index),
      .i_wr_data          (merge_ctx),
      .i_rd_en            (ram_rd_en),
      .i_rd_addr          (ram_rd_index),
      .o_rd_valid         (ram_rd_valid),
      .o_rd_data          (ram_rd_data),
      .o_err_corrected    (ram_corrected),
      .o_err_uncorrectable(ram_uncorrectable)
  );

  // Lines never written since reset read as zero, and their check bits mean nothing
  logic rd_bypass;
  logic rd_corrected;
  logic rd_uncorrectable;

  assign rd_bypass = last_valid_r && last_index_r == rd_index_r;
  assign rd_corrected = ram_corrected && rd_written_r && !rd_bypass;
  assign rd_uncorrectable = ram_uncorrectable && rd_written_r && !rd_bypass;

  always_comb begin
    if (rd_bypass) begin
      rd_ctx = last_ctx_r;
    end else if (rd_written_r) begin
      rd_ctx = kh_mbx_ctx_t'(ram_rd_data);
    end else begin
      rd_ctx = '0;
    end
  end

  assign o_look_ctx = rd_ctx;
  assign o_look_corrected = rd_corrected && !merge_valid_r;
  assign o_look_uncorrectable = rd_uncorrectable && !merge_valid_r;
  assign o_merge_corrected = rd_corrected && merge_valid_r;
  assign o_merge_uncorrectable = rd_uncorrectable && merge_valid_r;
  assign o_fwd_valid = merge_valid_r;
  assign o_fwd_vi = merge_r.vi;
  assign o_fwd_ctx = merge_ctx;

  // CONTEXT MERGE
  // A partial write onto a line that cannot be read merges into zeros. Software writes the
  // whole line again after such an error.
  logic        ctx_enable_nxt;
  logic        ctx_enable_rise;
  logic        merge_enable_r;
  logic        merge_written_r;
  kh_mbx_ctx_t merge_old;

  assign merge_old = rd_uncorrectable ? '0 : rd_ctx;

  function automatic logic [7:0] merge_byte(input logic [7:0] old_value, input int unsigned index);
    return merge_r.wstrb[index] ? merge_r.wdata[index*8+:8] : old_value;
  endfunction

  always_comb begin
    logic [63:0] base_word;
    ctx_enable_nxt = merge_r.wstrb[CTRL_BYTE] ? merge_r.wdata[CTRL_BYTE*8] : merge_enable_r;
    merge_ctx.pdid = {
      merge_byte(merge_old.pdid[15:8], CTRL_BYTE + 3),
      merge_byte(merge_old.pdid[7:0], CTRL_BYTE + 2)
    };
    merge_ctx.asid = {
      merge_byte(merge_old.asid[15:8], CTRL_BYTE + 5),
      merge_byte(merge_old.asid[7:0], CTRL_BYTE + 4)
    };
    merge_ctx.log2 = merge_r.wstrb[SIZES_BYTE+1] ? merge_r.wdata[(SIZES_BYTE+1)*8+:5]
                                                 : merge_old.log2;
    base_word = {16'b0, merge_old.base, 6'b0};
    for (int byte_index = 0; byte_index < 6; byte_index++) begin
      base_word[byte_index*8+:8] =
          merge_byte(base_word[byte_index*8+:8], MBX_BASE_BYTE + byte_index);
    end
    merge_ctx.base  = base_word[VA_W-1:6];
    ctx_enable_rise = ctx_enable_nxt && !merge_enable_r;
  end

  // The first write since reset and every ENABLE rise start the ring pointers at zero
  assign o_zero_valid = merge_valid_r && (ctx_enable_rise || !merge_written_r);

  // PER-VI STATE
  logic [VI_IDX_W-1:0] teardown_index;
  logic [VI_IDX_W-1:0] disable_index;

  assign teardown_index = VI_IDX_W'(i_teardown.vi);
  assign disable_index  = VI_IDX_W'(i_disable_vi);

  // The merge stage takes the ENABLE and written bits of its VI from registers loaded in the
  // read cycle with that cycle's updates applied, because the 256-way select of the flop
  // vectors in the merge cycle ran into the pointer zeroing and the decision.
  always_ff @(posedge i_clk) begin
    if (rb_ctx_write) begin
      merge_written_r <= written_r[rb_index] || (merge_valid_r && merge_index == rb_index);
      if ((i_teardown.valid && 32'(i_teardown.vi) < NUM_VI && teardown_index == rb_index) ||
          (i_disable_valid && disable_index == rb_index)) begin
        merge_enable_r <= 1'b0;
      end else if (merge_valid_r && merge_index == rb_index) begin
        merge_enable_r <= ctx_enable_nxt;
      end else begin
        merge_enable_r <= enable_r[rb_index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= '0;
      written_r <= '0;
    end else begin
      if (merge_valid_r) begin
        enable_r[merge_index]  <= ctx_enable_nxt;
        written_r[merge_index] <= 1'b1;
      end
      if (i_disable_valid) begin
        enable_r[disable_index] <= 1'b0;
      end
      if (i_teardown.valid && 32'(i_teardown.vi) < NUM_VI) begin
        enable_r[teardown_index] <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  a_ctx_write_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge_valid_r |-> !enable_r[merge_index]);
  a_no_head_read_on_ctx_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rb_ctx_write |-> !i_look_valid);
  a_merge_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge_valid_r |-> merge_enable_r == enable_r[merge_index]
      && merge_written_r == written_r[merge_index]);
  a_disable_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_disable_valid |-> 32'(i_disable_vi) < NUM_VI);

endmodule
