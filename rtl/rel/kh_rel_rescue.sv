// Rescue of timer entries cut off from their list by a lost next pointer.
module kh_rel_rescue
  import kh_rel_pkg::*;
#(
    parameter int NUM_TRACK = 1024,
    localparam int IDX_W = $clog2(NUM_TRACK)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_cut,      // a next pointer read was uncorrectable
    input logic                 i_advance,  // the wheel cursor moves to the next slot
    input logic [NUM_TRACK-1:0] i_linked,

    // Entry live bits with this cycle's changes
    input logic [NUM_TRACK-1:0] i_live,
    input logic                 i_free_valid,
    input logic [    IDX_W-1:0] i_free_index,
    input logic                 i_alloc_valid,
    input logic [    IDX_W-1:0] i_alloc_index,

    // Wheel pops in, pops to the pipeline out
    input  logic             i_wheel_valid,
    input  logic [IDX_W-1:0] i_wheel_index,
    input  logic             i_wheel_load,        // the wheel loads a new candidate
    input  logic [IDX_W-1:0] i_wheel_load_index,
    output logic             o_wheel_take,
    output logic             o_pop_valid,
    output logic [IDX_W-1:0] o_pop_index,
    output logic             o_pop_rescue,        // the offered pop is a rescue
    output logic             o_pop_live,          // the offered entry is allocated
    input  logic             i_pop_take
);

  localparam int TURN_W = SLOT_W + 1;

  // SUSPECTS
  // Every entry linked at a cut is suspect until it is popped. A reachable one is popped within
  // one turn of the cursor, because no link goes further ahead, so after a full turn the
  // suspects still linked are exactly the entries cut off. One scan over the entries then pops
  // each of them once.
  logic [NUM_TRACK-1:0] suspect_r;
  logic [   TURN_W-1:0] turns_r;
  logic                 scan_r;
  logic [    IDX_W-1:0] scan_index_r;
  logic                 hit_r;
  logic [    IDX_W-1:0] hit_index_r;
  logic                 hit_live;
  logic                 rescue;
  logic                 sample;

  // POP OFFER
  // The offered pop and the live bit of its entry come from flops, so that the issue stage starts
  // from them. A rescue is held in its own register, and the wheel candidate is offered as it
  // stands with a live bit kept beside it.
  logic                 held_valid_r;
  logic [    IDX_W-1:0] held_index_r;
  logic                 held_live_r;
  logic                 held_take;
  logic                 hold;
  logic                 wheel_live_r;
  logic                 hit_live_nxt;
  logic                 held_live_nxt;
  logic                 load_live_nxt;
  logic                 wheel_live_nxt;

  assign hit_live = hit_r && suspect_r[hit_index_r] && i_linked[hit_index_r];
  // The wheel candidate has left its list but is not yet taken, so it is never rescued
  assign rescue = hit_live && !(i_wheel_valid && i_wheel_index == hit_index_r);
  assign held_take = held_valid_r && i_pop_take;
  assign hold = rescue && (!held_valid_r || held_take);
  assign sample = scan_r && (!hit_live || hold);

  assign o_pop_valid = held_valid_r || i_wheel_valid;
  assign o_pop_rescue = held_valid_r;
  assign o_pop_index = held_valid_r ? held_index_r : i_wheel_index;
  assign o_pop_live = held_valid_r ? held_live_r : wheel_live_r;
  assign o_wheel_take = i_pop_take && !held_valid_r;

  // Each live bit is looked up for the index its register holds next cycle and takes this
  // cycle's free and allocation of that entry.
  assign hit_live_nxt = (i_live[hit_index_r] && !(i_free_valid && i_free_index == hit_index_r)) ||
      (i_alloc_valid && i_alloc_index == hit_index_r);
  assign held_live_nxt = (i_live[held_index_r] && !(i_free_valid && i_free_index == held_index_r)) ||
      (i_alloc_valid && i_alloc_index == held_index_r);
  assign load_live_nxt = (i_live[i_wheel_load_index] &&
      !(i_free_valid && i_free_index == i_wheel_load_index)) ||
      (i_alloc_valid && i_alloc_index == i_wheel_load_index);
  assign wheel_live_nxt = (i_live[i_wheel_index] &&
      !(i_free_valid && i_free_index == i_wheel_index)) ||
      (i_alloc_valid && i_alloc_index == i_wheel_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else if (hold) begin
      held_valid_r <= 1'b1;
    end else if (held_take) begin
      held_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold) begin
      held_index_r <= hit_index_r;
      held_live_r  <= hit_live_nxt;
    end else begin
      held_live_r <= held_live_nxt;
    end
    wheel_live_r <= i_wheel_load ? load_live_nxt : wheel_live_nxt;
  end

  // A held rescue is out of every list, so a cut does not make it suspect again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      suspect_r    <= '0;
      turns_r      <= '0;
      scan_r       <= 1'b0;
      scan_index_r <= '0;
      hit_r        <= 1'b0;
    end else if (i_cut) begin
      suspect_r <= (suspect_r | i_linked) & ~(NUM_TRACK'(i_pop_take) << o_pop_index) &
          ~(NUM_TRACK'(held_valid_r) << held_index_r);
      turns_r <= TURN_W'(NUM_SLOT);
      scan_r <= 1'b0;
      hit_r <= 1'b0;
    end else begin
      if (i_pop_take) begin
        suspect_r[o_pop_index] <= 1'b0;
      end
      if (hold) begin
        suspect_r[hit_index_r] <= 1'b0;
      end
      if (i_advance && turns_r != '0) begin
        turns_r      <= turns_r - 1'b1;
        scan_r       <= turns_r == TURN_W'(1);
        scan_index_r <= '0;
      end else if (sample) begin
        scan_r       <= 32'(scan_index_r) != NUM_TRACK - 1;
        scan_index_r <= scan_index_r + 1'b1;
      end
      if (sample) begin
        hit_r <= suspect_r[scan_index_r] && i_linked[scan_index_r];
      end else if (!scan_r && (!hit_live || hold)) begin
        hit_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample) begin
      hit_index_r <= scan_index_r;
    end
  end

  // ASSERTIONS
  a_take_has_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_take |-> o_pop_valid);
  a_rescue_not_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rescue && i_wheel_valid |-> hit_index_r != i_wheel_index);
  a_rescue_after_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rescue |-> turns_r == '0);
  a_held_not_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_valid_r && i_wheel_valid |-> held_index_r != i_wheel_index);
  a_held_not_suspect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_valid_r |-> !suspect_r[held_index_r]);
  a_pop_live_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop_valid |-> o_pop_live == i_live[o_pop_index]);

endmodule
