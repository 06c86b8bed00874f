// Packetizer send stage: payload mask and rotation, descriptor and output queues.
module kh_pkt_send
  import kh_pkg::*;
  import kh_pkt_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input logic i_clk,
    input logic i_rst_n,

    // Packet to send
    input logic                                 i_valid,
    input logic                                 i_resend,
    input logic            [$clog2(NUM_VI)-1:0] i_vi,
    input logic            [        CHAN_W-1:0] i_chan,
    input logic            [        MARK_W-1:0] i_mark,        // low bits of the launch count
    input kh_tag_t                              i_tag,
    input logic            [        PATH_W-1:0] i_avoid_path,
    input logic            [        TIME_W-1:0] i_first_time,
    input logic            [    REQ_TIME_W-1:0] i_req_time,
    input logic            [        DATA_W-1:0] i_payload,
    input logic            [          VA_W-1:0] i_va,
    input kh_launch_word_t                      i_word,
    input logic            [        PDID_W-1:0] i_pdid,

    // Output queues
    output logic                                  o_desc_valid,
    input  logic                                  i_desc_ready,
    output kh_tx_desc_t                           o_desc,
    output logic                                  o_data_valid,
    input  logic                                  i_data_ready,
    output kh_beat_t                              o_data,
    output logic        [$clog2(OUT_DEPTH+1)-1:0] o_desc_count,
    output logic        [$clog2(OUT_DEPTH+1)-1:0] o_data_count,
    output logic                                  o_desc_pop,
    output logic                                  o_data_pop
);

  kh_launch_word_t              word;
  logic            [  VA_W-1:0] va;
  logic            [DATA_W-1:0] payload;
  logic            [       5:0] offset;
  logic            [       6:0] end_byte;
  kh_tx_desc_t                  desc;
  kh_pkt_beats_t                beats;

  logic                         desc_push_ready;
  logic                         data_push_ready;
  logic                         data_head_valid;
  kh_pkt_beats_t                data_head;
  logic                         beat_r;

  // MASK AND ROTATION
  assign word = i_word;
  assign va   = word.mbx ? '0 : i_va;

  always_comb begin
    payload = i_payload;
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      if (7'(byte_index) >= word.size) begin
        payload[byte_index*8+:8] = 8'h00;
      end
    end
  end

  // Byte i of the payload goes to byte (VA + i) mod 64 of the packet's beats
  assign offset = va[5:0];
  assign end_byte = 7'(offset) + word.size;
  assign {beats.beat1, beats.beat0} = {{DATA_W{1'b0}}, payload} << {offset, 3'b000};
  assign beats.two = end_byte > 7'(BEAT_BYTES);

  // DESCRIPTOR
  always_comb begin
    desc = '0;
    desc.opcode = word.mbx ? OP_MBX : OP_WRITE;
    desc.dst_node = word.dst_node;
    desc.dst_vi = word.dst_vi;
    desc.src_vi = VI_W'(i_vi);
    desc.pdid = i_pdid;
    desc.tag = i_tag;
    desc.va = va;
    desc.len = LEN_W'(word.size);
    desc.owner.kind = OWN_PKT;
    desc.owner.slot = 8'(i_vi);
    desc.owner.number = 24'({i_mark, i_chan});
    desc.retransmit = i_resend;
    desc.avoid_valid = i_resend;
    desc.avoid_path = i_avoid_path;
    desc.first_time = i_first_time;
    desc.req_time = i_req_time;
  end

  // OUTPUT QUEUES
  assign o_desc_pop = o_desc_valid && i_desc_ready;

  kh_fifo #(
      .WIDTH($bits(kh_tx_desc_t)),
      .DEPTH(OUT_DEPTH)
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(desc_push_ready),
      .i_data (desc),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(o_desc_count)
  );

  kh_fifo #(
      .WIDTH($bits(kh_pkt_beats_t)),
      .DEPTH(OUT_DEPTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(data_push_ready),
      .i_data (beats),
      .o_valid(data_head_valid),
      .i_ready(o_data_pop),
      .o_data (data_head),
      .o_count(o_data_count)
  );

  assign o_data_valid = data_head_valid;
  assign o_data.data  = beat_r ? data_head.beat1 : data_head.beat0;
  assign o_data.last  = beat_r || !data_head.two;
  assign o_data_pop   = o_data_valid && i_data_ready && o_data.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= 1'b0;
    end else if (o_data_valid && i_data_ready) begin
      beat_r <= !o_data.last;
    end
  end

  // ASSERTIONS
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> desc_push_ready);
  a_data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> data_push_ready);
  a_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));
  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_valid && !i_data_ready |=> o_data_valid && $stable(
      o_data
  ));

endmodule
