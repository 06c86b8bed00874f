// Event queues, source priority and the entry hazard check at issue.
module kh_rel_issue
  import kh_pkg::*;
  import kh_rel_pkg::*;
#(
    parameter int NUM_TRACK = LARGE_NUM_TRACK,
    parameter int NUM_REC = LARGE_NUM_MSG + LARGE_NUM_SERVED,
    localparam int IDX_W = $clog2(NUM_TRACK),
    localparam int REC_W = $clog2(NUM_REC)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable, // events issue only while set

    // Event sources
    input logic i_ans_valid,  // incarnation already checked
    input kh_answer_rx_t i_ans,
    output logic o_ans_dropped,  // queue full, the answer is lost
    output logic o_vc1_hold,  // room left only for answers already past kh_net
    input logic i_depart_valid,
    input kh_depart_t i_depart,
    output logic o_dep_blind,  // first departure, recorded without a slot
    input logic i_pkt_cancel_valid,
    output logic o_pkt_cancel_ready,
    input kh_cancel_t i_pkt_cancel,
    input logic i_tx_cancel_valid,
    output logic o_tx_cancel_ready,
    input kh_cancel_t i_tx_cancel,
    input logic i_final_valid,
    output logic o_final_ready,
    input kh_final_t i_final,
    input logic i_chunk_done_valid,
    output logic o_chunk_done_ready,
    input kh_msg_done_t i_chunk_done,
    input logic i_note_valid,
    input logic [REC_W-1:0] i_note_rec,
    output logic o_note_take,
    input logic i_pop_valid,
    input logic [IDX_W-1:0] i_pop_index,
    input logic i_pop_rescue,  // a cut-off entry, boosted without waiting
    input logic i_pop_live,  // the offered entry is allocated
    input logic i_wr_valid,  // a launch writes its entry words this cycle
    input logic [IDX_W-1:0] i_wr_idx,
    output logic o_pop_take,
    output logic o_pop_drop,

    // Entry flops and room
    input logic [NUM_TRACK-1:0] i_has_msg,
    input logic [REC_W-1:0] i_msg_rec[NUM_TRACK],
    input logic i_msg_room,  // stop and done queues can take four more
    input logic i_resend_room,  // both resend queues can take four more
    input logic i_abort_room,  // the chunk abort queue can take four more
    input logic i_resend_valid,  // a resend leaves the pipeline
    input logic [IDX_W-1:0] i_resend_idx,
    input logic i_resend_vc,

    // Parked resends
    input  logic             i_park_push,       // stage 3 parks its entry
    input  logic             i_sweep,           // a teardown or stop may end parked entries
    input  logic             i_park_vc,
    input  logic [IDX_W-1:0] i_park_idx,
    output logic [      1:0] o_park_corrected,
    output logic [      1:0] o_park_lost,
    output logic [     15:0] o_park_index,      // VC and list slot

    // Issued event
    output logic                      o_rd_entry,
    output logic                      o_rd_msg,
    output logic          [IDX_W-1:0] o_idx,
    output logic          [REC_W-1:0] o_rec,
    output logic                      o_idx_ok,
    output kh_rel_event_t             o_ev,

    // Stage 1 key
    output logic                     o_s1_valid,
    output logic                     o_s1_entry,
    output logic                     o_s1_has_msg,
    output logic         [IDX_W-1:0] o_s1_idx,
    output logic         [REC_W-1:0] o_s1_rec,
    output logic                     o_s2_resend_out,  // the stage 2 entry has a resend out
    output kh_rel_park_t             o_s2_park
);

  localparam int NUM_STAGE = 3;
  localparam int ANS_DEPTH = 32;
  localparam int ANS_CNT_W = $clog2(ANS_DEPTH + 1);
  // Answers that can still reach the queue once the hold is decided: two in the kh_fmt RX
  // stages, one taken while the registered hold is on its way, and one taken in the cycle the
  // hold is computed. A flit that kh_fmt left waiting is taken instead of one of these.
  localparam int ANS_PAST_NET = 4;
  // Resends requested and not yet departed or cancelled are capped per VC, so their departures
  // always fit the queue however long answers keep the pipeline busy. A WRITE resend holds its
  // place for about 300 cycles at line rate (200-cycle source read, 64 staged flits and its own
  // 17), so 24 keep 17-flit copies leaving back to back.
  localparam int OUT_SLOTS = NUM_VC * RESEND_LIMIT;
  localparam int DEP_DEPTH = OUT_SLOTS;
  localparam int RESEND_CNT_W = $clog2(RESEND_LIMIT + 1);
  // Refused cycles before a boost. Under a stream of answers the pops get one slot in 16,
  // enough for two pops per wheel slot, while answers keep 15 of 16.
  localparam int BOOST_AFTER = 15;
  localparam int BOOST_CNT_W = $clog2(BOOST_AFTER + 1);

  // Event sources in priority order
  typedef enum logic [2:0] {
    SRC_ANS  = 3'd0,
    SRC_DEP  = 3'd1,
    SRC_PCAN = 3'd2,
    SRC_TCAN = 3'd3,
    SRC_CHNK = 3'd4,
    SRC_FIN  = 3'd5,
    SRC_NOTE = 3'd6,
    SRC_POP  = 3'd7
  } src_e;
  localparam int NUM_SRC = 8;

  // Helpers look at the index field only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IDX_W-1:0] tag_idx(input kh_tag_t tag);
    return tag.index[IDX_W-1:0];
  endfunction

  function automatic logic idx_in_range(input kh_tag_t tag);
    return 32'(tag.index) < NUM_TRACK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // INPUT QUEUES
  logic ans_in_ready;
  logic ans_valid;
  logic ans_take;
  /* verilator lint_off UNUSEDSIGNAL */
  kh_answer_rx_t ans_head;  // incarnation was checked on entry
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ANS_CNT_W-1:0] ans_count;
  logic dep_queue;
  logic dep_in_ready;
  logic dep_valid;
  logic dep_take;
  kh_depart_t dep_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEP_DEPTH+1)-1:0] dep_count;  // bounded by the resend caps
  /* verilator lint_on UNUSEDSIGNAL */

  kh_fifo_ram #(
      .WIDTH($bits(kh_answer_rx_t)),
      .DEPTH(ANS_DEPTH)
  ) u_ans_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_ans_valid),
      .o_ready    (ans_in_ready),
      .i_data     (i_ans),
      .o_valid    (ans_valid),
      .i_ready    (ans_take),
      .o_data     (ans_head),
      .o_count    (ans_count),
      .o_corrected(),
      .o_lost     (),
      .o_lost_addr()
  );

  // QUEUED ANSWER INDICES
  // A cancel must not pass an answer of its entry that reached us first, or an ACK that had
  // come would be lost to a TIMEOUT. The indices of the queued answers are kept in flops beside
  // the FIFO, and a cancel whose entry has one waits until it has issued.
  localparam int ANS_PTR_W = $clog2(ANS_DEPTH);

  logic [ANS_DEPTH-1:0] ans_slot_valid_r;
  logic [    IDX_W-1:0] ans_slot_idx_r    [ANS_DEPTH];
  logic [ANS_PTR_W-1:0] ans_wr_ptr_r;
  logic [ANS_PTR_W-1:0] ans_rd_ptr_r;
  logic                 ans_push;
  logic                 pkt_cancel_behind;
  logic                 tx_cancel_behind;

  assign ans_push = i_ans_valid && ans_in_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ans_slot_valid_r <= '0;
      ans_wr_ptr_r <= '0;
      ans_rd_ptr_r <= '0;
    end else begin
      if (ans_take) begin
        ans_slot_valid_r[ans_rd_ptr_r] <= 1'b0;
        ans_rd_ptr_r <= ans_rd_ptr_r + 1'b1;
      end
      if (ans_push) begin
        ans_slot_valid_r[ans_wr_ptr_r] <= idx_in_range(i_ans.tag);
        ans_wr_ptr_r <= ans_wr_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ans_push) begin
      ans_slot_idx_r[ans_wr_ptr_r] <= tag_idx(i_ans.tag);
    end
  end

  function automatic logic answer_queued(input logic [IDX_W-1:0] idx,
                                         input logic [ANS_DEPTH-1:0] valid,
                                         input logic [IDX_W-1:0] keys[ANS_DEPTH]);
    logic hit;
    hit = 1'b0;
    for (int slot = 0; slot < ANS_DEPTH; slot++) begin
      hit |= valid[slot] && keys[slot] == idx;
    end
    return hit;
  endfunction

  assign pkt_cancel_behind = answer_queued(
      tag_idx(i_pkt_cancel.tag), ans_slot_valid_r, ans_slot_idx_r
  );
  assign tx_cancel_behind = answer_queued(
      tag_idx(i_tx_cancel.tag), ans_slot_valid_r, ans_slot_idx_r
  );

  // The VC1 hold keeps the queue from filling, so a drop means the hold was not obeyed
  assign o_ans_dropped = i_ans_valid && !ans_in_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_vc1_hold <= 1'b0;
    end else begin
      o_vc1_hold <= ans_count > ANS_CNT_W'(ANS_DEPTH - ANS_PAST_NET);
    end
  end

  // First copies only record their time, so they never take a pipeline slot.
  assign o_dep_blind = i_depart_valid && i_depart.tag.attempt == '0 && !i_depart.expired;
  assign dep_queue   = i_depart_valid && !o_dep_blind;

  kh_fifo #(
      .WIDTH($bits(kh_depart_t)),
      .DEPTH(DEP_DEPTH)
  ) u_dep_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(dep_queue),
      .o_ready(dep_in_ready),
      .i_data (i_depart),
      .o_valid(dep_valid),
      .i_ready(dep_take),
      .o_data (dep_head),
      .o_count(dep_count)
  );

  // STAGE KEYS
  logic [NUM_STAGE-1:0] key_valid_r;
  logic [NUM_STAGE-1:0] key_entry_r;
  logic [    IDX_W-1:0] key_idx_r     [NUM_STAGE];
  logic [NUM_STAGE-1:0] key_has_msg_r;
  logic [    REC_W-1:0] key_rec_r     [NUM_STAGE];

  function automatic logic entry_busy(
      input logic [IDX_W-1:0] idx, input logic [NUM_STAGE-1:0] valid,
      input logic [NUM_STAGE-1:0] entry, input logic [IDX_W-1:0] keys[NUM_STAGE]);
    logic hit;
    hit = 1'b0;
    for (int stage = 0; stage < NUM_STAGE; stage++) begin
      hit |= valid[stage] && entry[stage] && keys[stage] == idx;
    end
    return hit;
  endfunction

  function automatic logic rec_busy(input logic [REC_W-1:0] rec, input logic [NUM_STAGE-1:0] valid,
                                    input logic [NUM_STAGE-1:0] has_msg,
                                    input logic [REC_W-1:0] keys[NUM_STAGE]);
    logic hit;
    hit = 1'b0;
    for (int stage = 0; stage < NUM_STAGE; stage++) begin
      hit |= valid[stage] && has_msg[stage] && keys[stage] == rec;
    end
    return hit;
  endfunction

  // PARKED RESENDS
  // A due resend whose VC is at its cap waits in its VC's list, in the order the wheel popped
  // it. A list head is offered as a pop once its VC has room for it and for every resend already
  // in the stages. The stage 2 decision keeps later pops of the VC behind the list.
  logic [NUM_VC-1:0] resend_room_vc;
  logic [NUM_VC-1:0] park_capped;
  logic              park_offer;
  logic              park_offer_head;
  logic              park_vc;
  logic [ IDX_W-1:0] park_offer_idx;
  logic              park_offer_sweep;
  logic              park_sel;
  logic              park_take;

  kh_rel_park #(
      .NUM_TRACK(NUM_TRACK)
  ) u_park (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (i_park_push),
      .i_push_vc      (i_park_vc),
      .i_push_idx     (i_park_idx),
      .i_sweep        (i_sweep),
      .i_room         (resend_room_vc),
      .o_offer        (park_offer),
      .o_offer_head   (park_offer_head),
      .o_offer_vc     (park_vc),
      .o_offer_idx    (park_offer_idx),
      .o_offer_sweep  (park_offer_sweep),
      .i_take         (park_take),
      .i_capped       (park_capped),
      .i_s1_idx       (key_idx_r[0]),
      .o_s2_park      (o_s2_park),
      .o_ecc_corrected(o_park_corrected),
      .o_ecc_lost     (o_park_lost),
      .o_ecc_index    (o_park_index)
  );

  // CANDIDATES
  logic          [NUM_SRC-1:0] cand_valid;
  logic          [NUM_SRC-1:0] cand_entry;
  logic          [  IDX_W-1:0] cand_idx    [NUM_SRC];
  logic          [NUM_SRC-1:0] cand_idx_ok;
  logic          [  REC_W-1:0] cand_rec    [NUM_SRC];
  logic          [NUM_SRC-1:0] cand_rec_ok;
  kh_rel_event_t               cand_ev     [NUM_SRC];
  logic                        sel_found;
  src_e                        sel;
  logic                        wheel_live;

  // A live rescue goes first, then the parked heads, then the wheel
  assign wheel_live = i_pop_valid && i_pop_live;
  assign park_sel   = park_offer && !(wheel_live && i_pop_rescue);

  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      cand_ev[src] = '0;
      cand_rec[src] = '0;
      cand_rec_ok[src] = 1'b0;
      cand_idx_ok[src] = 1'b1;
    end

    cand_ev[SRC_ANS].kind = EV_ANS;
    cand_ev[SRC_ANS].tag = ans_head.tag;
    cand_ev[SRC_ANS].nack = ans_head.nack;
    cand_ev[SRC_ANS].code = ans_head.code;
    cand_ev[SRC_ANS].path = ans_head.path;
    cand_ev[SRC_ANS].node = ans_head.src_node;
    cand_valid[SRC_ANS] = ans_valid;
    cand_entry[SRC_ANS] = 1'b1;
    cand_idx[SRC_ANS] = tag_idx(ans_head.tag);
    cand_idx_ok[SRC_ANS] = idx_in_range(ans_head.tag);

    cand_ev[SRC_DEP].kind = EV_DEPART;
    cand_ev[SRC_DEP].tag = dep_head.tag;
    cand_ev[SRC_DEP].expired = dep_head.expired;
    cand_ev[SRC_DEP].time_stamp = dep_head.time_stamp;
    cand_valid[SRC_DEP] = dep_valid;
    cand_entry[SRC_DEP] = 1'b1;
    cand_idx[SRC_DEP] = tag_idx(dep_head.tag);
    cand_idx_ok[SRC_DEP] = idx_in_range(dep_head.tag);

    cand_ev[SRC_PCAN].kind = EV_CANCEL;
    cand_ev[SRC_PCAN].tag = i_pkt_cancel.tag;
    cand_ev[SRC_PCAN].page_fault = i_pkt_cancel.page_fault;
    cand_valid[SRC_PCAN] = i_pkt_cancel_valid && !pkt_cancel_behind;
    cand_entry[SRC_PCAN] = 1'b1;
    cand_idx[SRC_PCAN] = tag_idx(i_pkt_cancel.tag);
    cand_idx_ok[SRC_PCAN] = idx_in_range(i_pkt_cancel.tag);

    cand_ev[SRC_TCAN].kind = EV_CANCEL;
    cand_ev[SRC_TCAN].tag = i_tx_cancel.tag;
    cand_ev[SRC_TCAN].page_fault = i_tx_cancel.page_fault;
    cand_valid[SRC_TCAN] = i_tx_cancel_valid && !tx_cancel_behind;
    cand_entry[SRC_TCAN] = 1'b1;
    cand_idx[SRC_TCAN] = tag_idx(i_tx_cancel.tag);
    cand_idx_ok[SRC_TCAN] = idx_in_range(i_tx_cancel.tag);

    cand_ev[SRC_CHNK].kind = EV_CHUNK;
    cand_ev[SRC_CHNK].slot = i_chunk_done.slot;
    cand_ev[SRC_CHNK].gen = i_chunk_done.gen;
    cand_ev[SRC_CHNK].status = i_chunk_done.status;
    cand_valid[SRC_CHNK] = i_chunk_done_valid;
    cand_entry[SRC_CHNK] = 1'b0;
    cand_idx[SRC_CHNK] = '0;
    cand_rec[SRC_CHNK] = i_chunk_done.slot[REC_W-1:0];
    cand_rec_ok[SRC_CHNK] = 32'(i_chunk_done.slot) < NUM_REC;

    cand_ev[SRC_FIN].kind = EV_FINAL;
    cand_ev[SRC_FIN].slot = i_final.slot;
    cand_ev[SRC_FIN].gen = i_final.gen;
    cand_ev[SRC_FIN].count = i_final.count;
    cand_valid[SRC_FIN] = i_final_valid;
    cand_entry[SRC_FIN] = 1'b0;
    cand_idx[SRC_FIN] = '0;
    cand_rec[SRC_FIN] = i_final.slot[REC_W-1:0];
    cand_rec_ok[SRC_FIN] = 32'(i_final.slot) < NUM_REC;

    // An owed notice needs queue room of its own, since posting it is all it does
    cand_ev[SRC_NOTE].kind = EV_NOTE;
    cand_ev[SRC_NOTE].slot = 8'(i_note_rec);
    cand_valid[SRC_NOTE] = i_note_valid && i_msg_room;
    cand_entry[SRC_NOTE] = 1'b0;
    cand_idx[SRC_NOTE] = '0;
    cand_rec[SRC_NOTE] = i_note_rec;
    cand_rec_ok[SRC_NOTE] = 1'b1;

    // A popped wheel entry that is already free leaves its list here, with no slot used. A
    // parked pop of a free entry goes through and does nothing.
    cand_ev[SRC_POP].kind = EV_POP;
    cand_ev[SRC_POP].tag.index = TAG_INDEX_W'(park_sel ? park_offer_idx : i_pop_index);
    cand_ev[SRC_POP].parked = park_sel;
    cand_ev[SRC_POP].park_head = park_sel && park_offer_head;
    cand_ev[SRC_POP].park_vc = park_vc;
    cand_ev[SRC_POP].sweep = park_sel && park_offer_sweep;
    cand_valid[SRC_POP] = (park_sel || wheel_live) && i_resend_room;
    cand_entry[SRC_POP] = 1'b1;
    cand_idx[SRC_POP] = park_sel ? park_offer_idx : i_pop_index;
  end

  assign o_pop_drop = i_pop_valid && !i_pop_live;

  // SELECTION
  // Highest priority source that is clear of the stages ahead. Message records are forwarded
  // through the stages, so only an owed notice waits for its record: it clears the owed flags at
  // issue, and an event ahead of it could still set them.
  logic               note_busy;
  logic [NUM_SRC-1:0] cand_clear;
  logic               pop_wait;  // a live entry is offered for a pop
  logic               boost;
  logic               pop_first;
  logic               ans_last;

  assign note_busy = rec_busy(cand_rec[SRC_NOTE], key_valid_r, key_has_msg_r, key_rec_r);

  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      cand_clear[src] = cand_valid[src] &&
          (cand_entry[src] ? !entry_busy(cand_idx[src], key_valid_r, key_entry_r, key_idx_r) &&
           !(i_wr_valid && cand_idx[src] == i_wr_idx) : !(src == int'(SRC_NOTE) && note_busy));
    end
  end

  // A boost puts the pop first. While the pop waits, only departures and cancels also go ahead
  // of answers, because they release the resend caps and the caps bound them. With no pop
  // waiting, the boost lets one other source ahead of answers.
  assign pop_first = boost && cand_clear[SRC_POP];
  assign ans_last = boost && (pop_wait ? |cand_clear[SRC_TCAN:SRC_DEP] :
      |cand_clear[SRC_NOTE:SRC_DEP]);

  always_comb begin
    sel_found = pop_first;
    sel = pop_first ? SRC_POP : SRC_ANS;
    for (int src = 0; src < NUM_SRC; src++) begin
      if (!sel_found && cand_clear[src] && !(src == int'(SRC_ANS) && ans_last)) begin
        sel_found = 1'b1;
        sel = src_e'(src);
      end
    end
  end

  // Message events never wait for queue room: a notice without room is owed instead.
  logic sel_has_msg;
  logic issue;

  assign sel_has_msg = cand_entry[sel] ?
      (cand_idx_ok[sel] && i_has_msg[cand_idx[sel]]) : cand_rec_ok[sel];
  assign o_rec = cand_entry[sel] ? i_msg_rec[cand_idx[sel]] : cand_rec[sel];
  assign issue = sel_found && i_enable;
  assign o_rd_entry = issue && cand_entry[sel];
  assign o_rd_msg = issue && sel_has_msg;
  assign o_idx = cand_idx[sel];
  assign o_idx_ok = cand_idx_ok[sel];

  always_comb begin
    o_ev = cand_ev[sel];
    o_ev.room = i_msg_room;
    o_ev.abort_room = i_abort_room;
  end

  assign ans_take = issue && sel == SRC_ANS;
  assign dep_take = issue && sel == SRC_DEP;
  assign o_pkt_cancel_ready = issue && sel == SRC_PCAN;
  assign o_tx_cancel_ready = issue && sel == SRC_TCAN;
  assign o_chunk_done_ready = issue && sel == SRC_CHNK;
  assign o_final_ready = issue && sel == SRC_FIN;
  assign o_note_take = issue && sel == SRC_NOTE;
  assign o_pop_take = o_pop_drop || (issue && sel == SRC_POP && !park_sel);
  assign park_take = issue && sel == SRC_POP && park_sel;

  // STARVATION LIMIT
  // Counts refused cycles of a waiting pop, or of any other waiting source while no pop waits.
  // A boost holds until the waiting pop issues. A rescue is boosted at once, since a lost
  // pointer cuts off at most NUM_TRACK of them.
  logic                   pop_issue;
  logic                   other_issue;
  logic                   other_wait;
  logic [BOOST_CNT_W-1:0] refused_r;

  assign pop_wait = wheel_live || park_offer;
  assign other_wait = pop_wait || |cand_valid[SRC_NOTE:SRC_DEP];
  assign pop_issue = issue && sel == SRC_POP;
  assign other_issue = issue && sel != SRC_ANS;
  assign boost = refused_r == BOOST_CNT_W'(BOOST_AFTER) || (wheel_live && i_pop_rescue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= '0;
    end else if (pop_issue || !other_wait || (!pop_wait && other_issue)) begin
      refused_r <= '0;
    end else if (!boost) begin
      refused_r <= refused_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r <= '0;
    end else begin
      key_valid_r <= {key_valid_r[NUM_STAGE-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    key_entry_r   <= {key_entry_r[NUM_STAGE-2:0], cand_entry[sel]};
    key_has_msg_r <= {key_has_msg_r[NUM_STAGE-2:0], sel_has_msg};
    key_idx_r[0]  <= cand_idx[sel];
    key_rec_r[0]  <= o_rec;
    for (int stage = 1; stage < NUM_STAGE; stage++) begin
      key_idx_r[stage] <= key_idx_r[stage-1];
      key_rec_r[stage] <= key_rec_r[stage-1];
    end
  end

  assign o_s1_valid = key_valid_r[0];
  assign o_s1_entry = key_entry_r[0];
  assign o_s1_has_msg = key_has_msg_r[0];
  assign o_s1_idx = key_idx_r[0];
  assign o_s1_rec = key_rec_r[0];

  // ENTRIES WITH A RESEND OUT
  // A lost dynamic word forgets a resend that has not left, so an ECC drain asks here before it
  // ends. The caps keep this to OUT_SLOTS slots instead of a flop per entry, and each slot keeps
  // the VC of its resend for the count it returns to.
  logic                 resend_back;
  logic [OUT_SLOTS-1:0] out_valid_r;
  logic [    IDX_W-1:0] out_idx_r   [OUT_SLOTS];
  logic [OUT_SLOTS-1:0] out_vc_r;
  logic [OUT_SLOTS-1:0] out_clear;
  logic [OUT_SLOTS-1:0] out_set;
  logic [OUT_SLOTS-1:0] out_hit;

  assign resend_back = dep_take || o_pkt_cancel_ready || o_tx_cancel_ready;

  always_comb begin
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < OUT_SLOTS; slot++) begin
      out_clear[slot] = resend_back && o_idx_ok && out_valid_r[slot] && out_idx_r[slot] == o_idx;
      out_set[slot]   = i_resend_valid && !out_valid_r[slot] && !found;
      found |= !out_valid_r[slot];
      out_hit[slot] = out_valid_r[slot] && out_idx_r[slot] == o_s1_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
      o_s2_resend_out <= 1'b0;
    end else begin
      out_valid_r <= (out_valid_r & ~out_clear) | out_set;
      o_s2_resend_out <= |out_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < OUT_SLOTS; slot++) begin
      if (out_set[slot]) begin
        out_idx_r[slot] <= i_resend_idx;
        out_vc_r[slot]  <= i_resend_vc;
      end
    end
  end

  // OUTSTANDING RESENDS PER VC
  // A returned resend is counted off one cycle late, from a register, to keep the slot compare
  // off the counters. The late count only holds a parked head back by a cycle.
  logic [NUM_VC-1:0]                   back_r;
  logic [NUM_VC-1:0]                   resend_add;
  logic [NUM_VC-1:0][RESEND_CNT_W-1:0] resend_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_r <= '0;
    end else begin
      back_r <= {|(out_clear & out_vc_r), |(out_clear & ~out_vc_r)};
    end
  end

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_cap
    assign resend_add[vc] = i_resend_valid && i_resend_vc == 1'(vc);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        resend_out_r[vc] <= '0;
      end else if (resend_add[vc] && !back_r[vc]) begin
        resend_out_r[vc] <= resend_out_r[vc] + 1'b1;
      end else if (!resend_add[vc] && back_r[vc]) begin
        resend_out_r[vc] <= resend_out_r[vc] - 1'b1;
      end
    end

    // A parked head leaves room for the three events ahead of it. In stage 2, the resend
    // leaving now is not counted yet.
    assign resend_room_vc[vc] = resend_out_r[vc] <= RESEND_CNT_W'(RESEND_LIMIT - NUM_STAGE - 1);
    assign park_capped[vc] = resend_out_r[vc] >= RESEND_CNT_W'(RESEND_LIMIT) ||
        (resend_out_r[vc] == RESEND_CNT_W'(RESEND_LIMIT - 1) && resend_add[vc]);
  end

  // ASSERTIONS
  a_resend_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resend_valid |-> |out_set);
  a_resend_back_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resend_back && o_idx_ok |-> $onehot(
      out_clear
  ));
  a_answer_slots_follow_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ans_wr_ptr_r - ans_rd_ptr_r == ans_count[ANS_PTR_W-1:0]);
  c_cancel_behind_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pkt_cancel_valid && pkt_cancel_behind) || (i_tx_cancel_valid && tx_cancel_behind));
  a_ans_never_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ans_dropped);
  a_ans_issue_unless_entry_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && cand_clear[SRC_ANS] && !boost |-> ans_take);
  a_boost_pops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && boost && cand_clear[SRC_POP] |-> pop_issue);
  a_no_read_of_pending_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_entry && i_wr_valid |-> o_idx != i_wr_idx);
  c_wait_for_entry_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && cand_valid[SRC_ANS] && cand_idx[SRC_ANS] == i_wr_idx);
  a_boost_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !other_wait |=> refused_r == '0);
  c_pop_passes_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && pop_first && cand_clear[SRC_ANS]);
  c_other_passes_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && ans_last && !pop_first && cand_clear[SRC_ANS]);
  c_vc1_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_vc1_hold);
  a_depart_never_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dep_queue |-> dep_in_ready);
  a_note_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_note_take |-> i_msg_room);
  a_issue_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        ans_take,
        dep_take,
        o_pkt_cancel_ready,
        o_tx_cancel_ready,
        o_chunk_done_ready,
        o_final_ready,
        o_note_take,
        issue && sel == SRC_POP
      }
  ));
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_check
    a_resend_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        resend_out_r[vc] <= RESEND_CNT_W'(RESEND_LIMIT));
    a_resend_back_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        back_r[vc] && !resend_add[vc] |-> resend_out_r[vc] != '0);
    c_resend_capped :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) park_capped[vc]);
  end
  a_park_pop_not_wheel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_take |-> !(o_pop_take && !o_pop_drop));

endmodule
