// Mailbox dedup table: four SECDED way RAMs, lookup compare, clear after reset and age sweep.
module kh_mbx_dedup
  import kh_pkg::*;
  import kh_mbx_pkg::*;
#(
    parameter int unsigned NUM_SETS = LARGE_NUM_DEDUP / DEDUP_WAYS,
    localparam int unsigned SET_W = $clog2(NUM_SETS)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic          [    TIME_W-1:0] i_time,
    input  logic          [    TIME_W-1:0] i_lifetime,
    input  logic          [          23:0] i_rx_hold,
    // Lookup, answered the next cycle
    input  logic                           i_lookup_shown,        // head flit offered
    input  logic                           i_lookup_valid,
    input  logic          [     SET_W-1:0] i_lookup_set,
    input  kh_mbx_key_t                    i_lookup_key,
    input  logic          [    TIME_W-1:0] i_lookup_arrival,
    output logic                           o_ret_valid,
    output logic          [DEDUP_WAYS-1:0] o_ret_held,            // way not free for a new message
    output logic          [DEDUP_WAYS-1:0] o_ret_match,
    output logic          [DEDUP_WAYS-1:0] o_ret_corrected,
    output logic          [DEDUP_WAYS-1:0] o_ret_uncorrectable,   // held, never a match
    // Delivery write
    input  logic                           i_wr_valid,
    input  logic          [     SET_W-1:0] i_wr_set,
    input  logic          [ MBX_WAY_W-1:0] i_wr_way,
    input  kh_mbx_entry_t                  i_wr_entry,
    // Clear of the unreadable ways of a poisoned set, when no delivery takes the port
    input  logic                           i_poison_clear_valid,
    input  logic          [     SET_W-1:0] i_poison_clear_set,
    input  logic          [DEDUP_WAYS-1:0] i_poison_clear_ways,
    output logic                           o_poison_clear_done,
    output logic          [      TIME_W:0] o_margin_limit,        // L + H
    // Sweep guard: ways of o_sweep_set held by a pending entry
    output logic          [     SET_W-1:0] o_sweep_set,
    input  logic          [DEDUP_WAYS-1:0] i_sweep_reserved,
    output logic                           o_clearing
);

  localparam int unsigned ENTRY_W = $bits(kh_mbx_entry_t);

  // CLEAR AFTER RESET
  logic             clearing_r;
  logic [SET_W-1:0] clear_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r  <= 1'b1;
      clear_set_r <= '0;
    end else if (clearing_r) begin
      clear_set_r <= clear_set_r + 1'b1;
      if (32'(clear_set_r) == NUM_SETS - 1) begin
        clearing_r <= 1'b0;
      end
    end
  end

  assign o_clearing = clearing_r;

  // READ PORT
  logic                           sweep_read;
  logic                           sweep_eval_r;
  logic          [     SET_W-1:0] sweep_set_r;
  logic                           rd_en;
  logic          [     SET_W-1:0] rd_set;
  kh_mbx_entry_t                  rd_entry         [DEDUP_WAYS];
  logic          [   ENTRY_W-1:0] rd_data          [DEDUP_WAYS];
  logic          [DEDUP_WAYS-1:0] rd_corrected;
  logic          [DEDUP_WAYS-1:0] rd_uncorrectable;
  // Read valids duplicate lookup_r and sweep_eval_r
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [DEDUP_WAYS-1:0] rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lookups take the port, the sweep uses the idle cycles. An offered head flit reads its set
  // whether or not it is taken, so the address select stays off the ready path, because the
  // address drives every macro of the four ways.
  assign sweep_read = !clearing_r && !i_lookup_shown && !sweep_eval_r;
  assign rd_en = i_lookup_shown || sweep_read;
  assign rd_set = i_lookup_shown ? i_lookup_set : sweep_set_r;

  // WRITE PORTS
  logic          [DEDUP_WAYS-1:0] deliver_way;
  logic          [DEDUP_WAYS-1:0] expired;
  logic          [DEDUP_WAYS-1:0] sweep_clear;
  logic          [DEDUP_WAYS-1:0] poison_clear;
  logic                           poison_blocked;
  logic          [DEDUP_WAYS-1:0] wr_en;
  logic          [     SET_W-1:0] wr_set         [DEDUP_WAYS];
  kh_mbx_entry_t                  wr_entry       [DEDUP_WAYS];

  // A poison clear goes out whole or waits, so no way of the set is left behind
  assign poison_blocked = (deliver_way & i_poison_clear_ways) != '0;
  assign o_poison_clear_done = i_poison_clear_valid && !clearing_r && !poison_blocked;

  always_comb begin
    for (int way = 0; way < DEDUP_WAYS; way++) begin
      deliver_way[way] = i_wr_valid && i_wr_way == MBX_WAY_W'(way);
    end
  end

  always_comb begin
    for (int way = 0; way < DEDUP_WAYS; way++) begin
      poison_clear[way] = o_poison_clear_done && i_poison_clear_ways[way];
      sweep_clear[way] = sweep_eval_r && expired[way] && !i_sweep_reserved[way] &&
          !deliver_way[way] && !poison_clear[way];
      wr_en[way] = clearing_r || deliver_way[way] || poison_clear[way] || sweep_clear[way];
      if (clearing_r) begin
        wr_set[way] = clear_set_r;
      end else if (deliver_way[way]) begin
        wr_set[way] = i_wr_set;
      end else if (poison_clear[way]) begin
        wr_set[way] = i_poison_clear_set;
      end else begin
        wr_set[way] = sweep_set_r;
      end
      wr_entry[way] = deliver_way[way] ? i_wr_entry : '0;
    end
  end

  for (genvar way = 0; way < DEDUP_WAYS; way++) begin : g_way
    kh_ram_ecc_1r1w #(
        .DEPTH  (NUM_SETS),
        .DATA_W (ENTRY_W),
        .OUT_REG(1'b0)
    ) u_ram (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_wr_en            (wr_en[way]),
        .i_wr_addr          (wr_set[way]),
        .i_wr_data          (wr_entry[way]),
        .i_rd_en            (rd_en),
        .i_rd_addr          (rd_set),
        .o_rd_valid         (rd_valid[way]),
        .o_rd_data          (rd_data[way]),
        .o_err_corrected    (rd_corrected[way]),
        .o_err_uncorrectable(rd_uncorrectable[way])
    );

    assign rd_entry[way] = rd_data[way];
  end

  // L + H, registered off the compare path
  logic [TIME_W:0] margin_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      margin_limit_r <= '0;
    end else begin
      margin_limit_r <= {1'b0, i_lifetime} + (TIME_W + 1)'(i_rx_hold);
    end
  end

  // LOOKUP COMPARE
  logic                     lookup_r;
  kh_mbx_key_t              lookup_key_r;
  logic        [TIME_W-1:0] lookup_arrival_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_r <= 1'b0;
    end else begin
      lookup_r <= i_lookup_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lookup_valid) begin
      lookup_key_r     <= i_lookup_key;
      lookup_arrival_r <= i_lookup_arrival;
    end
  end

  // A hit needs an age of at most L at the packet's head arrival. The way stays held until
  // its age now is over L + H, because a copy stamped earlier may still be waiting upstream.
  // A way that cannot be read is held.
  always_comb begin
    for (int way = 0; way < DEDUP_WAYS; way++) begin
      o_ret_held[way] = rd_uncorrectable[way] || (rd_entry[way].valid &&
          {1'b0, i_time - rd_entry[way].stamp} <= margin_limit_r);
      o_ret_match[way] = !rd_uncorrectable[way] && rd_entry[way].valid &&
          (lookup_arrival_r - rd_entry[way].stamp) <= i_lifetime &&
          rd_entry[way].key == lookup_key_r;
    end
  end

  assign o_ret_corrected = lookup_r ? rd_corrected : '0;
  assign o_ret_uncorrectable = lookup_r ? rd_uncorrectable : '0;
  assign o_margin_limit = margin_limit_r;

  assign o_ret_valid = lookup_r;

  // AGE SWEEP
  // An entry older than L + H is cleared so that a wrapped timestamp never makes it live again.
  // A way that cannot be read is left to the poison clear, and the sweep reports nothing,
  // because it would count one bad bit again on every pass.
  assign o_sweep_set = sweep_set_r;

  always_comb begin
    for (int way = 0; way < DEDUP_WAYS; way++) begin
      expired[way] = !rd_uncorrectable[way] && rd_entry[way].valid &&
          {1'b0, i_time - rd_entry[way].stamp} > margin_limit_r;
    end
  end

  // The set is read again when a clear had to wait for its write port or a pending entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_eval_r <= 1'b0;
      sweep_set_r  <= '0;
    end else begin
      sweep_eval_r <= sweep_read;
      if (sweep_eval_r && (expired & ~sweep_clear) == '0) begin
        sweep_set_r <= (32'(sweep_set_r) == NUM_SETS - 1) ? '0 : sweep_set_r + 1'b1;
      end
    end
  end

  // ASSERTIONS
  a_no_lookup_while_evaluating :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_eval_r |-> !lookup_r);
  a_lookup_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_valid |-> i_lookup_shown);
  a_set_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lookup_valid |-> 32'(i_lookup_set) < NUM_SETS);
  a_no_delivery_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing_r |-> !i_wr_valid);
  a_poison_clear_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_poison_clear_valid |-> 32'(i_poison_clear_set) < NUM_SETS);

endmodule
