// Walk that ends poisoned message records once no live entry of theirs remains.
module kh_rel_poison #(
    parameter int NUM_TRACK = 1024,
    parameter int NUM_REC = 192,
    localparam int IDX_W = $clog2(NUM_TRACK),
    localparam int REC_W = $clog2(NUM_REC)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Poisoning at write-back
    input logic             i_set,
    input logic [REC_W-1:0] i_set_rec,
    input logic             i_clear,    // the record of i_set_rec is dead, end its wait

    // Entry flops
    input logic [NUM_TRACK-1:0] i_live,
    input logic [NUM_TRACK-1:0] i_has_msg,
    input logic [    REC_W-1:0] i_msg_rec      [NUM_TRACK],
    input logic                 i_alloc,
    input logic                 i_alloc_has_msg,
    input logic [    REC_W-1:0] i_alloc_rec,

    output logic [NUM_REC-1:0] o_wait,  // poisoned, done not yet due
    output logic [NUM_REC-1:0] o_clean  // pulse: no live entry seen in a whole walk
);

  logic [NUM_REC-1:0] poison_r;
  logic [NUM_REC-1:0] armed_r;  // poisoned when the walk started
  logic [NUM_REC-1:0] seen_r;  // a live or newly allocated entry was seen
  logic [NUM_REC-1:0] seen_nxt;
  logic               walk_r;
  logic [  IDX_W-1:0] walk_idx_r;
  logic               sample_valid_r;
  logic               sample_last_r;
  logic               sample_hit_r;
  logic [  REC_W-1:0] sample_rec_r;

  // SAMPLE
  // One entry per cycle, registered before its record is marked.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
      sample_last_r  <= 1'b0;
    end else begin
      sample_valid_r <= walk_r;
      sample_last_r  <= walk_r && 32'(walk_idx_r) == NUM_TRACK - 1;
    end
  end

  always_ff @(posedge i_clk) begin
    sample_hit_r <= i_live[walk_idx_r] && i_has_msg[walk_idx_r];
    sample_rec_r <= i_msg_rec[walk_idx_r];
  end

  // MARK
  always_comb begin
    seen_nxt = seen_r;
    if (sample_valid_r && sample_hit_r) begin
      seen_nxt[sample_rec_r] = 1'b1;
    end
    if (i_alloc && i_alloc_has_msg) begin
      seen_nxt[i_alloc_rec] = 1'b1;
    end
  end

  always_comb begin
    o_clean = '0;
    if (sample_last_r) begin
      o_clean = armed_r & ~seen_nxt;
    end
    if (i_set || i_clear) begin
      o_clean[i_set_rec] = 1'b0;
    end
  end

  // WALK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poison_r   <= '0;
      armed_r    <= '0;
      seen_r     <= '0;
      walk_r     <= 1'b0;
      walk_idx_r <= '0;
    end else begin
      if (!walk_r && !sample_valid_r && poison_r != '0) begin
        walk_r     <= 1'b1;
        walk_idx_r <= '0;
        armed_r    <= poison_r;
        seen_r     <= '0;
      end else begin
        seen_r <= seen_nxt;
        if (walk_r) begin
          walk_r     <= 32'(walk_idx_r) != NUM_TRACK - 1;
          walk_idx_r <= walk_idx_r + 1'b1;
        end
      end
      poison_r <= (poison_r & ~o_clean & ~(NUM_REC'(i_clear) << i_set_rec)) |
          (NUM_REC'(i_set) << i_set_rec);
    end
  end

  assign o_wait = poison_r;

  // ASSERTIONS
  a_clean_was_poisoned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_clean & ~poison_r) == '0);
  a_walk_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_r |-> 32'(walk_idx_r) < NUM_TRACK);

endmodule
