// VC1 ingress slot checks: no slot is lost or used twice.
module kh_chk_net_vc1_ingress #(
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned SLOT_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [  DEPTH-1:0] free,
    input logic               ram_push,
    input logic [ SLOT_W-1:0] push_slot,
    input logic               ram_read,
    input logic [ SLOT_W-1:0] read_slot,
    input logic [COUNT_W-1:0] data_queue_count,
    input logic [COUNT_W-1:0] answer_queue_count,
    input logic [        1:0] data_buf_count,
    input logic [        1:0] answer_buf_count,
    input logic [        1:0] inflight,
    input logic [COUNT_W-1:0] count
);

  // SLOTS HELD BY THE QUEUES
  logic [DEPTH-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (ram_push && push_slot == SLOT_W'(slot)) begin
          held_r[slot] <= 1'b1;
        end else if (ram_read && read_slot == SLOT_W'(slot)) begin
          held_r[slot] <= 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
  a_slot_taken_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_push |-> !held_r[push_slot]);
  a_slot_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_read |-> held_r[read_slot]);
  a_free_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free == ~held_r);
  a_held_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'($countones(
      held_r
  )) == 32'(data_queue_count) + 32'(answer_queue_count));
  a_flits_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) == 32'($countones(
      held_r
  )) + 32'(inflight[0]) + 32'(inflight[1]) + 32'(data_buf_count) + 32'(answer_buf_count));

endmodule

bind kh_net_vc1_ingress kh_chk_net_vc1_ingress #(
    .DEPTH(DEPTH)
) u_chk_vc1_ingress (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .free              (free_r),
    .ram_push          (ram_push),
    .push_slot         (free_slot),
    .ram_read          (ram_read),
    .read_slot         (read_slot),
    .data_queue_count  (g_class[0].queue_count),
    .answer_queue_count(g_class[1].queue_count),
    .data_buf_count    (buf_count_r[0]),
    .answer_buf_count  (buf_count_r[1]),
    .inflight          (inflight_r),
    .count             (count_r)
);
