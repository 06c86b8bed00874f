// Descriptor and cancel output queues, ring room claims and the teardown drain counts.
module kh_tx_out
  import kh_pkg::*;
  import kh_tx_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_td_start,
    output logic o_td_busy,

    input  logic                         i_desc_push,
    output logic                         o_desc_room,
    input  kh_tx_desc_t                  i_desc,
    input  logic                         i_payload_push,  // the descriptor carries payload beats
    output logic                         o_claim_valid,
    output logic                         o_claim_vc,
    output logic        [FLIT_CNT_W-1:0] o_claim_flits,
    output logic                         o_desc_valid,
    input  logic                         i_desc_ready,
    output kh_tx_desc_t                  o_desc,

    input  logic       i_cancel_push,
    output logic       o_cancel_room,
    input  kh_cancel_t i_cancel,
    output logic       o_cancel_valid,
    input  logic       i_cancel_ready,
    output kh_cancel_t o_cancel,

    input logic i_last_pop  // last payload beat taken at the port
);

  // ROOM CLAIM
  // Each launched descriptor claims its flits in the kh_fmt ring of its VC as it is pushed,
  // so every descriptor in the queue can drain.
  always_comb begin
    o_claim_valid = i_desc_push;
    o_claim_vc = i_desc.opcode == OP_READ_RESP || i_desc.opcode == OP_READ_ERR;
    o_claim_flits = FLIT_CNT_W'(1);
    if (i_desc.opcode == OP_WRITE || i_desc.opcode == OP_READ_RESP) begin
      o_claim_flits = payload_flits(i_desc.va[5:0], i_desc.len) + FLIT_CNT_W'(1);
    end
  end

  // QUEUES
  logic [1:0] desc_count;
  logic [1:0] cancel_count;

  kh_fifo #(
      .WIDTH($bits(kh_tx_desc_t)),
      .DEPTH(2)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_desc_push),
      .o_ready(o_desc_room),
      .i_data (i_desc),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(desc_count)
  );

  kh_fifo #(
      .WIDTH($bits(kh_cancel_t)),
      .DEPTH(2)
  ) u_cancel_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cancel_push),
      .o_ready(o_cancel_room),
      .i_data (i_cancel),
      .o_valid(o_cancel_valid),
      .i_ready(i_cancel_ready),
      .o_data (o_cancel),
      .o_count(cancel_count)
  );

  // TEARDOWN DRAIN
  // Launched packets carry no VI here, so a teardown waits for every packet that was already
  // in the output queues when it started. Packets of the VI stop launching one cycle later.
  localparam int PEND_W = 4;  // payload packets between launch and their last beat

  logic              desc_pop;
  logic              cancel_pop;
  logic [PEND_W-1:0] pending_payload_r;
  logic [PEND_W-1:0] pending_payload_nxt;
  logic [       1:0] td_desc_left_r;
  logic [       1:0] td_cancel_left_r;
  logic [PEND_W-1:0] td_payload_left_r;

  assign desc_pop = o_desc_valid && i_desc_ready;
  assign cancel_pop = o_cancel_valid && i_cancel_ready;
  assign pending_payload_nxt = pending_payload_r + PEND_W'(i_payload_push) - PEND_W'(i_last_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_payload_r <= '0;
      td_desc_left_r    <= '0;
      td_cancel_left_r  <= '0;
      td_payload_left_r <= '0;
    end else begin
      pending_payload_r <= pending_payload_nxt;
      if (i_td_start) begin
        td_desc_left_r    <= desc_count + 2'(i_desc_push) - 2'(desc_pop);
        td_cancel_left_r  <= cancel_count + 2'(i_cancel_push) - 2'(cancel_pop);
        td_payload_left_r <= pending_payload_nxt;
      end else begin
        if (desc_pop && td_desc_left_r != '0) td_desc_left_r <= td_desc_left_r - 1'b1;
        if (cancel_pop && td_cancel_left_r != '0) td_cancel_left_r <= td_cancel_left_r - 1'b1;
        if (i_last_pop && td_payload_left_r != '0) td_payload_left_r <= td_payload_left_r - 1'b1;
      end
    end
  end

  assign o_td_busy = td_desc_left_r != '0 || td_cancel_left_r != '0 || td_payload_left_r != '0;

  // ASSERTIONS
  a_payload_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_last_pop |-> pending_payload_r != '0);
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_push |-> o_desc_room);
  a_cancel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cancel_push |-> o_cancel_room);

endmodule
