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

    // Wheel pops in, pops to the pipeline out
    input  logic             i_wheel_valid,
    input  logic [IDX_W-1:0] i_wheel_index,
    output logic             o_wheel_take,
    output logic             o_pop_valid,
    output logic [IDX_W-1:0] o_pop_index,
    output logic             o_pop_rescue,   // the offered pop is a rescue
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

  assign hit_live = hit_r && suspect_r[hit_index_r] && i_linked[hit_index_r];
  // The wheel candidate has left its list but is not yet taken, so it is never rescued
  assign rescue = hit_live && !(i_wheel_valid && i_wheel_index == hit_index_r);
  assign sample = scan_r && (!hit_live || (rescue && i_pop_take));

  assign o_pop_valid = rescue || i_wheel_valid;
  assign o_pop_rescue = rescue;
  assign o_pop_index = rescue ? hit_index_r : i_wheel_index;
  assign o_wheel_take = i_pop_take && !rescue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      suspect_r    <= '0;
      turns_r      <= '0;
      scan_r       <= 1'b0;
      scan_index_r <= '0;
      hit_r        <= 1'b0;
    end else if (i_cut) begin
      suspect_r <= (suspect_r | i_linked) & ~(NUM_TRACK'(i_pop_take) << o_pop_index);
      turns_r   <= TURN_W'(NUM_SLOT);
      scan_r    <= 1'b0;
      hit_r     <= 1'b0;
    end else begin
      if (i_pop_take) begin
        suspect_r[o_pop_index] <= 1'b0;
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
      end else if (!scan_r && (!hit_live || (rescue && i_pop_take))) begin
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

endmodule
