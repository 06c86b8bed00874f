// Ownership checker bound into kh_rel_free, with a shadow live bit per tracking entry.
module kh_chk_rel_free #(
    parameter int NUM_TRACK = 1024,
    parameter int INDEX_W   = 12,
    parameter int GEN_W     = 16
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     o_pkt_tag_valid,
    input logic                     i_pkt_tag_ready,
    input logic [INDEX_W+GEN_W-1:0] o_pkt_tag,
    input logic                     o_tx_tag_valid,
    input logic                     i_tx_tag_ready,
    input logic [INDEX_W+GEN_W-1:0] o_tx_tag,
    input logic                     i_free_valid,
    input logic [INDEX_W+GEN_W-1:0] i_free,
    input logic                     o_ecc_lost
);

  // Every index not held by a launcher or dropped is offered within this many cycles of steady taking
  localparam int RETURN_BOUND = NUM_TRACK + 3;
  localparam int IDX_W = $clog2(NUM_TRACK);
  localparam int LIVE_W = $clog2(NUM_TRACK + 1);
  localparam int QUIET_W = $clog2(RETURN_BOUND + 1);

  // The offer is {index, generation}, read as plain bits so no build needs the package
  // SHADOW
  logic [NUM_TRACK-1:0] live_r;
  logic [GEN_W-1:0] gen_r[NUM_TRACK];  // generation the next offer of each index carries
  logic [LIVE_W-1:0] live_count_r;
  logic [LIVE_W-1:0] dropped_r;  // freed indices whose list word could not be read
  logic [QUIET_W-1:0] quiet_r;  // cycles of both launchers ready and no free

  logic pkt_take;
  logic tx_take;
  logic [IDX_W-1:0] pkt_index;
  logic [IDX_W-1:0] tx_index;
  logic [IDX_W-1:0] free_index;
  logic [INDEX_W-1:0] pkt_full_index;
  logic [INDEX_W-1:0] tx_full_index;
  logic [INDEX_W-1:0] free_full_index;
  logic [GEN_W-1:0] pkt_gen;
  logic [GEN_W-1:0] tx_gen;
  logic [GEN_W-1:0] free_gen;

  assign pkt_take = o_pkt_tag_valid && i_pkt_tag_ready;
  assign tx_take = o_tx_tag_valid && i_tx_tag_ready;
  assign {pkt_full_index, pkt_gen} = o_pkt_tag;
  assign {tx_full_index, tx_gen} = o_tx_tag;
  assign {free_full_index, free_gen} = i_free;
  assign pkt_index = pkt_full_index[IDX_W-1:0];
  assign tx_index = tx_full_index[IDX_W-1:0];
  assign free_index = free_full_index[IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= '0;
      live_count_r <= '0;
      dropped_r    <= '0;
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
        gen_r[free_index]  <= free_gen;
      end
      live_count_r <= live_count_r + LIVE_W'(pkt_take) + LIVE_W'(tx_take) - LIVE_W'(i_free_valid);
      dropped_r <= dropped_r + LIVE_W'(o_ecc_lost);
      if (i_pkt_tag_ready && i_tx_tag_ready && !i_free_valid) begin
        quiet_r <= quiet_r == QUIET_W'(RETURN_BOUND) ? quiet_r : quiet_r + 1'b1;
      end else begin
        quiet_r <= '0;
      end
    end
  end

  // ASSERTIONS
  a_rel_free_pkt_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pkt_take |-> 32'(pkt_full_index) < NUM_TRACK);
  a_rel_free_tx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_take |-> 32'(tx_full_index) < NUM_TRACK);
  a_rel_free_pkt_owned_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pkt_take |-> !live_r[pkt_index]);
  a_rel_free_tx_owned_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_take |-> !live_r[tx_index]);
  a_rel_free_takes_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pkt_take && tx_take |-> pkt_index != tx_index);
  a_rel_free_pkt_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pkt_take |-> pkt_gen == gen_r[pkt_index]);
  a_rel_free_tx_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_take |-> tx_gen == gen_r[tx_index]);
  a_rel_free_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet_r == QUIET_W'(RETURN_BOUND) |->
      live_count_r + dropped_r == LIVE_W'(NUM_TRACK) && !o_pkt_tag_valid && !o_tx_tag_valid);

  // The formal proof assumes this of kh_rel
  a_rel_free_frees_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> 32'(free_full_index) < NUM_TRACK && live_r[free_index]);

endmodule

bind kh_rel_free kh_chk_rel_free #(
    .NUM_TRACK(NUM_TRACK),
    .INDEX_W  ($bits(o_pkt_tag.index)),
    .GEN_W    ($bits(o_pkt_tag.gen))
) u_chk_rel_free (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_pkt_tag_valid(o_pkt_tag_valid),
    .i_pkt_tag_ready(i_pkt_tag_ready),
    .o_pkt_tag      (o_pkt_tag),
    .o_tx_tag_valid (o_tx_tag_valid),
    .i_tx_tag_ready (i_tx_tag_ready),
    .o_tx_tag       (o_tx_tag),
    .i_free_valid   (i_free_valid),
    .i_free         (i_free),
    .o_ecc_lost     (o_ecc_lost)
);
