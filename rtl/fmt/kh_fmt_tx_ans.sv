// ACK and NACK packets: head build, CRC and the answer stream.
module kh_fmt_tx_ans
  import kh_pkg::*;
#(
    parameter int DEPTH = 4  // answers between accept and departure
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic        [NODE_W-1:0] i_node_id,
    input  logic                     i_rx_valid,
    output logic                     o_rx_ready,
    input  kh_answer_t               i_rx,
    input  logic                     i_mbx_valid,
    output logic                     o_mbx_ready,
    input  kh_answer_t               i_mbx,
    output logic                     o_valid,
    input  logic                     i_ready,
    output kh_flit_t                 o_flit,
    output kh_tx_side_t              o_side
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  // Answers are kept compact and rebuilt into a head at the output
  typedef struct packed {
    kh_answer_t        answer;
    logic [NODE_W-1:0] src_node;
  } entry_t;

  typedef struct packed {
    entry_t      entry;
    logic [31:0] crc;
  } done_t;

  localparam int DONE_W = $bits(done_t);

  function automatic kh_head_t answer_head(entry_t entry);
    kh_head_t head;
    head          = '0;
    head.opcode   = entry.answer.nack ? OP_NACK : OP_ACK;
    head.nack     = entry.answer.nack ? entry.answer.code : NACK_NONE;
    head.dst_node = entry.answer.dst_node;
    head.src_node = entry.src_node;
    head.dst_vi   = entry.answer.dst_vi;
    head.src_vi   = entry.answer.src_vi;
    head.path     = 8'(entry.answer.path);
    head.tag      = entry.answer.tag;
    head.inc      = entry.answer.inc;
    return head;
  endfunction

  // SOURCE PICK
  logic   [COUNT_W-1:0] inflight_r;
  logic                 room;
  logic   [        1:0] grant;
  logic                 grant_index;
  logic                 grant_valid;
  logic                 accept;
  logic                 pop;
  entry_t               entry_in;

  assign room = inflight_r < COUNT_W'(DEPTH);

  kh_rr_arb #(
      .N(2)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        ({i_mbx_valid, i_rx_valid} & {2{room}}),
      .i_accept     (grant_valid),
      .o_grant      (grant),
      .o_grant_index(grant_index),
      .o_valid      (grant_valid)
  );

  assign o_rx_ready = grant[0];
  assign o_mbx_ready = grant[1];
  assign accept = grant_valid;
  assign entry_in = '{answer: grant_index ? i_mbx : i_rx, src_node: i_node_id};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + COUNT_W'(accept) - COUNT_W'(pop);
    end
  end

  // CRC
  logic        crc_valid;
  logic [31:0] crc;

  kh_crc32_512 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .i_sop  (1'b1),
      .i_eop  (1'b1),
      .i_data (answer_head(entry_in)),
      .o_valid(crc_valid),
      .o_crc  (crc)
  );

  entry_t entry_d1_r;
  entry_t entry_d2_r;

  always_ff @(posedge i_clk) begin
    entry_d1_r <= entry_in;
    entry_d2_r <= entry_d1_r;
  end

  // OUTPUT QUEUE
  logic  fifo_ready;
  logic  fifo_valid;
  done_t fifo_data;
  done_t done_new;
  done_t done;

  assign done_new = '{entry: entry_d2_r, crc: crc};
  assign done = fifo_valid ? fifo_data : done_new;
  assign o_valid = i_rst_n && (fifo_valid || crc_valid);
  assign pop = o_valid && i_ready;

  kh_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(crc_valid && !(pop && !fifo_valid)),
      .o_ready(fifo_ready),
      .i_data(done_new),
      .o_valid(fifo_valid),
      .i_ready(pop && fifo_valid),
      .o_data(fifo_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()  // occupancy is tracked here
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    kh_head_t head;
    head = answer_head(done.entry);
    head.crc = done.crc;
    o_flit = '{head: 1'b1, tail: 1'b1, data: head};
    o_side = '0;
    o_side.nflits = FLIT_CNT_W'(1);
    o_side.tag = done.entry.answer.tag;
  end

  // ASSERTIONS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      crc_valid && !(pop && !fifo_valid) |-> fifo_ready);
  a_inflight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= COUNT_W'(DEPTH));
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_flit
  ));

endmodule
