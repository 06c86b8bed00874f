// Shadow-ownership harness around kh_rel_free for the formal proof.
module rel_free_harness
  import kh_pkg::*;
#(
    parameter int NUM_TRACK = 5
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_pkt_ready,
    input logic          i_tx_ready,
    input logic          i_free_valid,
    input kh_tag_offer_t i_free
);

  // Every index not held by a launcher is offered within this many cycles of steady taking
  localparam int RETURN_BOUND = NUM_TRACK + 3;
  localparam int IDX_W = $clog2(NUM_TRACK);
  localparam int LIVE_W = $clog2(NUM_TRACK + 1);
  localparam int QUIET_W = $clog2(RETURN_BOUND + 1);

  logic                 pkt_valid;
  kh_tag_offer_t        pkt_offer;
  logic                 tx_valid;
  kh_tag_offer_t        tx_offer;
  logic                 corrected;
  logic                 lost;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [15:0] lost_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read on its own with the same NUM_TRACK, so no parameter is passed here
  kh_rel_free u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_pkt_tag_valid(pkt_valid),
      .i_pkt_tag_ready(i_pkt_ready),
      .o_pkt_tag      (pkt_offer),
      .o_tx_tag_valid (tx_valid),
      .i_tx_tag_ready (i_tx_ready),
      .o_tx_tag       (tx_offer),
      .i_free_valid   (i_free_valid),
      .i_free         (i_free),
      .o_ecc_corrected(corrected),
      .o_ecc_lost     (lost),
      .o_ecc_addr     (lost_addr)
  );

  // SHADOW
  logic started_r = 1'b0;
  logic [NUM_TRACK-1:0] live_r;
  logic [TAG_GEN_W-1:0] gen_r[NUM_TRACK];  // generation the next offer of each index carries
  logic [LIVE_W-1:0] live_count_r;
  logic [QUIET_W-1:0] quiet_r;  // cycles of both launchers ready and no free

  logic pkt_take;
  logic tx_take;
  logic [IDX_W-1:0] pkt_index;
  logic [IDX_W-1:0] tx_index;
  logic [IDX_W-1:0] free_index;

  assign pkt_take = pkt_valid && i_pkt_ready;
  assign tx_take = tx_valid && i_tx_ready;
  assign pkt_index = pkt_offer.index[IDX_W-1:0];
  assign tx_index = tx_offer.index[IDX_W-1:0];
  assign free_index = i_free.index[IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    started_r <= started_r || !i_rst_n;
    if (!i_rst_n) begin
      live_r       <= '0;
      live_count_r <= '0;
      quiet_r      <= '0;
      for (int index = 0; index < NUM_TRACK; index++) begin
        gen_r[index] <= '0;
      end
    end else begin
      if (pkt_take) begin
        live_r[pkt_index] <= 1'b1;
      end
      if (tx_take) begin
        live_r[tx_index] <= 1'b1;
      end
      if (i_free_valid) begin
        live_r[free_index] <= 1'b0;
        gen_r[free_index]  <= i_free.gen;
      end
      live_count_r <= live_count_r + LIVE_W'(pkt_take) + LIVE_W'(tx_take) - LIVE_W'(i_free_valid);
      if (i_pkt_ready && i_tx_ready && !i_free_valid) begin
        quiet_r <= quiet_r == QUIET_W'(RETURN_BOUND) ? quiet_r : quiet_r + 1'b1;
      end else begin
        quiet_r <= '0;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    // kh_rel frees only an entry that a launcher holds
    if (i_free_valid) begin
      assume (32'(i_free.index) < NUM_TRACK && live_r[free_index]);
      // Generation bits above bit 2 only pass through, so they are held at zero to keep the proof short
      assume (i_free.gen[TAG_GEN_W-1:3] == '0);
    end
    if (started_r && i_rst_n) begin
      rel_free_pkt_in_range : assert (!pkt_take || 32'(pkt_offer.index) < NUM_TRACK);
      rel_free_tx_in_range : assert (!tx_take || 32'(tx_offer.index) < NUM_TRACK);
      rel_free_pkt_owned_once : assert (!pkt_take || !live_r[pkt_index]);
      rel_free_tx_owned_once : assert (!tx_take || !live_r[tx_index]);
      rel_free_takes_differ : assert (!(pkt_take && tx_take) || pkt_index != tx_index);
      rel_free_pkt_generation : assert (!pkt_take || pkt_offer.gen == gen_r[pkt_index]);
      rel_free_tx_generation : assert (!tx_take || tx_offer.gen == gen_r[tx_index]);
      rel_free_returned :
      assert (quiet_r != QUIET_W'(RETURN_BOUND)
                                  || (live_count_r == LIVE_W'(NUM_TRACK) && !pkt_valid && !tx_valid));
      rel_free_no_ecc_report : assert (!corrected && !lost);
    end
  end

endmodule
