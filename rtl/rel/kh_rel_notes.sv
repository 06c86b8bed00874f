// Owed stop and done notices of the message records, and the end of poisoned records.
module kh_rel_notes #(
    parameter int NUM_TRACK = 1024,
    parameter int NUM_REC = 192,
    localparam int REC_W = $clog2(NUM_REC)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write-back
    input logic             i_owe_stop,   // stop due with no queue room
    input logic             i_owe_done,   // done due with no queue room
    input logic             i_drop_stop,  // a done replaces an owed stop
    input logic             i_poison,     // record rebuilt as poisoned
    input logic             i_dead,       // record written dead, nothing of it is posted
    input logic [REC_W-1:0] i_rec,

    // Issue
    output logic               o_note_valid,
    output logic [  REC_W-1:0] o_note_rec,
    input  logic               i_note_take,
    output logic [NUM_REC-1:0] o_poison_wait, // poisoned, no clean walk yet

    // Entry flops
    input logic [NUM_TRACK-1:0] i_live,
    input logic [NUM_TRACK-1:0] i_has_msg,
    input logic [    REC_W-1:0] i_msg_rec      [NUM_TRACK],
    input logic                 i_alloc,
    input logic                 i_alloc_has_msg,
    input logic [    REC_W-1:0] i_alloc_rec
);

  localparam int NOTE_GROUP = 16;
  localparam int NOTE_N = (NUM_REC + NOTE_GROUP - 1) / NOTE_GROUP * NOTE_GROUP;

  logic [NUM_REC-1:0] owe_stop_r;
  logic [NUM_REC-1:0] owe_done_r;
  logic [NUM_REC-1:0] poison_clean;

  // POISONED RECORDS
  kh_rel_poison #(
      .NUM_TRACK(NUM_TRACK),
      .NUM_REC  (NUM_REC)
  ) u_poison (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_set          (i_poison),
      .i_set_rec      (i_rec),
      .i_clear        (i_dead),
      .i_live         (i_live),
      .i_has_msg      (i_has_msg),
      .i_msg_rec      (i_msg_rec),
      .i_alloc        (i_alloc),
      .i_alloc_has_msg(i_alloc_has_msg),
      .i_alloc_rec    (i_alloc_rec),
      .o_wait         (o_poison_wait),
      .o_clean        (poison_clean)
  );

  // OWED NOTICES
  // A record owes at most one notice, because a done replaces an owed stop and kh_tx reuses
  // a slot only after taking its done. The flags cannot overflow whatever kh_tx holds back.
  logic [        NOTE_N-1:0] owe_any;
  logic                      pick_valid;
  logic [$clog2(NOTE_N)-1:0] pick_index;

  assign owe_any = NOTE_N'(owe_stop_r | owe_done_r);
  assign o_note_rec = REC_W'(pick_index);
  assign o_note_valid = pick_valid && 32'(pick_index) < NUM_REC && owe_any[pick_index];

  kh_prio_enc2 #(
      .N    (NOTE_N),
      .GROUP(NOTE_GROUP)
  ) u_note_pick (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (owe_any),
      .i_accept(i_note_take),
      .o_valid (pick_valid),
      .o_index (pick_index)
  );

  // A poisoned record found clean owes its done, which replaces an owed stop
  logic [NUM_REC-1:0] owe_stop_nxt;
  logic [NUM_REC-1:0] owe_done_nxt;

  always_comb begin
    owe_stop_nxt = owe_stop_r;
    owe_done_nxt = owe_done_r;
    if (i_note_take) begin
      owe_stop_nxt[o_note_rec] = 1'b0;
      owe_done_nxt[o_note_rec] = 1'b0;
    end
    if (i_drop_stop) begin
      owe_stop_nxt[i_rec] = 1'b0;
    end
    if (i_owe_stop) begin
      owe_stop_nxt[i_rec] = 1'b1;
    end
    if (i_owe_done) begin
      owe_done_nxt[i_rec] = 1'b1;
    end
    owe_stop_nxt = owe_stop_nxt & ~poison_clean;
    owe_done_nxt = owe_done_nxt | poison_clean;
    if (i_dead) begin
      owe_stop_nxt[i_rec] = 1'b0;
      owe_done_nxt[i_rec] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owe_stop_r <= '0;
      owe_done_r <= '0;
    end else begin
      owe_stop_r <= owe_stop_nxt;
      owe_done_r <= owe_done_nxt;
    end
  end

  // ASSERTIONS
  a_one_notice_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owe_stop_r & owe_done_r) == '0);
  a_owed_not_doubled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_owe_done |-> !owe_done_r[i_rec]);
  a_note_is_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_note_take |-> o_note_valid && (owe_stop_r[o_note_rec] || owe_done_r[o_note_rec]));

endmodule
