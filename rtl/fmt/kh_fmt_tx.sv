// TX side of the formatter: descriptor pick, head build, staging per stream.
module kh_fmt_tx
  import kh_pkg::*;
#(
    parameter int NUM_PATH = LARGE_NUM_PATH,
    parameter int VC0_FLITS = 40,  // two whole packets and the lead of a reservation
    parameter int VC1_FLITS = 40,  // served reads stream at line rate too
    parameter int ANS_DEPTH = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic        [    NODE_W-1:0] i_node_id,
    input  logic        [     INC_W-1:0] i_incarnation,
    input  logic        [    TIME_W-1:0] i_time,
    // packetizer
    input  logic                         i_pkt_desc_valid,
    output logic                         o_pkt_desc_ready,
    input  kh_tx_desc_t                  i_pkt_desc,
    input  logic                         i_pkt_data_valid,
    output logic                         o_pkt_data_ready,
    input  kh_beat_t                     i_pkt_data,
    // RDMA engine
    input  logic                         i_tx_claim_valid,
    input  logic                         i_tx_claim_vc,
    input  logic        [FLIT_CNT_W-1:0] i_tx_claim_flits,
    output logic        [    NUM_VC-1:0] o_tx_room,
    input  logic                         i_tx_desc_valid,
    output logic                         o_tx_desc_ready,
    input  kh_tx_desc_t                  i_tx_desc,
    input  logic                         i_tx_data_valid,
    output logic                         o_tx_data_ready,
    input  kh_beat_t                     i_tx_data,
    // answers to send
    input  logic                         i_ans_rx_valid,
    output logic                         o_ans_rx_ready,
    input  kh_answer_t                   i_ans_rx,
    input  logic                         i_ans_mbx_valid,
    output logic                         o_ans_mbx_ready,
    input  kh_answer_t                   i_ans_mbx,
    // launch events
    output logic                         o_launch_valid,
    output kh_launch_t                   o_launch,
    // path choice
    output logic                         o_path_req,
    output logic                         o_path_avoid_valid,
    output logic        [    PATH_W-1:0] o_path_avoid,
    input  logic        [    PATH_W-1:0] i_path_id,
    // streams to kh_net
    output logic                         o_ans_valid,
    input  logic                         i_ans_ready,
    output kh_flit_t                     o_ans_flit,
    output kh_tx_side_t                  o_ans_side,
    output logic                         o_vc0_valid,
    input  logic                         i_vc0_ready,
    output kh_flit_t                     o_vc0_flit,
    output kh_tx_side_t                  o_vc0_side,
    output logic                         o_vc1_valid,
    input  logic                         i_vc1_ready,
    output kh_flit_t                     o_vc1_flit,
    output kh_tx_side_t                  o_vc1_side
);

  localparam int SRC_PKT = 0;
  localparam int SRC_TX = 1;
  localparam int NUM_RING = 2;

  // HELPERS
  function automatic logic has_payload(kh_opcode_e opcode);
    return opcode == OP_WRITE || opcode == OP_MBX || opcode == OP_READ_RESP;
  endfunction

  function automatic logic is_tracked(kh_opcode_e opcode);
    return opcode == OP_WRITE || opcode == OP_MBX || opcode == OP_READ_REQ
        || opcode == OP_READ_RESP;
  endfunction

  // DESCRIPTOR PICK
  // One descriptor per cycle, because kh_net answers one path request and
  // kh_rel takes one launch event per cycle. kh_tx claims its room before it
  // launches a packet, so its descriptors only wait for the ring to be free.
  logic        [NUM_RING-1:0] asm_busy_r;
  logic                       asm_src_r;  // source feeding ring 0
  logic        [NUM_RING-1:0] ring_room;
  logic                       pkt_busy;
  logic                       tx_busy;
  logic                       tx_ring;
  logic                       pkt_eligible;
  logic                       tx_turn_r;  // kh_tx may take the next VC0 room
  logic                       tx_eligible;
  logic        [         1:0] grant;
  logic                       grant_index;
  logic                       accept;
  kh_tx_desc_t                desc;
  logic                       desc_ring;

  assign pkt_busy = asm_busy_r[0] && asm_src_r == 1'(SRC_PKT);
  assign tx_busy = (asm_busy_r[0] && asm_src_r == 1'(SRC_TX)) || asm_busy_r[1];
  assign tx_ring = opcode_vc(i_tx_desc.opcode);
  assign pkt_eligible = i_pkt_desc_valid && !asm_busy_r[0] && ring_room[0] && !tx_turn_r;
  assign tx_eligible = i_tx_desc_valid && !tx_busy && !asm_busy_r[tx_ring];

  kh_rr_arb #(
      .N(2)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        ({tx_eligible, pkt_eligible}),
      .i_accept     (accept),
      .o_grant      (grant),
      .o_grant_index(grant_index),
      .o_valid      (accept)
  );

  assign o_pkt_desc_ready = grant[SRC_PKT];
  assign o_tx_desc_ready = grant[SRC_TX];
  assign desc = grant_index ? i_tx_desc : i_pkt_desc;
  assign desc_ring = grant_index ? tx_ring : 1'b0;

  // HEAD BUILD
  logic [5:0] va_low;
  logic [FLIT_CNT_W-1:0] payload_count;
  logic single;  // head is the whole packet
  kh_head_t head;
  kh_tx_side_t side_new;

  assign va_low = (desc.opcode == OP_MBX) ? 6'd0 : desc.va[5:0];
  assign payload_count = has_payload(desc.opcode) ? payload_flits(va_low, desc.len) : '0;
  assign single = !has_payload(desc.opcode) || desc.len == '0;

  always_comb begin
    head          = '0;
    head.opcode   = desc.opcode;
    head.nack     = (desc.opcode == OP_READ_ERR) ? kh_nack_e'(desc.err_code) : NACK_NONE;
    head.dst_node = desc.dst_node;
    head.src_node = i_node_id;
    head.dst_vi   = desc.dst_vi;
    head.src_vi   = desc.src_vi;
    head.pdid     = desc.pdid;
    head.path     = 8'(i_path_id);
    head.tag      = desc.tag;
    head.va       = 64'(desc.va);
    head.aux_va   = 64'(desc.aux_va);
    head.len      = desc.len;
    head.inc      = i_incarnation;
    head.peer_inc = desc.peer_inc;
    head.read_tag = desc.read_tag;
  end

  always_comb begin
    side_new            = '0;
    side_new.nflits     = payload_count + FLIT_CNT_W'(1);
    side_new.tracked    = is_tracked(desc.opcode);
    side_new.tag        = desc.tag;
    side_new.mbx        = desc.opcode == OP_MBX;
    side_new.first_time = desc.first_time;
    side_new.first      = !desc.retransmit;
    // A first copy counts its age from this launch, a resend from its request
    side_new.req_time   = desc.retransmit ? desc.req_time : i_time[REQ_TIME_W-1:0];
  end

  // PATH AND LAUNCH
  assign o_path_req = accept;
  assign o_path_avoid_valid = accept && desc.avoid_valid;
  assign o_path_avoid = desc.avoid_path;

  always_comb begin
    o_launch_valid      = accept && is_tracked(desc.opcode);
    o_launch            = '0;
    o_launch.tag        = desc.tag;
    o_launch.first      = !desc.retransmit;
    o_launch.path       = i_path_id;
    o_launch.owner      = desc.owner;
    o_launch.msg_gen    = desc.msg_gen;
    o_launch.mbx        = desc.opcode == OP_MBX;
    o_launch.vi         = desc.src_vi;
    o_launch.time_stamp = i_time;
  end

  // ROOM RESERVATION
  // The packetizer reserves VC0 room as its descriptor is taken, kh_tx as it launches. kh_tx sees
  // no VC0 room while a packetizer descriptor waits, so the two never reserve in one cycle. The
  // first cycle with room after a packetizer reservation is the turn of kh_tx instead, so that
  // neither source can starve the other.
  logic                  pkt_accept;
  logic [  NUM_RING-1:0] rsv_valid;
  logic [FLIT_CNT_W-1:0] rsv_flits  [NUM_RING];

  assign o_tx_room[0] = i_rst_n && ring_room[0] && (tx_turn_r || !i_pkt_desc_valid);
  assign o_tx_room[1] = i_rst_n && ring_room[1];
  assign pkt_accept   = accept && grant_index == 1'(SRC_PKT);
  assign rsv_valid[0] = pkt_accept || (i_tx_claim_valid && !i_tx_claim_vc);
  assign rsv_valid[1] = i_tx_claim_valid && i_tx_claim_vc;
  assign rsv_flits[0] = pkt_accept ? side_new.nflits : i_tx_claim_flits;
  assign rsv_flits[1] = i_tx_claim_flits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_turn_r <= 1'b0;
    end else if (pkt_accept) begin
      tx_turn_r <= 1'b1;
    end else if (ring_room[0]) begin
      tx_turn_r <= 1'b0;
    end
  end

  // PAYLOAD ASSEMBLY
  logic        [FLIT_CNT_W-1:0] asm_left_r[NUM_RING];  // payload beats still to come
  kh_tx_side_t                  asm_side_r[NUM_RING];
  logic                         pkt_beat;
  logic                         tx_beat;
  logic        [  NUM_RING-1:0] ring_beat;
  kh_beat_t                     ring_data [NUM_RING];
  logic        [  NUM_RING-1:0] ring_head;
  logic        [  NUM_RING-1:0] wr_valid;
  kh_flit_t                     wr_flit   [NUM_RING];
  kh_tx_side_t                  wr_side   [NUM_RING];

  assign o_pkt_data_ready = i_rst_n && pkt_busy;
  assign o_tx_data_ready = i_rst_n && tx_busy;
  assign pkt_beat = i_pkt_data_valid && pkt_busy;
  assign tx_beat = i_tx_data_valid && tx_busy;

  assign ring_beat[0] = asm_busy_r[0] && (asm_src_r == 1'(SRC_TX) ? tx_beat : pkt_beat);
  assign ring_beat[1] = asm_busy_r[1] && tx_beat;
  assign ring_data[0] = asm_src_r == 1'(SRC_TX) ? i_tx_data : i_pkt_data;
  assign ring_data[1] = i_tx_data;

  for (genvar ring = 0; ring < NUM_RING; ring++) begin : g_asm
    assign ring_head[ring] = accept && desc_ring == 1'(ring);
    assign wr_valid[ring]  = ring_head[ring] || ring_beat[ring];

    always_comb begin
      if (ring_head[ring]) begin
        wr_flit[ring] = '{head: 1'b1, tail: single, data: head};
        wr_side[ring] = side_new;
      end else begin
        wr_flit[ring] = '{
            head: 1'b0,
            tail: asm_left_r[ring] == FLIT_CNT_W'(1),
            data: ring_data[ring].data
        };
        wr_side[ring] = asm_side_r[ring];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        asm_busy_r[ring] <= 1'b0;
        asm_left_r[ring] <= '0;
      end else if (ring_head[ring]) begin
        asm_busy_r[ring] <= !single;
        asm_left_r[ring] <= payload_count;
      end else if (ring_beat[ring]) begin
        asm_busy_r[ring] <= asm_left_r[ring] != FLIT_CNT_W'(1);
        asm_left_r[ring] <= asm_left_r[ring] - FLIT_CNT_W'(1);
      end
    end

    always_ff @(posedge i_clk) begin
      if (ring_head[ring]) begin
        asm_side_r[ring] <= side_new;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asm_src_r <= 1'(SRC_PKT);
    end else if (ring_head[0]) begin
      asm_src_r <= grant_index;
    end
  end

  // STAGING
  kh_fmt_tx_ring #(
      .DEPTH(VC0_FLITS)
  ) u_ring_vc0 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rsv_valid(rsv_valid[0]),
      .i_rsv_flits(rsv_flits[0]),
      .o_room     (ring_room[0]),
      .i_wr_valid (wr_valid[0]),
      .i_wr_flit  (wr_flit[0]),
      .i_wr_side  (wr_side[0]),
      .o_valid    (o_vc0_valid),
      .i_ready    (i_vc0_ready),
      .o_flit     (o_vc0_flit),
      .o_side     (o_vc0_side)
  );

  kh_fmt_tx_ring #(
      .DEPTH(VC1_FLITS)
  ) u_ring_vc1 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rsv_valid(rsv_valid[1]),
      .i_rsv_flits(rsv_flits[1]),
      .o_room     (ring_room[1]),
      .i_wr_valid (wr_valid[1]),
      .i_wr_flit  (wr_flit[1]),
      .i_wr_side  (wr_side[1]),
      .o_valid    (o_vc1_valid),
      .i_ready    (i_vc1_ready),
      .o_flit     (o_vc1_flit),
      .o_side     (o_vc1_side)
  );

  kh_fmt_tx_ans #(
      .DEPTH(ANS_DEPTH)
  ) u_ans (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_node_id  (i_node_id),
      .i_rx_valid (i_ans_rx_valid),
      .o_rx_ready (o_ans_rx_ready),
      .i_rx       (i_ans_rx),
      .i_mbx_valid(i_ans_mbx_valid),
      .o_mbx_ready(o_ans_mbx_ready),
      .i_mbx      (i_ans_mbx),
      .o_valid    (o_ans_valid),
      .i_ready    (i_ans_ready),
      .o_flit     (o_ans_flit),
      .o_side     (o_ans_side)
  );

  // ASSERTIONS
  a_pkt_opcode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pkt_desc_valid |-> i_pkt_desc.opcode inside {OP_WRITE, OP_MBX});
  a_tx_opcode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_desc_valid |-> i_tx_desc.opcode inside {OP_WRITE, OP_READ_REQ, OP_READ_RESP, OP_READ_ERR});
  a_payload_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && has_payload(
      desc.opcode
  ) |-> desc.len <= LEN_W'(PKT_BYTES) && payload_count <= FLIT_CNT_W'(MAX_PAYLOAD_FLITS));
  a_path_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_path_req |-> 32'(i_path_id) < NUM_PATH);
  a_pkt_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pkt_beat |-> i_pkt_data.last == (asm_left_r[0] == FLIT_CNT_W'(1)));
  a_tx_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_beat |-> i_tx_data.last == wr_flit[asm_busy_r[1] ? 1 : 0].tail);
  a_pkt_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pkt_desc_valid && !o_pkt_desc_ready |=> i_pkt_desc_valid && $stable(
      i_pkt_desc
  ));
  a_tx_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_desc_valid && !o_tx_desc_ready |=> i_tx_desc_valid && $stable(
      i_tx_desc
  ));
  a_one_writer_per_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ring_head[0] && ring_beat[0]));
  a_one_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pkt_accept && i_tx_claim_valid && !i_tx_claim_vc));
  a_claim_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_claim_valid |-> o_tx_room[i_tx_claim_vc]);
  a_tx_one_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(asm_busy_r[1] && asm_busy_r[0] && asm_src_r == 1'(SRC_TX)));

endmodule
