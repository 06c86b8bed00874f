// Answer checks on kh_rx_wr: an ACK or NACK leaves only after every write response of its packet.
module kh_chk_rx_wr
  import kh_pkg::*;
#(
    parameter  int unsigned NUM_ENTRY = 16,
    localparam int unsigned ENTRY_W   = $clog2(NUM_ENTRY)
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           job_push,
    input logic          [   ENTRY_W-1:0] alloc_entry,
    input logic          [           5:0] job_line,      // line of the VA within its 4 KiB page
    input logic          [FLIT_CNT_W-1:0] job_beats,
    input logic                           i_b_valid,
    input kh_mem_bresp_t                  i_b,
    input logic                           o_done_valid,
    input logic          [   ENTRY_W-1:0] done_entry,
    input logic                           o_done_nack
);

  localparam int unsigned PAGE_BEATS = 64;

  // PACKETS IN FLIGHT
  // Bursts a packet needs, two when it crosses a 4 KiB boundary, and the responses seen
  logic [NUM_ENTRY-1:0] live_r;
  logic [NUM_ENTRY-1:0] bad_r;
  logic [NUM_ENTRY-1:0][1:0] need_r;
  logic [NUM_ENTRY-1:0][1:0] got_r;
  logic [1:0] job_bursts;
  logic [ENTRY_W-1:0] b_entry;

  assign job_bursts = 32'(job_line) + 32'(job_beats) > PAGE_BEATS ? 2'd2 : 2'd1;
  assign b_entry = i_b.tag[ENTRY_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      bad_r  <= '0;
      need_r <= '0;
      got_r  <= '0;
    end else begin
      if (o_done_valid) begin
        live_r[done_entry] <= 1'b0;
      end
      if (i_b_valid) begin
        got_r[b_entry] <= got_r[b_entry] + 1'b1;
        if (i_b.fault != MFLT_NONE) begin
          bad_r[b_entry] <= 1'b1;
        end
      end
      if (job_push) begin
        live_r[alloc_entry] <= 1'b1;
        bad_r[alloc_entry]  <= 1'b0;
        need_r[alloc_entry] <= job_bursts;
        got_r[alloc_entry]  <= '0;
      end
    end
  end

  // ASSERTIONS
  a_answer_after_responses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid |-> live_r[done_entry] && got_r[done_entry] == need_r[done_entry]);
  a_ack_after_responses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !o_done_nack |-> !bad_r[done_entry]);

endmodule

bind kh_rx_wr kh_chk_rx_wr #(
    .NUM_ENTRY(RX_NUM_ENTRY)
) u_chk_rx_wr (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .job_push    (job_push),
    .alloc_entry (alloc_entry),
    .job_line    (i_job.va[11:6]),
    .job_beats   (i_job.beats),
    .i_b_valid   (i_b_valid),
    .i_b         (i_b),
    .o_done_valid(o_done_valid),
    .done_entry  (done_entry),
    .o_done_nack (o_done.nack)
);
