// Per-VI CQ context copy, ring pointers, slot reservation and the CQ_HEAD and CQ_TAIL registers.
module kh_cq_ctx
  import kh_pkg::*;
  import kh_cq_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  kh_rb_req_t                   i_rb_req,
    output kh_rb_rsp_t                   o_rb_rsp,
    input  kh_teardown_t                 i_teardown,
    // Slot reservation
    input  logic                         i_rsv_valid,
    input  logic         [     VI_W-1:0] i_rsv_vi,
    output logic                         o_rsv_ready,
    // Record lookup and index assignment
    input  logic         [     VI_W-1:0] i_rec_vi,
    output logic                         o_rec_enable,
    output logic         [   ASID_W-1:0] o_rec_asid,
    output logic         [CQ_BASE_W-1:0] o_rec_base,
    output logic         [          4:0] o_rec_log2,
    output logic         [         31:0] o_rec_index,
    input  logic                         i_rec_take,
    // Tail publication
    input  logic                         i_publish_valid,
    // Upper VI bits are zero below NUM_VI
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [     VI_W-1:0] i_publish_vi
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);

  // Byte offsets in the privileged context line
  localparam int unsigned CTRL_BYTE = 0;
  localparam int unsigned CQ_LOG2_BYTE = 18;
  localparam int unsigned CQ_BASE_BYTE = 32;

  // STATE
  logic                  enable_r[NUM_VI];
  logic [    ASID_W-1:0] asid_r  [NUM_VI];
  logic [ CQ_BASE_W-1:0] base_r  [NUM_VI];
  logic [           4:0] log2_r  [NUM_VI];
  logic [          31:0] head_r  [NUM_VI];
  logic [          31:0] wtail_r [NUM_VI];  // next record index to hand out
  logic [          31:0] ptail_r [NUM_VI];  // CQ_TAIL
  logic [CQ_SPACE_W-1:0] space_r [NUM_VI];  // ring size less (reserved - head)
  logic                  room_r  [NUM_VI];

  function automatic logic in_range(input logic [VI_W-1:0] vi);
    return 32'(vi) < NUM_VI;
  endfunction

  // RECORD LOOKUP
  logic [VI_IDX_W-1:0] rec_index;

  assign rec_index    = VI_IDX_W'(i_rec_vi);
  assign o_rec_enable = enable_r[rec_index] && in_range(i_rec_vi);
  assign o_rec_asid   = asid_r[rec_index];
  assign o_rec_base   = base_r[rec_index];
  assign o_rec_log2   = log2_r[rec_index];
  assign o_rec_index  = wtail_r[rec_index];

  // RESERVATION
  // A disabled VI takes reservations without effect, so a launcher caught by a teardown
  // never waits on a ring that will not drain.
  logic [VI_IDX_W-1:0] rsv_index;
  logic                rsv_counted;
  logic                rsv_take;

  assign rsv_index = VI_IDX_W'(i_rsv_vi);
  assign rsv_counted = in_range(i_rsv_vi) && enable_r[rsv_index];
  assign o_rsv_ready = i_rst_n && (!rsv_counted || room_r[rsv_index]);
  assign rsv_take = i_rsv_valid && o_rsv_ready && rsv_counted;

  // REGISTER BUS SNAPSHOT
  // Head and tail are read in the request cycle, so the range check has a whole cycle
  // for its two subtractions. A tail published in that cycle is missed, which can only
  // refuse a head that software has not yet been shown.
  // Privilege, channel and line are decided by kh_host_if
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rb_req_t                rb_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [VI_IDX_W-1:0] rb_index;
  logic                      rb_cq;
  logic                      rb_ctx_write;
  logic       [        31:0] snap_head_r;
  logic       [        31:0] snap_ptail_r;
  logic       [        31:0] head_new;
  logic       [        31:0] head_diff;
  logic       [        31:0] head_limit;
  logic                      head_write_ok;
  logic                      head_commit;
  logic                      ctx_enable_rise;

  assign rb_index = VI_IDX_W'(rb_r.vi);
  assign rb_cq = rb_r.valid && rb_r.region == RB_CQ && in_range(rb_r.vi);
  assign rb_ctx_write = rb_r.valid && rb_r.write && rb_r.region == RB_CONTEXT && in_range(rb_r.vi);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_r <= '0;
    end else begin
      rb_r <= i_rb_req;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [VI_IDX_W-1:0] snap_index;
    logic                same_vi;
    snap_index = VI_IDX_W'(i_rb_req.vi);
    same_vi = rb_r.vi == i_rb_req.vi;
    snap_head_r  <= head_r[snap_index];
    snap_ptail_r <= ptail_r[snap_index];
    if (same_vi && head_commit) begin
      snap_head_r <= head_new;
    end
    if (same_vi && rb_ctx_write && ctx_enable_rise) begin
      snap_head_r  <= '0;
      snap_ptail_r <= '0;
    end
  end

  // HEAD WRITE CHECK
  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      head_new[byte_index*8+:8] = rb_r.wstrb[byte_index] ? rb_r.wdata[byte_index*8+:8]
                                                         : snap_head_r[byte_index*8+:8];
    end
  end

  // The new head must lie between the old head and the published tail
  assign head_diff = head_new - snap_head_r;
  assign head_limit = snap_ptail_r - snap_head_r;
  assign head_write_ok = head_diff <= head_limit;
  assign head_commit = rb_cq && rb_r.write && head_write_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rb_rsp <= '0;
    end else begin
      o_rb_rsp <= '0;
      if (rb_cq) begin
        if (rb_r.write) begin
          o_rb_rsp.err <= !head_write_ok;
        end else begin
          o_rb_rsp.rdata[31:0]  <= snap_head_r;
          o_rb_rsp.rdata[95:64] <= snap_ptail_r;
        end
      end
    end
  end

  // Freed slots return to the reservation count one cycle after the head moves
  logic                  credit_valid_r;
  logic [  VI_IDX_W-1:0] credit_index_r;
  logic [CQ_SPACE_W-1:0] credit_diff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_valid_r <= 1'b0;
      credit_index_r <= '0;
      credit_diff_r  <= '0;
    end else begin
      credit_valid_r <= head_commit && head_diff != '0;
      credit_index_r <= rb_index;
      credit_diff_r  <= CQ_SPACE_W'(head_diff);
    end
  end

  // CONTEXT SNOOP
  logic                 ctx_enable_nxt;
  logic [   ASID_W-1:0] ctx_asid_nxt;
  logic [CQ_BASE_W-1:0] ctx_base_nxt;
  logic [          4:0] ctx_log2_nxt;

  function automatic logic [7:0] merge_byte(input logic [7:0] old_value, input int unsigned index);
    return rb_r.wstrb[index] ? rb_r.wdata[index*8+:8] : old_value;
  endfunction

  always_comb begin
    logic [63:0] base_word;
    logic [ 4:0] log2_written;
    ctx_enable_nxt = rb_r.wstrb[CTRL_BYTE] ? rb_r.wdata[CTRL_BYTE*8] : enable_r[rb_index];
    ctx_asid_nxt = {
      merge_byte(asid_r[rb_index][15:8], CTRL_BYTE + 5),
      merge_byte(asid_r[rb_index][7:0], CTRL_BYTE + 4)
    };

    // Sizes above the specified 16 are held at 16
    log2_written = rb_r.wdata[CQ_LOG2_BYTE*8+:5];
    if (32'(log2_written) > CQ_MAX_LOG2) begin
      log2_written = 5'(CQ_MAX_LOG2);
    end
    ctx_log2_nxt = rb_r.wstrb[CQ_LOG2_BYTE] ? log2_written : log2_r[rb_index];

    base_word = {16'b0, base_r[rb_index], 5'b0};
    for (int byte_index = 0; byte_index < 6; byte_index++) begin
      base_word[byte_index*8+:8] =
          merge_byte(base_word[byte_index*8+:8], CQ_BASE_BYTE + byte_index);
    end
    ctx_base_nxt = base_word[VA_W-1:5];
    ctx_enable_rise = ctx_enable_nxt && !enable_r[rb_index];
  end

  // PER-VI STATE
  logic [  VI_IDX_W-1:0] publish_index;
  logic [  VI_IDX_W-1:0] teardown_index;
  logic [CQ_SPACE_W-1:0] rsv_space;
  logic [CQ_SPACE_W-1:0] credit_space;

  assign publish_index = VI_IDX_W'(i_publish_vi);
  assign teardown_index = VI_IDX_W'(i_teardown.vi);
  assign credit_space = space_r[credit_index_r] + credit_diff_r;
  assign rsv_space = space_r[rsv_index] - CQ_SPACE_W'(1) +
      ((credit_valid_r && credit_index_r == rsv_index) ? credit_diff_r : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int vi = 0; vi < NUM_VI; vi++) begin
        enable_r[vi] <= 1'b0;
        asid_r[vi]   <= '0;
        base_r[vi]   <= '0;
        log2_r[vi]   <= '0;
        head_r[vi]   <= '0;
        wtail_r[vi]  <= '0;
        ptail_r[vi]  <= '0;
        space_r[vi]  <= '0;
        room_r[vi]   <= 1'b0;
      end
    end else begin
      if (i_rec_take) begin
        wtail_r[rec_index] <= wtail_r[rec_index] + 32'd1;
      end
      if (i_publish_valid) begin
        ptail_r[publish_index] <= ptail_r[publish_index] + 32'd1;
      end
      if (head_commit) begin
        head_r[rb_index] <= head_new;
      end

      if (credit_valid_r) begin
        space_r[credit_index_r] <= credit_space;
        room_r[credit_index_r]  <= 1'b1;
      end
      if (rsv_take) begin
        space_r[rsv_index] <= rsv_space;
        room_r[rsv_index]  <= rsv_space != '0;
      end

      if (rb_ctx_write) begin
        enable_r[rb_index] <= ctx_enable_nxt;
        asid_r[rb_index]   <= ctx_asid_nxt;
        base_r[rb_index]   <= ctx_base_nxt;
        log2_r[rb_index]   <= ctx_log2_nxt;
        if (ctx_enable_rise) begin
          head_r[rb_index]  <= '0;
          wtail_r[rb_index] <= '0;
          ptail_r[rb_index] <= '0;
          space_r[rb_index] <= CQ_SPACE_W'(1) << ctx_log2_nxt;
          room_r[rb_index]  <= 1'b1;
        end
      end

      if (i_teardown.valid && in_range(i_teardown.vi)) begin
        enable_r[teardown_index] <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  a_ctx_write_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rb_ctx_write |-> !enable_r[rb_index]);
  a_publish_behind_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_publish_valid |-> ptail_r[publish_index] != wtail_r[publish_index]);
  a_record_was_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_take |-> (wtail_r[rec_index] - head_r[rec_index]) <
      ((32'd1 << log2_r[rec_index]) - 32'(space_r[rec_index])));
  a_space_within_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsv_take |-> 32'(space_r[rsv_index]) <= (32'd1 << log2_r[rsv_index]));
  a_room_matches_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsv_counted |-> room_r[rsv_index] == (space_r[rsv_index] != '0));
  a_reserve_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rsv_ready);

endmodule
