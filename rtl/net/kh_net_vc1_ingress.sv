// VC1 ingress buffer shared by a data queue and an answer queue, so answers pass held data packets.
module kh_net_vc1_ingress
  import kh_pkg::*;
#(
    parameter  int unsigned DEPTH   = RX_CREDITS,
    localparam int unsigned SLOT_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Flit from the input register
    input  logic                      i_valid,
    input  logic                      i_head,
    input  logic                      i_tail,
    input  logic        [ DATA_W-1:0] i_data,
    input  logic        [ TIME_W-1:0] i_arrival,
    // Queue outputs, index CLASS_DATA or CLASS_ANSWER
    output logic        [        1:0] o_valid,
    input  logic        [        1:0] i_ready,
    output kh_rx_flit_t               o_flit   [2],
    output logic        [ TIME_W-1:0] o_arrival[2],
    output logic        [COUNT_W-1:0] o_count        // flits held
);

  localparam int unsigned NUM_CLASS = 2;
  localparam int unsigned CLASS_DATA = 0;  // READ_RESP, READ_ERR and anything unknown
  localparam int unsigned CLASS_ANSWER = 1;  // ACK and NACK

  typedef struct packed {
    logic              head;
    logic              tail;
    logic [DATA_W-1:0] data;
    logic [TIME_W-1:0] arrival;
  } entry_t;

  // ---------------------------------------------------------------------------
  // CLASSIFY
  // A head is classed by its opcode, and the flits after it follow its class. Flits before the
  // first head after reset go to the data queue.
  // verilator lint_off UNUSEDSIGNAL
  kh_head_t in_head;  // only the opcode is looked at
  // verilator lint_on UNUSEDSIGNAL
  logic     head_answer;
  logic     packet_answer_r;  // class of the packet being received
  logic     in_answer;
  entry_t   in_entry;

  assign in_head     = kh_head_t'(i_data);
  assign head_answer = in_head.opcode inside {OP_ACK, OP_NACK};
  assign in_answer   = i_head ? head_answer : packet_answer_r;
  assign in_entry    = '{head: i_head, tail: i_tail, data: i_data, arrival: i_arrival};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_answer_r <= 1'b0;
    end else if (i_valid && i_head) begin
      packet_answer_r <= head_answer;
    end
  end

  // ---------------------------------------------------------------------------
  // SLOTS
  // A slot is taken when a flit is written to the RAM and freed when it is read out. Flits in
  // the output buffers hold no slot. Credits return only when a flit leaves an output buffer,
  // so the link partner can never have more flits here than there are slots.
  logic [ DEPTH-1:0] free_r;
  logic              free_any;
  logic [SLOT_W-1:0] free_slot;

  kh_first_set #(
      .N(DEPTH)
  ) u_free (
      .i_req  (free_r),
      .o_valid(free_any),
      .o_index(free_slot)
  );

  // ---------------------------------------------------------------------------
  // CLASS QUEUES AND OUTPUT BUFFERS
  // Each class keeps its RAM slots in arrival order and has a two-entry output buffer, as in
  // kh_fifo_ram. A flit skips the RAM when its class has nothing in the RAM and room in its
  // buffer. The one RAM read port goes to the answer class first.
  logic [NUM_CLASS-1:0] push;
  logic [NUM_CLASS-1:0] pop;
  logic [NUM_CLASS-1:0] bypass;
  logic [NUM_CLASS-1:0] room;
  logic [NUM_CLASS-1:0] want_read;
  logic [NUM_CLASS-1:0] read;
  logic [NUM_CLASS-1:0] queue_push;
  logic [NUM_CLASS-1:0] queue_valid;
  logic [SLOT_W-1:0] queue_slot[NUM_CLASS];
  logic [NUM_CLASS-1:0] inflight_r;  // RAM read for this class issued last cycle
  logic [1:0] buf_count_r[NUM_CLASS];
  logic [1:0] buf_after_pop[NUM_CLASS];
  logic [1:0] arrivals[NUM_CLASS];
  entry_t head_r[NUM_CLASS];
  entry_t skid_r[NUM_CLASS];
  logic [NUM_CLASS-1:0][$bits(entry_t)-1:0] out_entry;
  logic ram_push;
  logic ram_read;
  logic [SLOT_W-1:0] read_slot;
  entry_t ram_rd_data;

  for (genvar class_id = 0; class_id < NUM_CLASS; class_id++) begin : g_class
    // verilator lint_off UNUSEDSIGNAL
    logic                       queue_ready;  // never full, because it holds at most DEPTH slots
    logic [$clog2(DEPTH+1)-1:0] queue_count;
    // verilator lint_on UNUSEDSIGNAL

    assign push[class_id] = i_valid && in_answer == 1'(class_id);
    assign pop[class_id] = buf_count_r[class_id] != 2'd0 && i_ready[class_id];
    assign buf_after_pop[class_id] = buf_count_r[class_id] - {1'b0, pop[class_id]};
    assign room[class_id] = (buf_after_pop[class_id] + {1'b0, inflight_r[class_id]}) < 2'd2;
    assign bypass[class_id] = push[class_id] && !queue_valid[class_id] && room[class_id];
    assign want_read[class_id] = i_rst_n && queue_valid[class_id] && room[class_id];
    assign queue_push[class_id] = push[class_id] && !bypass[class_id];

    kh_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(queue_push[class_id]),
        .o_ready(queue_ready),
        .i_data (free_slot),
        .o_valid(queue_valid[class_id]),
        .i_ready(read[class_id]),
        .o_data (queue_slot[class_id]),
        .o_count(queue_count)
    );

    // Read data is older than a bypassed push, so it lands first when both arrive
    assign arrivals[class_id] = {1'b0, inflight_r[class_id]} + {1'b0, bypass[class_id]};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        buf_count_r[class_id] <= 2'd0;
      end else begin
        buf_count_r[class_id] <= buf_after_pop[class_id] + arrivals[class_id];
      end
    end

    always_ff @(posedge i_clk) begin
      if (pop[class_id] && buf_count_r[class_id] == 2'd2) begin
        head_r[class_id] <= skid_r[class_id];
      end
      if (buf_after_pop[class_id] == 2'd0) begin
        if (inflight_r[class_id]) begin
          head_r[class_id] <= ram_rd_data;
        end else if (bypass[class_id]) begin
          head_r[class_id] <= in_entry;
        end
        if (inflight_r[class_id] && bypass[class_id]) begin
          skid_r[class_id] <= in_entry;
        end
      end
      if (buf_after_pop[class_id] == 2'd1) begin
        if (inflight_r[class_id]) begin
          skid_r[class_id] <= ram_rd_data;
        end else if (bypass[class_id]) begin
          skid_r[class_id] <= in_entry;
        end
      end
    end

    assign out_entry[class_id] = head_r[class_id];
    assign o_valid[class_id] = buf_count_r[class_id] != 2'd0;
    assign o_flit[class_id] = '{
            head: head_r[class_id].head,
            tail: head_r[class_id].tail,
            data: head_r[class_id].data
        };
    assign o_arrival[class_id] = head_r[class_id].arrival;
  end

  assign read[CLASS_ANSWER] = want_read[CLASS_ANSWER];
  assign read[CLASS_DATA] = want_read[CLASS_DATA] && !want_read[CLASS_ANSWER];
  assign ram_read = |read;
  assign read_slot = read[CLASS_ANSWER] ? queue_slot[CLASS_ANSWER] : queue_slot[CLASS_DATA];
  assign ram_push = |queue_push;

  // ---------------------------------------------------------------------------
  // RAM
  logic [$bits(entry_t)-1:0] ram_rd_word;

  kh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_push),
      .i_wr_addr(free_slot),
      .i_wr_data(in_entry),
      .i_rd_en  (ram_read),
      .i_rd_addr(read_slot),
      .o_rd_data(ram_rd_word)
  );

  assign ram_rd_data = entry_t'(ram_rd_word);

  // ---------------------------------------------------------------------------
  // SLOT AND COUNT STATE
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r     <= '1;
      inflight_r <= '0;
      count_r    <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (ram_push && free_slot == SLOT_W'(slot)) begin
          free_r[slot] <= 1'b0;
        end else if (ram_read && read_slot == SLOT_W'(slot)) begin
          free_r[slot] <= 1'b1;
        end
      end
      inflight_r <= read;
      count_r    <= count_r + COUNT_W'(i_valid) - COUNT_W'(pop[CLASS_DATA])
          - COUNT_W'(pop[CLASS_ANSWER]);
    end
  end

  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_push |-> free_any);
  a_read_held_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_read |-> !free_r[read_slot]);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(push[CLASS_DATA] && push[CLASS_ANSWER]));
  a_bypass_or_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bypass[CLASS_DATA] && read[CLASS_DATA]));
  a_answer_read_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      want_read[CLASS_ANSWER] |-> !read[CLASS_DATA]);
  for (genvar class_id = 0; class_id < NUM_CLASS; class_id++) begin : g_class_check
    a_buffer_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        buf_count_r[class_id] + {1'b0, inflight_r[class_id]} <= 2'd2);
    a_valid_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid[class_id] && !i_ready[class_id] |=> o_valid[class_id] && $stable(
        out_entry[class_id]
    ));
  end

  // An answer in the RAM is read as soon as its buffer has room, whatever data waits
  a_answer_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_valid[CLASS_ANSWER] && room[CLASS_ANSWER] |-> read[CLASS_ANSWER]);

endmodule
