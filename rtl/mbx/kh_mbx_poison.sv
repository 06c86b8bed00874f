// Dedup sets poisoned by an uncorrectable way, held for one lifetime L + H and then cleared.
module kh_mbx_poison
  import kh_pkg::*;
  import kh_mbx_pkg::*;
#(
    parameter int unsigned NUM_SETS = LARGE_NUM_DEDUP / DEDUP_WAYS,
    parameter int unsigned NUM_POISON = MBX_NUM_POISON,
    localparam int unsigned SET_W = $clog2(NUM_SETS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [    TIME_W-1:0] i_time,
    input  logic [      TIME_W:0] i_margin_limit,  // L + H
    // Check for the next decision
    input  logic [     SET_W-1:0] i_query_set,
    output logic                  o_query_hit,
    // Uncorrectable ways found by a decided lookup
    input  logic                  i_insert_valid,
    input  logic [     SET_W-1:0] i_insert_set,
    input  logic [DEDUP_WAYS-1:0] i_insert_ways,
    // A delivery rewrites its way whole
    input  logic                  i_wr_valid,
    input  logic [     SET_W-1:0] i_wr_set,
    input  logic [ MBX_WAY_W-1:0] i_wr_way,
    // Clear of the bad ways once the poison has aged
    output logic                  o_clear_valid,
    output logic [     SET_W-1:0] o_clear_set,
    output logic [DEDUP_WAYS-1:0] o_clear_ways,
    input  logic                  i_clear_done
);

  localparam int unsigned INDEX_W = $clog2(NUM_POISON);

  // TABLE
  logic [NUM_POISON-1:0] valid_r;
  logic [     SET_W-1:0] set_r   [NUM_POISON];
  logic [DEDUP_WAYS-1:0] ways_r  [NUM_POISON];
  logic [    TIME_W-1:0] stamp_r [NUM_POISON];

  function automatic logic [INDEX_W-1:0] first(input logic [NUM_POISON-1:0] request);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int entry = NUM_POISON - 1; entry >= 0; entry--) begin
      if (request[entry]) begin
        index = INDEX_W'(entry);
      end
    end
    return index;
  endfunction

  // LOOKUP
  logic [NUM_POISON-1:0] query_match;
  logic [NUM_POISON-1:0] insert_match;
  logic [NUM_POISON-1:0] aged;

  always_comb begin
    for (int entry = 0; entry < NUM_POISON; entry++) begin
      query_match[entry] = valid_r[entry] && set_r[entry] == i_query_set;
      insert_match[entry] = valid_r[entry] && set_r[entry] == i_insert_set;
      aged[entry] = valid_r[entry] && {1'b0, i_time - stamp_r[entry]} > i_margin_limit;
    end
  end

  assign o_query_hit = query_match != '0;

  // CLEAR
  logic [INDEX_W-1:0] clear_index;
  logic               clear_free;

  assign clear_index   = first(aged);
  assign o_clear_valid = aged != '0 && ways_r[clear_index] != '0;
  assign o_clear_set   = set_r[clear_index];
  assign o_clear_ways  = ways_r[clear_index];
  assign clear_free    = aged != '0 && (ways_r[clear_index] == '0 || i_clear_done);

  // INSERT
  // A new bad way in a held set restarts its lifetime, because it may hold an entry delivered
  // after the first stamp. A set that finds the table full is not held, and
  // its own unreadable way keeps answering BUSY until a later lookup finds room.
  logic               insert_new;
  logic [INDEX_W-1:0] insert_index;
  logic [INDEX_W-1:0] free_index;

  assign free_index   = first(~valid_r);
  assign insert_new   = i_insert_valid && insert_match == '0 && valid_r != '1;
  assign insert_index = insert_match != '0 ? first(insert_match) : free_index;

  logic                  insert_any;
  logic [DEDUP_WAYS-1:0] ways_nxt     [NUM_POISON];

  logic                  insert_grows;

  // Only a way not yet held restarts the lifetime, so lookups of a held set do not extend it
  assign insert_grows = insert_new ||
      (insert_match != '0 && (i_insert_ways & ~ways_r[insert_index]) != '0);
  assign insert_any = i_insert_valid && insert_grows;

  // A delivery into a held set drops its way from the clear
  always_comb begin
    for (int entry = 0; entry < NUM_POISON; entry++) begin
      ways_nxt[entry] = ways_r[entry];
      if (insert_any && insert_index == INDEX_W'(entry)) begin
        ways_nxt[entry] = (insert_new ? '0 : ways_r[entry]) | i_insert_ways;
      end
      if (i_wr_valid && (insert_any && insert_index == INDEX_W'(entry) ? i_insert_set : set_r[entry])
          == i_wr_set) begin
        ways_nxt[entry][i_wr_way] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (clear_free) begin
        valid_r[clear_index] <= 1'b0;
      end
      if (insert_any) begin
        valid_r[insert_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < NUM_POISON; entry++) begin
      ways_r[entry] <= ways_nxt[entry];
    end
    if (insert_any) begin
      set_r[insert_index]   <= i_insert_set;
      stamp_r[insert_index] <= i_time;
    end
  end

  // ASSERTIONS
  a_clear_done_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_done |-> o_clear_valid);
  a_one_entry_per_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(insert_match));
  a_insert_has_ways :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert_valid |-> i_insert_ways != '0);

endmodule
