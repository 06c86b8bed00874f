// Publication checks on kh_mbx_pend: in-order tail, one end for every reserved slot.
module kh_chk_mbx_pend
  import kh_pkg::*;
#(
    parameter int unsigned NUM_PEND = 32,
    parameter int unsigned SEQ_W = 32,
    localparam int unsigned PEND_W = $clog2(NUM_PEND)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_alloc_valid,
    input logic          [  VI_W-1:0] alloc_vi,
    input logic          [ SEQ_W-1:0] i_alloc_seq,
    input logic          [PEND_W-1:0] o_alloc_index,
    input logic                       i_b_valid,
    input kh_mem_bresp_t              i_b,
    input logic                       i_publish_ready,
    input logic                       i_nack_ready,
    input logic                       o_publish_valid,
    input logic          [PEND_W-1:0] publish_index,
    input logic          [ SEQ_W-1:0] o_publish_seq,
    input logic                       o_nack_valid,
    input logic          [PEND_W-1:0] nack_index,
    input logic                       o_rollback_valid,
    input logic          [ SEQ_W-1:0] o_rollback_seq
);

  // RESERVED SLOTS
  logic [NUM_PEND-1:0] live_r;
  logic [NUM_PEND-1:0] written_r;  // write response without a fault
  logic [NUM_PEND-1:0] answered_r;
  logic [NUM_PEND-1:0][NUM_PEND-1:0] before_r;  // live slots of the same VI reserved earlier
  logic [NUM_PEND-1:0][VI_W-1:0] vi_r;
  logic [NUM_PEND-1:0][SEQ_W-1:0] seq_r;
  logic [NUM_PEND-1:0] ended;
  logic [NUM_PEND-1:0] same_vi;
  logic [PEND_W-1:0] b_entry;

  assign b_entry = PEND_W'(i_b.tag);

  always_comb begin
    ended = '0;
    if (o_publish_valid) begin
      ended[publish_index] = 1'b1;
    end
    if (o_nack_valid) begin
      ended[nack_index] = 1'b1;
    end
    for (int entry = 0; entry < NUM_PEND; entry++) begin
      same_vi[entry] = live_r[entry] && vi_r[entry] == alloc_vi;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= '0;
      written_r  <= '0;
      answered_r <= '0;
      before_r   <= '0;
    end else begin
      live_r <= live_r & ~ended;
      for (int entry = 0; entry < NUM_PEND; entry++) begin
        before_r[entry] <= before_r[entry] & ~ended;
      end
      if (i_b_valid) begin
        answered_r[b_entry] <= 1'b1;
        written_r[b_entry]  <= i_b.fault == MFLT_NONE;
      end
      if (i_alloc_valid) begin
        live_r[o_alloc_index]     <= 1'b1;
        written_r[o_alloc_index]  <= 1'b0;
        answered_r[o_alloc_index] <= 1'b0;
        before_r[o_alloc_index]   <= same_vi & ~ended;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      vi_r[o_alloc_index]  <= alloc_vi;
      seq_r[o_alloc_index] <= i_alloc_seq;
    end
  end

  // Cycles in a row with both answer paths ready, no accept and every slot write answered
  logic [$clog2(NUM_PEND+1):0] settled_r;
  logic                        settled;

  assign settled = i_publish_ready && i_nack_ready && !i_alloc_valid &&
      (live_r & ~answered_r) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !settled) begin
      settled_r <= '0;
    end else if (32'(settled_r) < NUM_PEND) begin
      settled_r <= settled_r + 1'b1;
    end
  end

  // ASSERTIONS
  a_publish_after_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_publish_valid |-> live_r[publish_index] && written_r[publish_index]);
  a_publish_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_publish_valid |-> before_r[publish_index] == '0 &&
      o_publish_seq == seq_r[publish_index]);
  a_rollback_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_nack_valid |-> live_r[nack_index] && answered_r[nack_index]);
  a_rollback_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rollback_valid |-> o_rollback_seq == seq_r[nack_index]);
  a_one_end_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_publish_valid && o_nack_valid |-> publish_index != nack_index);
  a_slots_end_when_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(settled_r) == NUM_PEND |-> live_r == '0);
  a_slot_ended_before_reuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !live_r[o_alloc_index]);

endmodule

bind kh_mbx_pend kh_chk_mbx_pend #(
    .NUM_PEND(NUM_PEND),
    .SEQ_W   (PTR_W)
) u_chk_mbx_pend (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_alloc_valid   (i_alloc_valid),
    .alloc_vi        (i_alloc_msg.vi),
    .i_alloc_seq     (i_alloc_seq),
    .o_alloc_index   (o_alloc_index),
    .i_b_valid       (i_b_valid),
    .i_b             (i_b),
    .i_publish_ready (i_publish_ready),
    .i_nack_ready    (i_nack_ready),
    .o_publish_valid (o_publish_valid),
    .publish_index   (publish_index),
    .o_publish_seq   (o_publish_seq),
    .o_nack_valid    (o_nack_valid),
    .nack_index      (nack_index),
    .o_rollback_valid(o_rollback_valid),
    .o_rollback_seq  (o_rollback_seq)
);
