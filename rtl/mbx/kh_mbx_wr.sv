// Mailbox slot writes: payload per buffer slot, slot address stage, AW and the W beat queue.
module kh_mbx_wr
  import kh_pkg::*;
  import kh_mbx_pkg::*;
#(
    parameter  int unsigned NUM_SLOT = MBX_NUM_SLOT,
    localparam int unsigned SLOT_W   = $clog2(NUM_SLOT),
    localparam int unsigned COUNT_W  = $clog2(NUM_SLOT + 1),
    localparam int unsigned PEND_W   = $clog2(MBX_NUM_PEND)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Packet intake
    input  logic                        i_head_take,
    input  logic          [ SLOT_W-1:0] i_head_slot,
    input  logic          [        6:0] i_head_len,               // payload bytes, at most 64
    input  logic                        i_beat_take,
    input  logic          [ SLOT_W-1:0] i_beat_slot,
    input  logic          [ DATA_W-1:0] i_beat,
    // Accepted packet
    input  logic                        i_accept,
    input  logic          [ SLOT_W-1:0] i_accept_slot,
    input  logic          [ PEND_W-1:0] i_accept_tag,
    input  logic          [  PTR_W-1:0] i_accept_seq,
    // Only the base, ring size and ASID are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_mbx_ctx_t                 i_slot_ctx   [NUM_SLOT],
    /* verilator lint_on UNUSEDSIGNAL */
    // Decided slots, oldest first from the release pointer
    input  logic          [COUNT_W-1:0] i_decided,
    output logic                        o_release,
    // Memory port
    output logic                        o_aw_valid,
    input  logic                        i_aw_ready,
    output kh_mem_req_t                 o_aw,
    output logic                        o_w_valid,
    input  logic                        i_w_ready,
    output kh_mem_wbeat_t               o_w
);

  localparam int unsigned BASE_W = VA_W - 6;

  // SLOT STATE
  logic [  DATA_W-1:0] payload_r     [NUM_SLOT];
  logic [         6:0] len_r         [NUM_SLOT];
  logic [  PEND_W-1:0] tag_r         [NUM_SLOT];
  logic [   PTR_W-1:0] seq_r         [NUM_SLOT];
  logic [  BASE_W-1:0] line_r        [NUM_SLOT];  // slot address, 64-byte units
  logic [NUM_SLOT-1:0] accept_r;
  logic [NUM_SLOT-1:0] addr_ok_r;
  logic [  SLOT_W-1:0] out_ptr_r;
  logic [  SLOT_W-1:0] queue_ptr_r;
  logic [ COUNT_W-1:0] queue_ahead_r;

  // Pad bytes past the length go out as zeros
  logic [  DATA_W-1:0] byte_mask;

  always_comb begin
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      byte_mask[byte_index*8+:8] = {8{32'(byte_index) < 32'(len_r[i_beat_slot])}};
    end
  end

  // SLOT ADDRESS STAGE
  logic              addr_valid_r;
  logic [SLOT_W-1:0] addr_slot_r;
  logic [ PTR_W-1:0] slot_index;

  assign slot_index = seq_r[addr_slot_r] & ((32'd1 << i_slot_ctx[addr_slot_r].log2) - 32'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_valid_r <= 1'b0;
      addr_slot_r  <= '0;
    end else begin
      addr_valid_r <= i_accept;
      addr_slot_r  <= i_accept_slot;
    end
  end

  // W BEAT QUEUE
  // Each accepted slot's beat is copied into the queue in slot order, and the slot is freed
  // once its AW has been taken. The memory port sends W in AW order, so beats can wait here
  // behind a long bulk write while the buffer slots take new packets and their AWs go out.
  logic [SLOT_W-1:0] queue_slot;
  logic              queue_have;
  logic              queue_push;
  logic              queue_ready;
  logic              queue_step;
  logic [DATA_W-1:0] queue_data;

  assign queue_slot = queue_ptr_r;
  assign queue_have = queue_ahead_r < i_decided;
  assign queue_push = queue_have && accept_r[queue_slot] && queue_ready;
  assign queue_step = queue_have && (!accept_r[queue_slot] || queue_ready);

  kh_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(MBX_NUM_BEAT)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_push),
      .o_ready(queue_ready),
      .i_data (payload_r[queue_slot]),
      .o_valid(o_w_valid),
      .i_ready(i_w_ready),
      .o_data (queue_data),
      // verilator lint_off PINCONNECTEMPTY
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // WRITE OUT
  // The oldest slot offers its AW once its beat is queued and its line address is known
  logic [SLOT_W-1:0] out_slot;
  logic              out_have;
  logic              out_queued;
  logic              aw_fire;

  assign out_slot = out_ptr_r;
  assign out_have = i_decided != '0;
  assign out_queued = queue_ahead_r != '0;
  assign o_aw_valid = out_have && out_queued && accept_r[out_slot] && addr_ok_r[out_slot];
  assign aw_fire = o_aw_valid && i_aw_ready;
  assign o_release = out_have && out_queued && (!accept_r[out_slot] || aw_fire);

  always_comb begin
    o_aw = '0;
    o_aw.addr = {line_r[out_slot], 6'b0};
    o_aw.len = '0;
    o_aw.asid = i_slot_ctx[out_slot].asid;
    o_aw.tag = MEM_CLIENT_TAG_W'(tag_r[out_slot]);
    o_w.data = queue_data;
    o_w.strb = '1;
    o_w.last = 1'b1;
  end

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r      <= '0;
      addr_ok_r     <= '0;
      out_ptr_r     <= '0;
      queue_ptr_r   <= '0;
      queue_ahead_r <= '0;
    end else begin
      if (i_head_take) begin
        accept_r[i_head_slot]  <= 1'b0;
        addr_ok_r[i_head_slot] <= 1'b0;
      end
      if (i_accept) begin
        accept_r[i_accept_slot] <= 1'b1;
      end
      if (addr_valid_r) begin
        addr_ok_r[addr_slot_r] <= 1'b1;
      end
      if (queue_step) begin
        queue_ptr_r <= queue_ptr_r + 1'b1;
      end
      if (o_release) begin
        out_ptr_r <= out_ptr_r + 1'b1;
      end
      queue_ahead_r <= queue_ahead_r + COUNT_W'(queue_step) - COUNT_W'(o_release);
    end
  end

  // DATA
  always_ff @(posedge i_clk) begin
    if (i_head_take) begin
      len_r[i_head_slot]     <= i_head_len;
      payload_r[i_head_slot] <= '0;
    end else if (i_beat_take) begin
      payload_r[i_beat_slot] <= i_beat & byte_mask;
    end
    if (i_accept) begin
      tag_r[i_accept_slot] <= i_accept_tag;
      seq_r[i_accept_slot] <= i_accept_seq;
    end
    if (addr_valid_r) begin
      line_r[addr_slot_r] <= i_slot_ctx[addr_slot_r].base + BASE_W'(slot_index);
    end
  end

  // ASSERTIONS
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));
  a_address_before_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> addr_ok_r[out_slot]);
  a_queue_within_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_ahead_r <= i_decided);
  a_queue_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_ptr_r == SLOT_W'(out_ptr_r + SLOT_W'(queue_ahead_r)));

endmodule
