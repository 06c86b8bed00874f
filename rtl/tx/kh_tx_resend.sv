// Resend slots of both VCs with their allocation, age order, launch pick and plans.
module kh_tx_resend
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    localparam int RQ_W = $clog2(RESEND_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation at the first burst
    output logic        [NUM_VC-1:0]           o_alloc_valid,
    output logic        [NUM_VC-1:0][RQ_W-1:0] o_alloc_slot,
    input  logic                               i_push,
    input  logic                               i_push_vc,       // lane of the resend
    input  logic                               i_push_room_vc,  // VC whose room it claims
    input  logic                               i_push_cancel,
    input  kh_tx_plan_t                        i_push_plan,

    // Landing state of every slot
    input logic [RESEND_SLOTS-1:0] i_landed,
    input logic [RESEND_SLOTS-1:0] i_faulted,
    input logic [      NUM_VC-1:0] i_vc_room,

    // Staged resend and its launch
    output logic                     o_staged_valid,
    output logic        [  RQ_W-1:0] o_staged_slot,
    output kh_tx_plan_t              o_staged_plan,
    output logic                     o_staged_room,
    output logic        [NUM_VC-1:0] o_wants_room,    // candidates that will claim room, by VC
    input  logic                     i_launch,
    input  logic                     i_launch_lines,  // the rotator still reads its lines

    // Lines read by the rotator
    input  logic                    i_free_valid,
    input  logic [        LB_W-1:0] i_free_base,
    output logic [RESEND_SLOTS-1:0] o_free         // slot and its lines not held
);

  localparam int VC_SLOT_W = $clog2(VC_RESEND_SLOTS);

  // SLOT STATE
  logic [RESEND_SLOTS-1:0] free_r;
  logic [RESEND_SLOTS-1:0] pend_r;  // plan waiting for launch
  logic [RESEND_SLOTS-1:0] cancel_r;
  logic [RESEND_SLOTS-1:0] room_vc_r;
  // Row taken before column, among the slots of one VC
  logic [NUM_VC-1:0][VC_RESEND_SLOTS-1:0][VC_RESEND_SLOTS-1:0] older_r;
  logic [NUM_VC-1:0] alloc_valid_r;
  logic [NUM_VC-1:0][RQ_W-1:0] alloc_r;
  logic staged_r;
  logic [RQ_W-1:0] slot_r;
  logic launch_turn_r;
  logic [RQ_W-1:0] push_slot;

  assign o_alloc_valid = alloc_valid_r;
  assign o_alloc_slot = alloc_r;
  assign o_staged_valid = staged_r;
  assign o_staged_slot = slot_r;
  assign o_free = free_r;
  assign push_slot = alloc_r[i_push_vc];
  assign o_staged_room = cancel_r[slot_r] || i_faulted[slot_r] || i_vc_room[room_vc_r[slot_r]];

  // LAUNCH PICK
  // Among the landed slots of each VC whose room is there, the oldest is a candidate, and the VCs
  // take turns when both have one. A staged resend that loses its room leaves the stage, so it
  // never holds back a resend of the other VC.
  logic [RESEND_SLOTS-1:0]                eligible;
  logic [RESEND_SLOTS-1:0]                oldest;
  logic [      NUM_VC-1:0]                vc_valid;
  logic [      NUM_VC-1:0][VC_SLOT_W-1:0] vc_pick;
  logic                                   pick_vc;
  logic                                   pick_valid;
  logic [        RQ_W-1:0]                pick;
  logic                                   keep;
  logic                                   load;

  always_comb begin
    for (int s = 0; s < RESEND_SLOTS; s++) begin
      eligible[s] = pend_r[s] && i_landed[s] && !(staged_r && slot_r == RQ_W'(s)) &&
          (cancel_r[s] || i_faulted[s] || i_vc_room[room_vc_r[s]]);
    end
    o_wants_room = '0;
    for (int s = 0; s < RESEND_SLOTS; s++) begin
      if (eligible[s] && !cancel_r[s] && !i_faulted[s]) o_wants_room[room_vc_r[s]] = 1'b1;
    end
    for (int v = 0; v < NUM_VC; v++) begin
      for (int s = 0; s < VC_RESEND_SLOTS; s++) begin
        oldest[v*VC_RESEND_SLOTS+s] = eligible[v*VC_RESEND_SLOTS+s];
        for (int o = 0; o < VC_RESEND_SLOTS; o++) begin
          if (eligible[v*VC_RESEND_SLOTS+o] && older_r[v][o][s]) oldest[v*VC_RESEND_SLOTS+s] = 1'b0;
        end
      end
    end
  end

  for (genvar v = 0; v < NUM_VC; v++) begin : g_pick
    kh_first_set #(
        .N(VC_RESEND_SLOTS)
    ) u_pick (
        .i_req  (oldest[v*VC_RESEND_SLOTS+:VC_RESEND_SLOTS]),
        .o_valid(vc_valid[v]),
        .o_index(vc_pick[v])
    );
  end

  assign pick_vc = &vc_valid ? launch_turn_r : vc_valid[1];
  assign pick_valid = vc_valid != '0;
  assign pick = pick_vc ? RQ_W'(VC_RESEND_SLOTS) + RQ_W'(vc_pick[1]) : RQ_W'(vc_pick[0]);
  assign keep = staged_r && !i_launch && o_staged_room;
  assign load = !keep && pick_valid;

  // The turn passes to the other VC at each resend launch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_r      <= 1'b0;
      slot_r        <= '0;
      launch_turn_r <= 1'b0;
    end else begin
      staged_r <= keep || pick_valid;
      if (load) slot_r <= pick;
      if (i_launch) launch_turn_r <= 32'(slot_r) < VC_RESEND_SLOTS;
    end
  end

  // Plans, read a cycle before the staged resend launches. The RAM is not a power of two deep,
  // so its enables are held low in reset, when the address flops are not yet known to be in range.
  kh_ram_1r1w #(
      .DEPTH(RESEND_SLOTS),
      .WIDTH($bits(kh_tx_plan_t))
  ) u_plans (
      .i_clk    (i_clk),
      .i_wr_en  (i_push && i_rst_n),
      .i_wr_addr(push_slot),
      .i_wr_data(i_push_plan),
      .i_rd_en  (load && i_rst_n),
      .i_rd_addr(pick),
      .o_rd_data(o_staged_plan)
  );

  // ALLOCATION AND RELEASE
  // A slot is released when the rotator has read its lines, or at launch when it has none.
  logic [RESEND_SLOTS-1:0]                alloc_mask;
  logic [RESEND_SLOTS-1:0]                launch_mask;
  logic [RESEND_SLOTS-1:0]                release_mask;
  logic [RESEND_SLOTS-1:0]                free_nxt;
  logic [      NUM_VC-1:0]                any_free;
  logic [      NUM_VC-1:0][VC_SLOT_W-1:0] first_free;

  always_comb begin
    alloc_mask   = i_push ? RESEND_SLOTS'(1) << push_slot : '0;
    launch_mask  = i_launch ? RESEND_SLOTS'(1) << slot_r : '0;
    release_mask = i_launch && !i_launch_lines ? launch_mask : '0;
    for (int s = 0; s < RESEND_SLOTS; s++) begin
      if (i_free_valid && i_free_base == resend_base(RQ_W'(s))) release_mask[s] = 1'b1;
    end
    free_nxt = free_r & ~alloc_mask | release_mask;
  end

  // Slots 0 to 13 belong to VC0 and 14 to 27 to VC1
  for (genvar v = 0; v < NUM_VC; v++) begin : g_alloc
    kh_first_set #(
        .N(VC_RESEND_SLOTS)
    ) u_alloc (
        .i_req  (free_nxt[v*VC_RESEND_SLOTS+:VC_RESEND_SLOTS]),
        .o_valid(any_free[v]),
        .o_index(first_free[v])
    );
  end

  // The next slot of a VC is chosen a cycle ahead and held until taken, because it goes out on
  // the memory tag of a first burst that may wait for the AR handshake.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r        <= '1;
      pend_r        <= '0;
      older_r       <= '0;
      alloc_valid_r <= '1;
      for (int v = 0; v < NUM_VC; v++) alloc_r[v] <= RQ_W'(v * VC_RESEND_SLOTS);
    end else begin
      free_r <= free_nxt;
      pend_r <= (pend_r | alloc_mask) & ~launch_mask;
      for (int v = 0; v < NUM_VC; v++) begin
        for (int o = 0; o < VC_RESEND_SLOTS; o++) begin
          for (int s = 0; s < VC_RESEND_SLOTS; s++) begin
            if (alloc_mask[v*VC_RESEND_SLOTS+o]) older_r[v][o][s] <= 1'b0;
            else if (alloc_mask[v*VC_RESEND_SLOTS+s]) older_r[v][o][s] <= 1'b1;
          end
        end
      end
      for (int v = 0; v < NUM_VC; v++) begin
        if (!alloc_valid_r[v] || (i_push && i_push_vc == 1'(v))) begin
          alloc_valid_r[v] <= any_free[v];
          alloc_r[v]       <= RQ_W'(v * VC_RESEND_SLOTS) + RQ_W'(first_free[v]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      cancel_r[push_slot]  <= i_push_cancel;
      room_vc_r[push_slot] <= i_push_room_vc;
    end
  end

  // ASSERTIONS
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> alloc_valid_r[i_push_vc] && free_r[push_slot] && !pend_r[push_slot]);
  a_slot_vc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (32'(push_slot) >= VC_RESEND_SLOTS) == i_push_vc);
  a_alloc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!alloc_valid_r[0] || free_r[alloc_r[0]]) && (!alloc_valid_r[1] || free_r[alloc_r[1]]));
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (release_mask & (free_r | pend_r & ~launch_mask)) == '0);
  a_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid && i_free_base >= LB_W'(LB_NEW_LINES) |-> release_mask != '0);
  a_pick_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      oldest[VC_RESEND_SLOTS-1:0]
  ) && $onehot0(
      oldest[RESEND_SLOTS-1:VC_RESEND_SLOTS]
  ));
  a_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      staged_r |-> pend_r[slot_r] && i_landed[slot_r]);
  a_launch_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> staged_r);
  a_plan_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && load |-> push_slot != pick);

endmodule
