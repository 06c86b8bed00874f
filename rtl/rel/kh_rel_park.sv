// Parked resends of each VC in the order the wheel popped them, and scans of the listed entries.
module kh_rel_park
  import kh_pkg::*;
  import kh_rel_pkg::*;
#(
    parameter int NUM_TRACK = LARGE_NUM_TRACK,
    localparam int IDX_W = $clog2(NUM_TRACK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pushes from stage 3 and sweeps
    input logic             i_push,
    input logic             i_push_vc,
    input logic [IDX_W-1:0] i_push_idx,
    input logic             i_sweep,     // a teardown or stop may end parked entries

    // Offer to the issue stage
    input  logic [NUM_VC-1:0] i_room,         // the VC has room for a head and the stages
    output logic              o_offer,
    output logic              o_offer_head,   // a list head, not a scanned entry
    output logic              o_offer_vc,
    output logic [ IDX_W-1:0] o_offer_idx,
    output logic              o_offer_sweep,
    input  logic              i_take,

    // Stage 2 view
    input  logic         [NUM_VC-1:0] i_capped,
    input  logic         [ IDX_W-1:0] i_s1_idx,
    output kh_rel_park_t              o_s2_park,

    // ECC of the list words
    output logic [1:0] o_ecc_corrected,
    output logic [1:0] o_ecc_lost,
    output logic [15:0] o_ecc_index  // VC and list slot
);

  localparam int PARK_CNT_W = $clog2(NUM_TRACK + 1);

  // LISTS
  logic [   NUM_VC-1:0]                 park_in_ready;
  logic [   NUM_VC-1:0]                 park_valid;
  logic [   NUM_VC-1:0]                 park_pop;
  logic [   NUM_VC-1:0][     IDX_W-1:0] park_head;
  logic [   NUM_VC-1:0][PARK_CNT_W-1:0] park_count;
  logic [   NUM_VC-1:0]                 park_corrected;
  logic [   NUM_VC-1:0]                 park_lost;
  logic [   NUM_VC-1:0][     IDX_W-1:0] park_lost_addr;
  logic [   NUM_VC-1:0]                 head_ready;
  logic [NUM_TRACK-1:0]                 listed_r;  // the entry is in a list
  logic                                 park_turn_r;
  logic                                 orphan_valid_r;
  logic                                 orphan_sweep_r;
  logic                                 orphan_take;
  logic                                 scan_sweep_r;
  logic                                 sweep_again_r;
  logic [    IDX_W-1:0]                 orphan_idx_r;
  logic                                 scan_r;
  logic [    IDX_W-1:0]                 scan_idx_r;
  logic [   NUM_VC-1:0]                 s1_head_r;
  logic [   NUM_VC-1:0]                 park_waiting;
  logic [   NUM_VC-1:0]                 park_full;
  logic                                 park_listed_r;

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_park
    kh_fifo_ram #(
        .WIDTH(IDX_W),
        .DEPTH(NUM_TRACK),
        .ECC  (1'b1)
    ) u_park (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (i_push && i_push_vc == 1'(vc)),
        .o_ready    (park_in_ready[vc]),
        .i_data     (i_push_idx),
        .o_valid    (park_valid[vc]),
        .i_ready    (park_pop[vc]),
        .o_data     (park_head[vc]),
        .o_count    (park_count[vc]),
        .o_corrected(park_corrected[vc]),
        .o_lost     (park_lost[vc]),
        .o_lost_addr(park_lost_addr[vc])
    );

    assign head_ready[vc] = park_valid[vc] && i_room[vc];
    assign park_pop[vc] = i_take && o_offer_head && o_offer_vc == 1'(vc);

    assign park_waiting[vc] = park_count[vc] != '0 || s1_head_r[vc] ||
        (i_push && i_push_vc == 1'(vc));
    assign park_full[vc] = 32'(park_count[vc]) + 32'(i_push && i_push_vc == 1'(vc)) >= NUM_TRACK;
  end

  // The VCs take turns when both heads can go. Orphans of a lost list word come last.
  assign o_offer_vc = head_ready[1] && (park_turn_r || !head_ready[0]);
  assign o_offer_head = |head_ready;
  assign o_offer = o_offer_head || orphan_valid_r;
  assign o_offer_idx = o_offer_head ? park_head[o_offer_vc] : orphan_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_turn_r <= 1'b0;
      s1_head_r   <= '0;
      listed_r    <= '0;
    end else begin
      if (i_take && o_offer_head) begin
        park_turn_r <= !o_offer_vc;
      end
      s1_head_r <= park_pop;
      if (i_take && !(orphan_take && orphan_sweep_r)) begin
        listed_r[o_offer_idx] <= 1'b0;
      end
      if (i_push) begin
        listed_r[i_push_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    park_listed_r <= listed_r[i_s1_idx];
  end

  assign o_s2_park = '{
          capped: i_capped,
          waiting: park_waiting,
          full: park_full,
          listed: park_listed_r
      };

  // SCANS OF THE LISTED ENTRIES
  // A lost word leaves its entry listed and in no list. Every listed entry is then offered once
  // more as a parked pop, which parks it again at the tail when it is still due. An entry that
  // is still in a list gets a second node, whose pop later finds nothing to do.
  // A teardown or stop starts a sweep instead, so that a parked entry that it ended does not
  // wait for room on its VC. A swept entry keeps its node, and the sweep acts only on a fenced
  // entry or one of a stopped message. A sweep asked for during a scan runs once more after it.
  logic scan_step;
  logic scan_last;

  assign orphan_take = i_take && !o_offer_head;
  assign scan_step   = scan_r && (!orphan_valid_r || orphan_take);
  assign scan_last   = 32'(scan_idx_r) == NUM_TRACK - 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r <= 1'b0;
      scan_sweep_r <= 1'b0;
      sweep_again_r <= 1'b0;
      scan_idx_r <= '0;
      orphan_valid_r <= 1'b0;
    end else begin
      if (|park_lost) begin
        scan_r <= 1'b1;
        scan_sweep_r <= 1'b0;
        scan_idx_r <= '0;
      end else if (i_sweep && !scan_r) begin
        scan_r <= 1'b1;
        scan_sweep_r <= 1'b1;
        scan_idx_r <= '0;
      end else if (scan_step) begin
        scan_r <= !scan_last || sweep_again_r || i_sweep;
        scan_sweep_r <= scan_sweep_r || scan_last;
        scan_idx_r <= scan_last ? '0 : scan_idx_r + 1'b1;
      end
      if (i_sweep && scan_r && !(scan_step && scan_last)) begin
        sweep_again_r <= 1'b1;
      end else if (scan_step && scan_last) begin
        sweep_again_r <= 1'b0;
      end
      if (scan_step && listed_r[scan_idx_r]) begin
        orphan_valid_r <= 1'b1;
      end else if (orphan_take) begin
        orphan_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_step) begin
      orphan_idx_r   <= scan_idx_r;
      orphan_sweep_r <= scan_sweep_r;
    end
  end

  assign o_ecc_corrected = 2'(park_corrected[0]) + 2'(park_corrected[1]);
  assign o_ecc_lost = 2'(park_lost[0]) + 2'(park_lost[1]);
  assign o_ecc_index = park_lost[0] ? 16'(park_lost_addr[0]) :
      16'(NUM_TRACK) + 16'(park_lost_addr[1]);

  assign o_offer_sweep = !o_offer_head && orphan_sweep_r;

  // ASSERTIONS
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_check
    a_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_push && i_push_vc == 1'(vc) |-> park_in_ready[vc]);
    a_head_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) park_pop[vc] |-> i_room[vc]);
    c_head_taken :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) park_pop[vc]);
  end
  a_push_unlisted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !listed_r[i_push_idx]);
  a_take_not_pushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && i_push |-> o_offer_idx != i_push_idx);
  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_offer);
  c_orphan_offered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) orphan_take && !orphan_sweep_r);
  c_sweep_offered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) orphan_take && orphan_sweep_r);
  a_scan_offers_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_step && listed_r[scan_idx_r] |=> orphan_valid_r);

endmodule
