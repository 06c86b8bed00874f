// Proof harness for kh_mbx_pend: publication order and one end for every reserved slot.
module mbx_prove
  import kh_pkg::*;
  import kh_mbx_pkg::*;
#(
    // Smallest table that still has messages of one VI behind each other
    localparam int unsigned NUM_SETS = 4,
    localparam int unsigned NUM_PEND = 4,
    localparam int unsigned NUM_SLOT = MBX_NUM_SLOT,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned PEND_W = $clog2(NUM_PEND),
    localparam int unsigned COUNT_W = $clog2(NUM_PEND + 1)
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_alloc_valid,
    input kh_mbx_msg_t                   i_alloc_msg,
    input logic          [    SET_W-1:0] i_alloc_set,
    input logic          [MBX_WAY_W-1:0] i_alloc_way,
    input logic          [    PTR_W-1:0] i_alloc_seq,
    input kh_mbx_key_t                   i_query_key,
    input logic          [    SET_W-1:0] i_query_set,
    input logic          [     VI_W-1:0] i_query_vi,
    input logic          [    SET_W-1:0] i_sweep_set,
    input logic                          i_b_valid,
    input kh_mem_bresp_t                 i_b,
    input logic                          i_publish_ready,
    input logic                          i_nack_ready,
    input kh_teardown_t                  i_teardown,
    input logic                          i_kill_valid,
    input logic          [     VI_W-1:0] i_kill_vi,
    input logic          [ NUM_SLOT-1:0] i_lookups,
    input logic          [ NUM_SLOT-1:0] i_decided,
    input logic          [     VI_W-1:0] i_busy_vi
);

  // DUT
  logic        [    PEND_W-1:0] o_alloc_index;
  logic        [   COUNT_W-1:0] o_count;
  logic                         o_query_hit_pending;
  logic                         o_query_hit_delivered;
  logic        [DEDUP_WAYS-1:0] o_query_ways;
  logic                         o_query_recovering;
  logic        [DEDUP_WAYS-1:0] o_sweep_reserved;
  logic                         o_fault_valid;
  kh_mbx_msg_t                  o_fault_msg;
  logic                         o_publish_any;
  logic                         o_publish_valid;
  kh_mbx_msg_t                  o_publish_msg;
  logic        [     SET_W-1:0] o_publish_set;
  logic        [ MBX_WAY_W-1:0] o_publish_way;
  logic        [     PTR_W-1:0] o_publish_seq;
  logic                         o_nack_valid;
  kh_mbx_msg_t                  o_nack_msg;
  logic                         o_nack_prot;
  logic                         o_rollback_valid;
  logic        [     PTR_W-1:0] o_rollback_seq;
  logic                         o_vi_busy;

  kh_mbx_pend u_dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_alloc_valid        (i_alloc_valid),
      .i_alloc_msg          (i_alloc_msg),
      .i_alloc_set          (i_alloc_set),
      .i_alloc_way          (i_alloc_way),
      .i_alloc_seq          (i_alloc_seq),
      .o_alloc_index        (o_alloc_index),
      .o_count              (o_count),
      .i_query_key          (i_query_key),
      .i_query_set          (i_query_set),
      .i_query_vi           (i_query_vi),
      .o_query_hit_pending  (o_query_hit_pending),
      .o_query_hit_delivered(o_query_hit_delivered),
      .o_query_ways         (o_query_ways),
      .o_query_recovering   (o_query_recovering),
      .i_sweep_set          (i_sweep_set),
      .o_sweep_reserved     (o_sweep_reserved),
      .i_b_valid            (i_b_valid),
      .i_b                  (i_b),
      .o_fault_valid        (o_fault_valid),
      .o_fault_msg          (o_fault_msg),
      .i_publish_ready      (i_publish_ready),
      .o_publish_any        (o_publish_any),
      .o_publish_valid      (o_publish_valid),
      .o_publish_msg        (o_publish_msg),
      .o_publish_set        (o_publish_set),
      .o_publish_way        (o_publish_way),
      .o_publish_seq        (o_publish_seq),
      .i_nack_ready         (i_nack_ready),
      .o_nack_valid         (o_nack_valid),
      .o_nack_msg           (o_nack_msg),
      .o_nack_prot          (o_nack_prot),
      .o_rollback_valid     (o_rollback_valid),
      .o_rollback_seq       (o_rollback_seq),
      .i_teardown           (i_teardown),
      .i_kill_valid         (i_kill_valid),
      .i_kill_vi            (i_kill_vi),
      .i_lookups            (i_lookups),
      .i_decided            (i_decided),
      .i_busy_vi            (i_busy_vi),
      .o_vi_busy            (o_vi_busy)
  );

  // The entries published and NACKed in this cycle
  wire [PEND_W-1:0] probe_publish_index;
  wire [PEND_W-1:0] probe_nack_index;

  // RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // RESERVED SLOTS
  // A reserved slot is live from its accept until it is published or rolled back. Each keeps
  // its VI, its slot number and the live slots of its VI reserved before it.
  logic [NUM_PEND-1:0] live_r;
  logic [NUM_PEND-1:0] written_r;  // write response without a fault
  logic [NUM_PEND-1:0] answered_r;  // write response returned
  logic [NUM_PEND-1:0] before_r                                     [NUM_PEND];
  logic [    VI_W-1:0] vi_r                                         [NUM_PEND];
  logic [   PTR_W-1:0] seq_r                                        [NUM_PEND];
  logic [NUM_PEND-1:0] ended;
  logic [NUM_PEND-1:0] same_vi;
  logic [  PEND_W-1:0] b_entry;

  assign b_entry = PEND_W'(i_b.tag);

  always_comb begin
    ended = '0;
    if (o_publish_valid) begin
      ended[probe_publish_index] = 1'b1;
    end
    if (o_nack_valid) begin
      ended[probe_nack_index] = 1'b1;
    end
    for (int entry = 0; entry < NUM_PEND; entry++) begin
      same_vi[entry] = live_r[entry] && vi_r[entry] == i_alloc_msg.vi;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= '0;
      written_r  <= '0;
      answered_r <= '0;
      for (int entry = 0; entry < NUM_PEND; entry++) begin
        before_r[entry] <= '0;
      end
    end else begin
      live_r <= live_r & ~ended;
      for (int entry = 0; entry < NUM_PEND; entry++) begin
        before_r[entry] <= before_r[entry] & ~ended;
      end
      if (i_b_valid) begin
        answered_r[b_entry] <= 1'b1;
        written_r[b_entry]  <= i_b.fault == MFLT_NONE;
      end
      if (i_alloc_valid) begin
        live_r[o_alloc_index]     <= 1'b1;
        written_r[o_alloc_index]  <= 1'b0;
        answered_r[o_alloc_index] <= 1'b0;
        before_r[o_alloc_index]   <= same_vi & ~ended;
      end
    end
  end

  // Cycles in a row with both answer paths ready, no accept and every slot write answered.
  // Each such cycle ends at least one slot, so no slot outlives NUM_PEND of them.
  logic [COUNT_W:0] settled_r;
  logic             settled;

  assign settled = i_publish_ready && i_nack_ready && !i_alloc_valid &&
      (live_r & ~answered_r) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !settled) begin
      settled_r <= '0;
    end else if (32'(settled_r) < NUM_PEND) begin
      settled_r <= settled_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      vi_r[o_alloc_index]  <= i_alloc_msg.vi;
      seq_r[o_alloc_index] <= i_alloc_seq;
    end
  end

  // Rules of kh_mbx: an accept only with a free entry and never for a VI torn down or killed in
  // its cycle, and one write response for each slot write
  always_comb begin
    if (started_r && i_rst_n) begin
      if (i_alloc_valid) begin
        assume (32'(o_count) < NUM_PEND);
        assume (!(i_kill_valid && i_alloc_msg.vi == i_kill_vi));
        assume (!(i_teardown.valid && i_alloc_msg.vi == i_teardown.vi));
      end
      if (i_b_valid) begin
        assume (32'(i_b.tag) < NUM_PEND);
        assume (live_r[b_entry] && !answered_r[b_entry]);
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // The published tail moves to the slot after one whose write has returned without a
      // fault, and no older slot of its VI is still unpublished
      if (o_publish_valid) begin
        assert (live_r[probe_publish_index]);
        assert (written_r[probe_publish_index]);
        assert (before_r[probe_publish_index] == '0);
        assert (o_publish_seq == seq_r[probe_publish_index]);
        assert (o_publish_msg.vi == vi_r[probe_publish_index]);
      end

      // Every reserved slot ends once: published or NACKed by the rollback, never both, and its
      // entry is not taken again before that
      if (o_nack_valid) begin
        assert (live_r[probe_nack_index]);
        assert (answered_r[probe_nack_index]);
        assert (o_nack_msg.vi == vi_r[probe_nack_index]);
        if (o_rollback_valid) begin
          assert (o_rollback_seq == seq_r[probe_nack_index]);
        end
      end
      if (o_publish_valid && o_nack_valid) begin
        assert (probe_publish_index != probe_nack_index);
      end
      if (i_alloc_valid) begin
        assert (!live_r[o_alloc_index]);
      end
      if (32'(settled_r) == NUM_PEND) begin
        assert (live_r == '0);
      end
    end
  end

endmodule
