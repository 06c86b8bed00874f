// Per-VI mailbox context copy, ring pointers and the MBX_HEAD and MBX_TAIL registers.
module kh_mbx_ctx
  import kh_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  kh_rb_req_t                i_rb_req,
    output kh_rb_rsp_t                o_rb_rsp,
    input  kh_teardown_t              i_teardown,
    // Lookup for the next decision
    // Upper VI bits are zero below NUM_VI
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [  VI_W-1:0] i_rd_vi,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_rd_enable,
    output logic         [PDID_W-1:0] o_rd_pdid,
    output logic         [ASID_W-1:0] o_rd_asid,
    output logic         [  VA_W-7:0] o_rd_base,
    output logic         [       4:0] o_rd_log2,
    output logic         [      31:0] o_rd_head,
    output logic         [      31:0] o_rd_rtail,
    // Pointer updates
    input  logic                      i_reserve_valid,
    input  logic         [  VI_W-1:0] i_reserve_vi,
    input  logic                      i_publish_valid,
    // Upper VI bits are zero below NUM_VI
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [  VI_W-1:0] i_publish_vi,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_rollback_valid,
    input  logic         [  VI_W-1:0] i_rollback_vi
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);
  localparam int unsigned BASE_W = VA_W - 6;

  // Byte offsets in the privileged context line
  localparam int unsigned CTRL_BYTE = 0;
  localparam int unsigned SIZES_BYTE = 16;
  localparam int unsigned MBX_BASE_BYTE = 24;

  // STATE
  logic                enable_r [NUM_VI];
  logic [  PDID_W-1:0] pdid_r   [NUM_VI];
  logic [  ASID_W-1:0] asid_r   [NUM_VI];
  logic [  BASE_W-1:0] base_r   [NUM_VI];
  logic [         4:0] log2_r   [NUM_VI];
  logic [        31:0] head_r   [NUM_VI];
  logic [        31:0] rtail_r  [NUM_VI];
  logic [        31:0] ptail_r  [NUM_VI];

  // LOOKUP
  logic [VI_IDX_W-1:0] rd_index;

  assign rd_index    = VI_IDX_W'(i_rd_vi);
  assign o_rd_enable = enable_r[rd_index];
  assign o_rd_pdid   = pdid_r[rd_index];
  assign o_rd_asid   = asid_r[rd_index];
  assign o_rd_base   = base_r[rd_index];
  assign o_rd_log2   = log2_r[rd_index];
  assign o_rd_head   = head_r[rd_index];
  assign o_rd_rtail  = rtail_r[rd_index];

  // REGISTER BUS STAGE
  // Privilege, channel and line are decided by kh_host_if
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rb_req_t rb_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       rb_in_range;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_r <= '0;
    end else begin
      rb_r <= i_rb_req;
    end
  end

  logic [VI_IDX_W-1:0] rb_index;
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

  // CONTEXT SNOOP
  logic              ctx_enable_nxt;
  logic [PDID_W-1:0] ctx_pdid_nxt;
  logic [ASID_W-1:0] ctx_asid_nxt;
  logic [BASE_W-1:0] ctx_base_nxt;
  logic [       4:0] ctx_log2_nxt;
  logic              ctx_enable_rise;

  function automatic logic [7:0] merge_byte(input logic [7:0] old_value, input int unsigned index);
    return rb_r.wstrb[index] ? rb_r.wdata[index*8+:8] : old_value;
  endfunction

  always_comb begin
    logic [63:0] base_word;
    ctx_enable_nxt = rb_r.wstrb[CTRL_BYTE] ? rb_r.wdata[CTRL_BYTE*8] : enable_r[rb_index];
    ctx_pdid_nxt = {
      merge_byte(pdid_r[rb_index][15:8], CTRL_BYTE + 3),
      merge_byte(pdid_r[rb_index][7:0], CTRL_BYTE + 2)
    };
    ctx_asid_nxt = {
      merge_byte(asid_r[rb_index][15:8], CTRL_BYTE + 5),
      merge_byte(asid_r[rb_index][7:0], CTRL_BYTE + 4)
    };
    ctx_log2_nxt = rb_r.wstrb[SIZES_BYTE+1] ? rb_r.wdata[(SIZES_BYTE+1)*8+:5] : log2_r[rb_index];
    base_word = {16'b0, base_r[rb_index], 6'b0};
    for (int byte_index = 0; byte_index < 6; byte_index++) begin
      base_word[byte_index*8+:8] =
          merge_byte(base_word[byte_index*8+:8], MBX_BASE_BYTE + byte_index);
    end
    ctx_base_nxt = base_word[VA_W-1:6];
    ctx_enable_rise = ctx_enable_nxt && !enable_r[rb_index];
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
      for (int vi = 0; vi < NUM_VI; vi++) begin
        enable_r[vi] <= 1'b0;
        pdid_r[vi]   <= '0;
        asid_r[vi]   <= '0;
        base_r[vi]   <= '0;
        log2_r[vi]   <= '0;
        head_r[vi]   <= '0;
        rtail_r[vi]  <= '0;
        ptail_r[vi]  <= '0;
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

      if (rb_ctx_write) begin
        enable_r[rb_index] <= ctx_enable_nxt;
        pdid_r[rb_index]   <= ctx_pdid_nxt;
        asid_r[rb_index]   <= ctx_asid_nxt;
        base_r[rb_index]   <= ctx_base_nxt;
        log2_r[rb_index]   <= ctx_log2_nxt;
        if (ctx_enable_rise) begin
          head_r[rb_index]  <= '0;
          rtail_r[rb_index] <= '0;
          ptail_r[rb_index] <= '0;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rb_ctx_write |-> !enable_r[rb_index]);

endmodule
