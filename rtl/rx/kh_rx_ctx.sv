// Receive copy of the per-VI enable, PDID and ASID, kept by snooping context writes.
module kh_rx_ctx
  import kh_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Only context-line writes are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_rb_req_t                i_rb_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kh_teardown_t              i_teardown,
    // Head intake read, with a write of this cycle folded in
    input  logic         [  VI_W-1:0] i_head_vi,
    output logic         [PDID_W-1:0] o_head_pdid,
    output logic         [ASID_W-1:0] o_head_asid,
    // Decision read, cleared by a teardown pulse of this cycle
    input  logic         [  VI_W-1:0] i_dec_vi,
    output logic                      o_dec_enable,
    // VC1 decision read, cleared by a teardown pulse of this cycle
    input  logic         [  VI_W-1:0] i_vc1_vi,
    output logic                      o_vc1_enable,
    // Read chunk open, cleared by a teardown pulse of this cycle
    input  logic         [  VI_W-1:0] i_open_vi,
    output logic                      o_open_enable,
    // Context write of this cycle, for copies held elsewhere
    output logic                      o_wr_valid,
    output logic         [  VI_W-1:0] o_wr_vi,
    output logic         [PDID_W-1:0] o_wr_pdid,
    output logic         [       1:0] o_wr_pdid_strb,
    output logic         [ASID_W-1:0] o_wr_asid,
    output logic         [       1:0] o_wr_asid_strb
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);

  // CTX_CTRL bytes: ENABLE in byte 0, PDID in bytes 2..3, ASID in bytes 4..5
  localparam int unsigned ENABLE_BYTE = 0;
  localparam int unsigned PDID_BYTE = 2;
  localparam int unsigned ASID_BYTE = 4;

  logic [  NUM_VI-1:0] enable_r;
  logic [  PDID_W-1:0] pdid_r      [NUM_VI];
  logic [  ASID_W-1:0] asid_r      [NUM_VI];

  logic                wr;
  logic [VI_IDX_W-1:0] wr_index;
  logic                wr_in_range;

  assign wr = i_rb_req.valid && i_rb_req.write && i_rb_req.region == RB_CONTEXT;
  assign wr_in_range = 32'(i_rb_req.vi) < NUM_VI;
  assign wr_index = VI_IDX_W'(i_rb_req.vi);

  assign o_wr_valid = wr && wr_in_range;
  assign o_wr_vi = i_rb_req.vi;
  assign o_wr_pdid = i_rb_req.wdata[PDID_BYTE*8+:PDID_W];
  assign o_wr_pdid_strb = i_rb_req.wstrb[PDID_BYTE+:2];
  assign o_wr_asid = i_rb_req.wdata[ASID_BYTE*8+:ASID_W];
  assign o_wr_asid_strb = i_rb_req.wstrb[ASID_BYTE+:2];

  function automatic logic [15:0] merge16(input logic [15:0] old, input logic [15:0] data,
                                          input logic [1:0] strb);
    return {strb[1] ? data[15:8] : old[15:8], strb[0] ? data[7:0] : old[7:0]};
  endfunction

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      for (int vi = 0; vi < NUM_VI; vi++) begin
        pdid_r[vi] <= '0;
        asid_r[vi] <= '0;
      end
    end else begin
      if (o_wr_valid) begin
        if (i_rb_req.wstrb[ENABLE_BYTE]) begin
          enable_r[wr_index] <= i_rb_req.wdata[ENABLE_BYTE*8];
        end
        pdid_r[wr_index] <= merge16(pdid_r[wr_index], o_wr_pdid, o_wr_pdid_strb);
        asid_r[wr_index] <= merge16(asid_r[wr_index], o_wr_asid, o_wr_asid_strb);
      end
      // Teardown wins over a context write of the same cycle
      if (i_teardown.valid && 32'(i_teardown.vi) < NUM_VI) begin
        enable_r[VI_IDX_W'(i_teardown.vi)] <= 1'b0;
      end
    end
  end

  // READS
  logic [VI_IDX_W-1:0] head_index;
  logic [VI_IDX_W-1:0] dec_index;
  logic                head_bypass;

  assign head_index  = VI_IDX_W'(i_head_vi);
  assign dec_index   = VI_IDX_W'(i_dec_vi);
  assign head_bypass = o_wr_valid && i_rb_req.vi == i_head_vi;

  always_comb begin
    o_head_pdid = pdid_r[head_index];
    o_head_asid = asid_r[head_index];
    if (head_bypass) begin
      o_head_pdid = merge16(o_head_pdid, o_wr_pdid, o_wr_pdid_strb);
      o_head_asid = merge16(o_head_asid, o_wr_asid, o_wr_asid_strb);
    end
  end

  assign o_dec_enable = enable_r[dec_index] && 32'(i_dec_vi) < NUM_VI
      && !(i_teardown.valid && i_teardown.vi == i_dec_vi);

  assign o_vc1_enable = enable_r[VI_IDX_W'(i_vc1_vi)] && 32'(i_vc1_vi) < NUM_VI
      && !(i_teardown.valid && i_teardown.vi == i_vc1_vi);

  assign o_open_enable = enable_r[VI_IDX_W'(i_open_vi)] && 32'(i_open_vi) < NUM_VI
      && !(i_teardown.valid && i_teardown.vi == i_open_vi);

  // ASSERTIONS
  a_teardown_disables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_teardown.valid && 32'(i_teardown.vi) < NUM_VI |=> !enable_r[VI_IDX_W'($past(
      i_teardown.vi
  ))]);

endmodule
