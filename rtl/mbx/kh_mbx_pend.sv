// Pending mailbox messages: slot writes, in-order publication, rollback and pending dedup entries.
module kh_mbx_pend
  import kh_pkg::*;
  import kh_mbx_pkg::*;
#(
    parameter int unsigned NUM_SETS = LARGE_NUM_DEDUP / DEDUP_WAYS,
    parameter int unsigned NUM_PEND = MBX_NUM_PEND,
    parameter int unsigned NUM_SLOT = MBX_NUM_SLOT,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned PEND_W = $clog2(NUM_PEND),
    localparam int unsigned COUNT_W = $clog2(NUM_PEND + 1)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Allocation at accept
    input  logic                           i_alloc_valid,
    input  kh_mbx_msg_t                    i_alloc_msg,
    input  logic          [     SET_W-1:0] i_alloc_set,
    input  logic          [ MBX_WAY_W-1:0] i_alloc_way,
    input  logic          [     PTR_W-1:0] i_alloc_seq,
    output logic          [    PEND_W-1:0] o_alloc_index,
    output logic          [   COUNT_W-1:0] o_count,
    // Query for the next decision
    input  kh_mbx_key_t                    i_query_key,
    input  logic          [     SET_W-1:0] i_query_set,
    input  logic          [      VI_W-1:0] i_query_vi,
    output logic                           o_query_hit_pending,
    output logic                           o_query_hit_delivered,
    output logic          [DEDUP_WAYS-1:0] o_query_ways,
    output logic                           o_query_recovering,
    // Sweep guard
    input  logic          [     SET_W-1:0] i_sweep_set,
    output logic          [DEDUP_WAYS-1:0] o_sweep_reserved,
    // Write responses
    input  logic                           i_b_valid,
    input  kh_mem_bresp_t                  i_b,
    output logic                           o_fault_valid,
    output kh_mbx_msg_t                    o_fault_msg,
    // Publication, one per cycle
    input  logic                           i_publish_ready,
    output logic                           o_publish_any,
    output logic                           o_publish_valid,
    output kh_mbx_msg_t                    o_publish_msg,
    output logic          [     SET_W-1:0] o_publish_set,
    output logic          [ MBX_WAY_W-1:0] o_publish_way,
    output logic          [     PTR_W-1:0] o_publish_seq,
    // Rollback after a slot fault, one NACK FAULT per cycle
    input  logic                           i_nack_ready,
    output logic                           o_nack_valid,
    output kh_mbx_msg_t                    o_nack_msg,
    output logic                           o_nack_prot,            // VI torn down, NACK PROT
    output logic                           o_rollback_valid,
    output logic          [     PTR_W-1:0] o_rollback_seq,
    // Teardown or uncorrectable pointer word: every unpublished message of the VI is NACKed
    // The teardown cause does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_teardown_t                   i_teardown,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_kill_valid,
    input  logic          [      VI_W-1:0] i_kill_vi,
    // Lookups in flight (issued and not yet decided) and decisions this cycle
    input  logic          [  NUM_SLOT-1:0] i_lookups,
    input  logic          [  NUM_SLOT-1:0] i_decided,
    // Teardown drain
    input  logic          [      VI_W-1:0] i_busy_vi,
    output logic                           o_vi_busy
);

  // STATE
  logic [NUM_PEND-1:0] valid_r;
  logic [NUM_PEND-1:0] writing_r;  // slot write has no B response yet
  logic [NUM_PEND-1:0] written_r;  // B response without a fault
  logic [NUM_PEND-1:0] delivered_r;
  logic [NUM_PEND-1:0] doomed_r;  // to be NACKed by the rollback
  logic [NUM_PEND-1:0] killed_r;  // NACK PROT rather than FAULT
  logic [NUM_PEND-1:0] older_r[NUM_PEND];  // unpublished older entries of the same VI
  logic [NUM_PEND-1:0] same_vi_r[NUM_PEND];
  logic [NUM_SLOT-1:0] wait_r[NUM_PEND];  // lookups that may have missed the RAM write
  kh_mbx_msg_t msg_r[NUM_PEND];
  logic [SET_W-1:0] set_r[NUM_PEND];
  logic [MBX_WAY_W-1:0] way_r[NUM_PEND];
  logic [PTR_W-1:0] seq_r[NUM_PEND];  // reserved tail taken at accept

  logic [NUM_PEND-1:0] unpublished;
  assign unpublished = valid_r & ~delivered_r;

  function automatic logic [NUM_PEND-1:0] lowest(input logic [NUM_PEND-1:0] request);
    return request & (~request + 1'b1);
  endfunction

  function automatic logic [PEND_W-1:0] encode(input logic [NUM_PEND-1:0] onehot);
    logic [PEND_W-1:0] index;
    index = '0;
    for (int entry = 0; entry < NUM_PEND; entry++) begin
      if (onehot[entry]) begin
        index = index | PEND_W'(entry);
      end
    end
    return index;
  endfunction

  // ALLOCATION
  logic [NUM_PEND-1:0] alloc_onehot;
  logic [NUM_PEND-1:0] alloc_free;

  assign alloc_free = lowest(~valid_r);
  assign alloc_onehot = i_alloc_valid ? alloc_free : '0;
  assign o_alloc_index = encode(alloc_free);

  // The count is registered for the head intake. Retirements are counted from flop state, and
  // the late allocation and rollback NACK, at most one each, only adjust the sum.
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] kept_count;

  assign o_count = count_r;

  // QUERY
  always_comb begin
    o_query_hit_pending = 1'b0;
    o_query_hit_delivered = 1'b0;
    o_query_ways = '0;
    o_query_recovering = 1'b0;
    o_sweep_reserved = '0;
    o_vi_busy = 1'b0;
    for (int entry = 0; entry < NUM_PEND; entry++) begin
      if (valid_r[entry]) begin
        if (msg_r[entry].key == i_query_key) begin
          if (delivered_r[entry]) begin
            o_query_hit_delivered = 1'b1;
          end else begin
            o_query_hit_pending = 1'b1;
          end
        end
        if (set_r[entry] == i_query_set) begin
          o_query_ways[way_r[entry]] = 1'b1;
        end
        if (set_r[entry] == i_sweep_set) begin
          o_sweep_reserved[way_r[entry]] = 1'b1;
        end
        if (doomed_r[entry] && msg_r[entry].vi == i_query_vi) begin
          o_query_recovering = 1'b1;
        end
        if (!delivered_r[entry] && msg_r[entry].vi == i_busy_vi) begin
          o_vi_busy = 1'b1;
        end
      end
    end
  end

  // PUBLICATION
  // The oldest unpublished message of a VI whose write is done moves the published tail.
  logic [NUM_PEND-1:0] publish_ready;
  logic [NUM_PEND-1:0] publish_onehot;
  logic [  PEND_W-1:0] publish_index;

  always_comb begin
    for (int entry = 0; entry < NUM_PEND; entry++) begin
      publish_ready[entry] = unpublished[entry] && written_r[entry] && !doomed_r[entry] &&
          (older_r[entry] & unpublished) == '0;
    end
  end

  assign o_publish_any   = publish_ready != '0;
  assign publish_onehot  = i_publish_ready ? lowest(publish_ready) : '0;
  assign publish_index   = encode(lowest(publish_ready));
  assign o_publish_valid = publish_onehot != '0;
  assign o_publish_msg   = msg_r[publish_index];
  assign o_publish_set   = set_r[publish_index];
  assign o_publish_way   = way_r[publish_index];
  assign o_publish_seq   = seq_r[publish_index];

  // WRITE RESPONSES
  logic [  PEND_W-1:0] b_index;
  logic [NUM_PEND-1:0] b_onehot;
  logic                b_fault;
  logic [NUM_PEND-1:0] doom_set;

  assign b_index = PEND_W'(i_b.tag);
  assign b_onehot = i_b_valid ? (NUM_PEND'(1) << b_index) : '0;
  assign b_fault = i_b_valid && i_b.fault != MFLT_NONE;
  assign o_fault_valid = b_fault;
  assign o_fault_msg = msg_r[b_index];

  // A fault dooms every unpublished message of its VI, except one published in this cycle.
  // A kill does the same for its VI.
  logic [NUM_PEND-1:0] kill_set;

  always_comb begin
    for (int entry = 0; entry < NUM_PEND; entry++) begin
      kill_set[entry] = unpublished[entry] && !publish_onehot[entry] &&
          ((i_kill_valid && msg_r[entry].vi == i_kill_vi) ||
           (i_teardown.valid && msg_r[entry].vi == i_teardown.vi));
    end
  end

  assign doom_set = (b_fault ?
      ((same_vi_r[b_index] & unpublished & ~publish_onehot) | b_onehot) : '0) | kill_set;

  // ROLLBACK
  // A doomed message is NACKed once no doomed message of its VI still waits for its B response.
  // The youngest goes first, so the last one NACKed holds the published tail as its slot
  // number and the reserved tail is set back to it.
  logic [NUM_PEND-1:0] nack_ready;
  logic [NUM_PEND-1:0] nack_onehot;
  logic [  PEND_W-1:0] nack_index;
  logic [NUM_PEND-1:0] younger_doomed;

  always_comb begin
    younger_doomed = '0;
    for (int entry = 0; entry < NUM_PEND; entry++) begin
      if (valid_r[entry] && doomed_r[entry]) begin
        younger_doomed = younger_doomed | older_r[entry];
      end
    end
    for (int entry = 0; entry < NUM_PEND; entry++) begin
      nack_ready[entry] = valid_r[entry] && doomed_r[entry] && !writing_r[entry] &&
          !younger_doomed[entry] && (same_vi_r[entry] & doomed_r & writing_r) == '0;
    end
  end

  assign nack_onehot = i_nack_ready ? lowest(nack_ready) : '0;
  assign nack_index = encode(lowest(nack_ready));
  assign o_nack_valid = nack_onehot != '0;
  assign o_nack_msg = msg_r[nack_index];
  assign o_nack_prot = killed_r[nack_index];
  // The last doomed message of the VI ends the recovery and rolls the reserved tail back
  assign o_rollback_valid = o_nack_valid && (same_vi_r[nack_index] & doomed_r) == '0;
  assign o_rollback_seq = seq_r[nack_index];

  // RETIREMENT
  logic [NUM_PEND-1:0] retire;
  logic [NUM_PEND-1:0] remove;
  logic [NUM_PEND-1:0] keep;
  logic [NUM_PEND-1:0] alloc_same_vi;
  logic                alloc_doomed;

  always_comb begin
    for (int entry = 0; entry < NUM_PEND; entry++) begin
      retire[entry] = valid_r[entry] && delivered_r[entry] && wait_r[entry] == '0;
      alloc_same_vi[entry] = valid_r[entry] && msg_r[entry].vi == i_alloc_msg.vi;
    end
  end

  always_comb begin
    kept_count = '0;
    for (int entry = 0; entry < NUM_PEND; entry++) begin
      kept_count = kept_count + COUNT_W'(valid_r[entry] && !retire[entry]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= kept_count + COUNT_W'(i_alloc_valid) - COUNT_W'(o_nack_valid);
    end
  end

  assign remove = retire | nack_onehot;
  assign keep = valid_r & ~remove;
  // A message accepted while its VI recovers joins the rollback
  assign alloc_doomed = (b_fault && msg_r[b_index].vi == i_alloc_msg.vi) ||
      (alloc_same_vi & doomed_r) != '0;

  // FLAGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      writing_r   <= '0;
      written_r   <= '0;
      delivered_r <= '0;
      doomed_r    <= '0;
      killed_r    <= '0;
      for (int entry = 0; entry < NUM_PEND; entry++) begin
        older_r[entry]   <= '0;
        same_vi_r[entry] <= '0;
        wait_r[entry]    <= '0;
      end
    end else begin
      valid_r <= (valid_r & ~remove) | alloc_onehot;
      writing_r <= (writing_r & ~b_onehot) | alloc_onehot;
      written_r <= (written_r & ~alloc_onehot) | (b_onehot & ~{NUM_PEND{b_fault}});
      delivered_r <= (delivered_r & ~alloc_onehot) | publish_onehot;
      doomed_r    <= (doomed_r & ~alloc_onehot & ~nack_onehot) | doom_set |
          (alloc_doomed ? alloc_onehot : '0);
      killed_r <= (killed_r & ~alloc_onehot) | kill_set;

      for (int entry = 0; entry < NUM_PEND; entry++) begin
        older_r[entry]   <= older_r[entry] & ~publish_onehot & ~remove;
        same_vi_r[entry] <= same_vi_r[entry] & ~remove;
        if (alloc_onehot[entry]) begin
          older_r[entry]   <= alloc_same_vi & keep & unpublished & ~publish_onehot;
          same_vi_r[entry] <= alloc_same_vi & keep;
        end else if (i_alloc_valid && alloc_same_vi[entry] && keep[entry]) begin
          same_vi_r[entry] <= (same_vi_r[entry] & ~remove) | alloc_onehot;
        end

        if (publish_onehot[entry]) begin
          wait_r[entry] <= i_lookups;
        end else begin
          wait_r[entry] <= wait_r[entry] & ~i_decided;
        end
      end
    end
  end

  // PAYLOAD
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < NUM_PEND; entry++) begin
      if (alloc_onehot[entry]) begin
        msg_r[entry] <= i_alloc_msg;
        set_r[entry] <= i_alloc_set;
        way_r[entry] <= i_alloc_way;
        seq_r[entry] <= i_alloc_seq;
      end
    end
  end

  // ASSERTIONS
  a_count_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == $countones(valid_r));
  a_nack_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (nack_onehot & retire) == '0);
  a_alloc_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !(&valid_r));
  a_b_matches_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> 32'(i_b.tag) < NUM_PEND && valid_r[b_index] && writing_r[b_index]);
  a_one_removal_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (publish_onehot & nack_onehot) == '0);
  a_published_were_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (delivered_r & ~written_r) == '0);
  a_doomed_never_published :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (delivered_r & doomed_r) == '0);
  a_killed_are_doomed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (killed_r & valid_r & ~doomed_r) == '0);
  a_no_alloc_on_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !(i_kill_valid && i_alloc_msg.vi == i_kill_vi) &&
      !(i_teardown.valid && i_alloc_msg.vi == i_teardown.vi));

endmodule
