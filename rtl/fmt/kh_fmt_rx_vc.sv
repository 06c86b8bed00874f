// RX pipeline of one VC: framing, head checks, forwarding and CRC verdict.
module kh_fmt_rx_vc
  import kh_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int VC = 0,
    parameter bit FORWARD = 1'b1  // 0: answers only, nothing goes to a consumer
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic          [NODE_W-1:0] i_node_id,
    // from kh_net
    input  logic                       i_valid,
    output logic                       o_ready,
    input  kh_rx_flit_t                i_flit,
    input  logic          [TIME_W-1:0] i_arrival,
    // to the consumers
    output logic                       o_fwd_valid,
    output logic                       o_fwd_dest,       // 1: mailbox
    input  logic                       i_fwd_ready,      // of the consumer o_fwd_dest names
    output kh_rx_flit_t                o_fwd_flit,
    output logic          [TIME_W-1:0] o_fwd_arrival,
    output logic                       o_verdict_valid,
    output logic                       o_verdict_dest,
    output logic                       o_verdict_ok,
    // answers for kh_rel
    output logic                       o_ans_valid,
    output kh_answer_rx_t              o_ans,
    // counting and drop log
    output logic                       o_count_valid,
    output kh_counter_e                o_count,
    output logic                       o_drop_valid,
    output kh_log_rec_t                o_drop
);

  localparam int CRC_LSB = DATA_W - 32;
  localparam int LONG_W = 17;  // length range checks up to 65536

  // HEAD CHECKS
  typedef struct packed {
    logic              bad_opcode;
    logic              bad_len;
    logic              bad_node;
    logic              bad_vi;
    logic              answer;      // ACK or NACK
    logic              mbx;
    logic [31:0]       crc;
    logic [NODE_W-1:0] src_node;
    logic [VI_W-1:0]   dst_vi;
    kh_tag_t           tag;
    logic              nack;
    kh_nack_e          code;
    logic [INC_W-1:0]  inc;
    logic [PATH_W-1:0] path;
  } info_t;

  function automatic logic opcode_on_vc(kh_opcode_e opcode);
    logic allowed;
    if (VC == 0) begin
      allowed = opcode inside {OP_WRITE, OP_MBX, OP_READ_REQ};
    end else begin
      allowed = opcode inside {OP_READ_RESP, OP_READ_ERR, OP_ACK, OP_NACK};
    end
    return allowed;
  endfunction

  function automatic logic len_in_range(kh_opcode_e opcode, logic [LEN_W-1:0] len,
                                        logic [5:0] va_low);
    logic [LEN_W:0] span;
    logic in_range;
    span = (LEN_W + 1)'(len) + (LEN_W + 1)'(va_low);
    case (opcode)
      OP_WRITE, OP_READ_RESP:
      in_range = len != '0 && len <= LEN_W'(PKT_BYTES) && span <= (LEN_W + 1)'(PKT_BYTES);
      OP_MBX: in_range = len != '0 && len <= LEN_W'(MBX_BYTES);
      OP_READ_REQ: in_range = len != '0 && len <= LEN_W'(1 << (LONG_W - 1));
      default: in_range = len == '0;
    endcase
    return in_range;
  endfunction

  // Only meaningful when the length is in range, so the sum stays narrow
  function automatic logic [FLIT_CNT_W-1:0] expected_flits(kh_opcode_e opcode, logic [10:0] len,
                                                           logic [5:0] va_low);
    logic [11:0] span;
    logic [FLIT_CNT_W-1:0] flits;
    span = 12'(len) + 12'((opcode == OP_MBX) ? 6'd0 : va_low) + 12'(BEAT_BYTES - 1);
    if (opcode inside {OP_WRITE, OP_MBX, OP_READ_RESP}) begin
      flits = FLIT_CNT_W'(span >> 6) + FLIT_CNT_W'(1);
    end else begin
      flits = FLIT_CNT_W'(1);
    end
    return flits;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  kh_head_t in_head;  // fields that are not checked pass through unread
  /* verilator lint_on UNUSEDSIGNAL */
  info_t in_info;
  logic [FLIT_CNT_W-1:0] in_expect;
  logic in_forward;

  assign in_head   = kh_head_t'(i_flit.data);
  assign in_expect = expected_flits(in_head.opcode, in_head.len[10:0], in_head.va[5:0]);

  always_comb begin
    in_info            = '0;
    in_info.bad_opcode = !opcode_on_vc(in_head.opcode);
    in_info.bad_len    = !len_in_range(in_head.opcode, in_head.len, in_head.va[5:0]);
    in_info.bad_node   = in_head.dst_node != i_node_id;
    in_info.bad_vi     = 32'(in_head.dst_vi) >= NUM_VI;
    in_info.answer     = in_head.opcode inside {OP_ACK, OP_NACK};
    in_info.mbx        = in_head.opcode == OP_MBX;
    in_info.crc        = in_head.crc;
    in_info.src_node   = in_head.src_node;
    in_info.dst_vi     = in_head.dst_vi;
    in_info.tag        = in_head.tag;
    in_info.nack       = in_head.opcode == OP_NACK;
    in_info.code       = in_head.nack;
    in_info.inc        = in_head.inc;
    in_info.path       = in_head.path[PATH_W-1:0];
  end

  assign in_forward = FORWARD && !(in_info.bad_opcode || in_info.bad_len || in_info.bad_node
      || in_info.bad_vi || in_info.answer);

  // PACKET STATE
  logic                         in_pkt_r;  // head seen, real end not yet
  logic                         discard_r;  // inside a counted stray run
  logic                         open_r;  // consumer holds an unfinished packet
  logic        [FLIT_CNT_W-1:0] count_r;  // flits of the packet so far
  logic        [FLIT_CNT_W-1:0] expect_r;
  info_t                        info_r;

  // OUTPUT REGISTER
  logic                         out_valid_r;
  kh_rx_flit_t                  out_flit_r;
  logic        [    TIME_W-1:0] out_arrival_r;
  logic                         out_dest_r;
  logic                         out_fire;
  logic                         out_free;

  assign out_fire = out_valid_r && i_fwd_ready;
  assign out_free = !out_valid_r || i_fwd_ready;

  // INPUT STEP
  // A head inside a packet is held for one cycle. That cycle closes the
  // broken packet: the CRC engine gets a dummy end beat, and a forwarded
  // packet gets a zero flit with tail set, so the consumer sees it end.
  logic take;
  logic close;
  logic take_head;
  logic take_body;
  logic take_stray;
  logic over;  // 18th flit of a packet
  logic body_last;  // last flit the consumer gets
  logic real_end;

  assign o_ready = i_rst_n && out_free && !(i_flit.head && in_pkt_r);
  assign take = i_valid && o_ready;
  assign close = i_rst_n && i_valid && i_flit.head && in_pkt_r && out_free;
  assign take_head = take && i_flit.head;
  assign take_body = take && !i_flit.head && in_pkt_r;
  assign take_stray = take && !i_flit.head && !in_pkt_r && !discard_r;
  assign over = count_r == FLIT_CNT_W'(MAX_PKT_FLITS);
  assign body_last = i_flit.tail || count_r == expect_r - FLIT_CNT_W'(1);
  assign real_end = take_body && (i_flit.tail || over);

  // CRC
  logic         crc_in_valid;
  logic [511:0] crc_in_data;
  logic         crc_valid;
  logic [ 31:0] crc;

  assign crc_in_valid = close || take_head || take_body;
  assign crc_in_data = close ? '0 : (i_flit.head ? {32'd0, i_flit.data[CRC_LSB-1:0]} : i_flit.data);

  kh_crc32_512 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(crc_in_valid),
      .i_sop  (take_head),
      .i_eop  (close || (take_head && i_flit.tail) || real_end),
      .i_data (crc_in_data),
      .o_valid(crc_valid),
      .o_crc  (crc)
  );

  // END RECORDS
  // One record per cycle at most, delayed to meet the CRC result.
  typedef struct packed {
    logic  verdict;   // the consumer packet ends here
    logic  count;     // the received packet or stray run ends here
    logic  dest;
    logic  use_crc;   // the consumer end is the real tail
    logic  count_ok;  // flit count matches the head
    logic  framing;
    logic  forwarded; // verdict only: tail already taken by the consumer
    info_t info;
  } end_t;

  end_t end_new;
  end_t end_d1_r;
  end_t end_d2_r;

  always_comb begin
    end_new = '0;
    if (close) begin
      end_new.verdict = open_r;
      end_new.count   = 1'b1;
      end_new.dest    = info_r.mbx;
      end_new.framing = 1'b1;
      end_new.info    = info_r;
    end else if (take_head) begin
      end_new.verdict  = in_forward && (i_flit.tail || in_expect == FLIT_CNT_W'(1));
      end_new.count    = i_flit.tail;
      end_new.dest     = in_info.mbx;
      end_new.use_crc  = i_flit.tail;
      end_new.count_ok = in_expect == FLIT_CNT_W'(1);
      end_new.info     = in_info;
    end else if (take_body) begin
      end_new.verdict  = open_r && body_last;
      end_new.count    = real_end;
      end_new.dest     = info_r.mbx;
      end_new.use_crc  = i_flit.tail;
      end_new.count_ok = count_r + FLIT_CNT_W'(1) == expect_r;
      end_new.framing  = over;
      end_new.info     = info_r;
    end else if (take_stray) begin
      end_new.count   = 1'b1;
      end_new.framing = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_d1_r <= '0;
      end_d2_r <= '0;
    end else begin
      end_d1_r <= end_new;
      end_d2_r <= end_d1_r;
      end_d2_r.forwarded <= out_fire && out_flit_r.tail;
    end
  end

  // PACKET STATE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pkt_r  <= 1'b0;
      discard_r <= 1'b0;
      open_r    <= 1'b0;
      count_r   <= '0;
      expect_r  <= '0;
    end else if (close) begin
      in_pkt_r <= 1'b0;
      open_r   <= 1'b0;
    end else if (take_head) begin
      in_pkt_r  <= !i_flit.tail;
      discard_r <= 1'b0;
      open_r    <= in_forward && !i_flit.tail && in_expect != FLIT_CNT_W'(1);
      count_r   <= FLIT_CNT_W'(1);
      expect_r  <= in_expect;
    end else if (take_body) begin
      in_pkt_r  <= !real_end;
      discard_r <= over && !i_flit.tail;
      open_r    <= open_r && !body_last;
      count_r   <= count_r + FLIT_CNT_W'(!over);
    end else if (take && !i_flit.head) begin
      discard_r <= !i_flit.tail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_head) begin
      info_r <= in_info;
    end
  end

  // FORWARDING
  logic load;
  kh_rx_flit_t load_flit;

  assign load = close ? open_r : (take_head ? in_forward : take_body && open_r);

  always_comb begin
    load_flit = '0;
    if (close) begin
      load_flit.tail = 1'b1;
    end else begin
      load_flit.head = i_flit.head;
      load_flit.tail = take_head ? (i_flit.tail || in_expect == FLIT_CNT_W'(1)) : body_last;
      load_flit.data = i_flit.data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (load) begin
      out_valid_r <= 1'b1;
    end else if (out_fire) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_flit_r <= load_flit;
      out_arrival_r <= i_arrival;
      out_dest_r <= take_head ? in_info.mbx : info_r.mbx;
    end
  end

  assign o_fwd_valid = i_rst_n && out_valid_r;
  assign o_fwd_dest = out_dest_r;
  assign o_fwd_flit = out_flit_r;
  assign o_fwd_arrival = out_arrival_r;

  // VERDICT
  // A one-flit packet can wait in the output register while its consumer
  // is full, so its verdict waits until the flit has been taken.
  logic crc_ok;
  logic verdict_ok;
  logic pend_valid_r;
  logic pend_released_r;
  logic pend_dest_r;
  logic pend_ok_r;
  logic direct;

  assign crc_ok = crc == end_d2_r.info.crc;
  assign verdict_ok = end_d2_r.use_crc && end_d2_r.count_ok && crc_ok;
  assign direct = end_d2_r.verdict && end_d2_r.forwarded;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r    <= 1'b0;
      pend_released_r <= 1'b0;
      pend_dest_r     <= 1'b0;
      pend_ok_r       <= 1'b0;
    end else if (end_d2_r.verdict && !end_d2_r.forwarded) begin
      pend_valid_r    <= 1'b1;
      pend_released_r <= out_fire;
      pend_dest_r     <= end_d2_r.dest;
      pend_ok_r       <= verdict_ok;
    end else if (pend_valid_r && pend_released_r) begin
      pend_valid_r    <= 1'b0;
      pend_released_r <= 1'b0;
    end else if (pend_valid_r && out_fire) begin
      pend_released_r <= 1'b1;
    end
  end

  assign o_verdict_valid = i_rst_n && (direct || (pend_valid_r && pend_released_r));
  assign o_verdict_dest = direct ? end_d2_r.dest : pend_dest_r;
  assign o_verdict_ok = direct ? verdict_ok : pend_ok_r;

  // COUNT, ANSWER AND LOG
  kh_counter_e count;

  always_comb begin
    if (end_d2_r.framing) begin
      count = CTR_RX_BAD_FRAMING;
    end else if (!crc_ok) begin
      count = CTR_RX_CRC_ERR;
    end else if (end_d2_r.info.bad_opcode) begin
      count = CTR_RX_BAD_OPCODE;
    end else if (end_d2_r.info.bad_len || !end_d2_r.count_ok) begin
      count = CTR_RX_BAD_LEN;
    end else if (end_d2_r.info.bad_node) begin
      count = CTR_RX_BAD_NODE;
    end else if (end_d2_r.info.bad_vi) begin
      count = CTR_RX_BAD_VI;
    end else begin
      count = CTR_RX_PACKETS;
    end
  end

  assign o_count_valid = i_rst_n && end_d2_r.count;
  assign o_count = count;

  always_comb begin
    o_ans_valid    = i_rst_n && end_d2_r.count && count == CTR_RX_PACKETS && end_d2_r.info.answer;
    o_ans          = '0;
    o_ans.nack     = end_d2_r.info.nack;
    o_ans.code     = end_d2_r.info.code;
    o_ans.tag      = end_d2_r.info.tag;
    o_ans.inc      = end_d2_r.info.inc;
    o_ans.path     = end_d2_r.info.path;
    o_ans.src_node = end_d2_r.info.src_node;
  end

  always_comb begin
    o_drop_valid = i_rst_n && end_d2_r.count && count != CTR_RX_PACKETS;
    o_drop       = '0;
    o_drop.kind  = LOG_RX_DROP;
    o_drop.vi    = end_d2_r.info.dst_vi;
    o_drop.node  = end_d2_r.info.src_node;
    o_drop.tag   = end_d2_r.info.tag;
    o_drop.code  = 8'(count);
  end

  // ASSERTIONS
  a_crc_lines_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_d2_r.count && !end_d2_r.framing |-> crc_valid);
  a_verdict_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_d2_r.verdict && end_d2_r.use_crc |-> crc_valid);
  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct && pend_valid_r));
  a_no_take_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_valid_r && !pend_released_r |-> out_valid_r && out_flit_r.tail);
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && !i_fwd_ready |=> out_valid_r && $stable(
      out_flit_r
  ));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_pkt_r |-> count_r >= FLIT_CNT_W'(1) && count_r <= FLIT_CNT_W'(MAX_PKT_FLITS));
  a_open_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r |-> in_pkt_r);
  a_consumer_keeps_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && !out_flit_r.head |-> i_fwd_ready);
  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      i_flit
  ));

endmodule
