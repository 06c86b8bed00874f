// Free list of tracking entries with one tag offer per launcher.
module kh_rel_free
  import kh_pkg::*;
#(
    parameter int NUM_TRACK = LARGE_NUM_TRACK
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    output logic          o_pkt_tag_valid,
    input  logic          i_pkt_tag_ready,
    output kh_tag_offer_t o_pkt_tag,
    output logic          o_tx_tag_valid,
    input  logic          i_tx_tag_ready,
    output kh_tag_offer_t o_tx_tag,
    input  logic          i_free_valid,
    input  kh_tag_offer_t i_free,           // freed index with its next generation

    // A freed index whose FIFO word cannot be read is dropped and leaks until reset
    output logic        o_ecc_corrected,
    output logic        o_ecc_lost,
    output logic [15:0] o_ecc_addr
);

  localparam int IDX_W = $clog2(NUM_TRACK);
  localparam int INIT_W = IDX_W + 1;
  localparam int OFFER_W = $bits(kh_tag_offer_t);
  localparam int NUM_PORT = 2;

  // OFFERS
  // Indices never used since reset come from a counter, so no list fill is needed at reset.
  logic [NUM_PORT-1:0] offer_valid_r;
  kh_tag_offer_t offer_r[NUM_PORT];
  logic [INIT_W-1:0] init_r;
  logic prio_r;

  logic [NUM_PORT-1:0] taken;
  logic [NUM_PORT-1:0] need;
  logic init_one;
  logic init_two;
  logic [NUM_PORT-1:0] use_init;
  logic [NUM_PORT-1:0] use_fifo;
  logic [INIT_W-1:0] init_next;

  logic fifo_in_ready;
  logic fifo_valid;
  kh_tag_offer_t fifo_data;
  logic fifo_pop;
  logic [OFFER_W-1:0] fifo_out_bits;
  logic [IDX_W-1:0] fifo_lost_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(NUM_TRACK+1)-1:0] fifo_count;  // the list never fills
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_pkt_tag_valid = offer_valid_r[0] && i_rst_n;
  assign o_tx_tag_valid = offer_valid_r[1] && i_rst_n;
  assign o_pkt_tag = offer_r[0];
  assign o_tx_tag = offer_r[1];

  assign taken[0] = o_pkt_tag_valid && i_pkt_tag_ready;
  assign taken[1] = o_tx_tag_valid && i_tx_tag_ready;
  assign need = ~offer_valid_r | taken;

  // REFILL
  assign init_one = init_r < INIT_W'(NUM_TRACK);
  assign init_two = init_r < INIT_W'(NUM_TRACK - 1);
  assign use_init[0] = need[0] && init_one;
  assign use_init[1] = need[1] && ((need[0] && init_one) ? init_two : init_one);

  // One FIFO read per cycle, shared in turn when both offers wait on it
  always_comb begin
    use_fifo = '0;
    if (fifo_valid) begin
      if (need[0] && !use_init[0] && (!(need[1] && !use_init[1]) || !prio_r)) begin
        use_fifo[0] = 1'b1;
      end else if (need[1] && !use_init[1]) begin
        use_fifo[1] = 1'b1;
      end
    end
  end

  assign fifo_pop  = |use_fifo;
  assign fifo_data = kh_tag_offer_t'(fifo_out_bits);
  assign init_next = init_r + INIT_W'(use_init[0]) + INIT_W'(use_init[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= '1;
      offer_r[0]    <= '{index: '0, gen: '0};
      offer_r[1]    <= '{index: TAG_INDEX_W'(1), gen: '0};
      init_r        <= INIT_W'(NUM_PORT);
      prio_r        <= 1'b0;
    end else begin
      for (int port = 0; port < NUM_PORT; port++) begin
        if (use_init[port]) begin
          offer_r[port].index <= TAG_INDEX_W'(init_r + INIT_W'(port == 1 && use_init[0]));
          offer_r[port].gen   <= '0;
        end else if (use_fifo[port]) begin
          offer_r[port] <= fifo_data;
        end
        offer_valid_r[port] <= !need[port] || use_init[port] || use_fifo[port];
      end
      init_r <= init_next;
      if (fifo_pop && need[0] && need[1]) begin
        prio_r <= !prio_r;
      end
    end
  end

  // FREED ENTRIES
  // The FIFO holds every index at most once, so it never fills.
  kh_fifo_ram #(
      .WIDTH(OFFER_W),
      .DEPTH(NUM_TRACK),
      .ECC  (1'b1)
  ) u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_free_valid),
      .o_ready    (fifo_in_ready),
      .i_data     (i_free),
      .o_valid    (fifo_valid),
      .i_ready    (fifo_pop),
      .o_data     (fifo_out_bits),
      .o_count    (fifo_count),
      .o_corrected(o_ecc_corrected),
      .o_lost     (o_ecc_lost),
      .o_lost_addr(fifo_lost_addr)
  );

  assign o_ecc_addr = 16'(fifo_lost_addr);

  // ASSERTIONS
  a_free_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> fifo_in_ready);
  a_free_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> 32'(i_free.index) < NUM_TRACK);
  a_offers_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_valid_r[0] && offer_valid_r[1] |-> offer_r[0].index != offer_r[1].index);
  a_pkt_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pkt_tag_valid && !i_pkt_tag_ready |=> o_pkt_tag_valid && $stable(
      o_pkt_tag
  ));
  a_tx_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tag_valid && !i_tx_tag_ready |=> o_tx_tag_valid && $stable(
      o_tx_tag
  ));

endmodule
