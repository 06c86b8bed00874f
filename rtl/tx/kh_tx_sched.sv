// Scheduler stage 0: done events, resends, housekeeping and new packets, one item per cycle.
module kh_tx_sched
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    parameter int NUM_MSG = LARGE_NUM_MSG,
    parameter int NUM_SERVED = LARGE_NUM_SERVED,
    parameter int NUM_RCHUNK = LARGE_NUM_RCHUNK,
    localparam int NUM_ENT = NUM_MSG + NUM_SERVED,
    localparam int ENT_W = $clog2(NUM_ENT)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the low bits stamp a resend
    input logic [TIME_W-1:0] i_time,
    // verilator lint_on UNUSEDSIGNAL

    // Entry state
    input logic       [NUM_ENT-1:0]           i_alloc,
    input logic       [NUM_ENT-1:0][     1:0] i_kind,
    input logic       [NUM_ENT-1:0][    15:0] i_gen,
    input logic       [NUM_ENT-1:0][VI_W-1:0] i_vi,
    input logic       [NUM_ENT-1:0]           i_imm,
    input kh_tx_imm_e [NUM_ENT-1:0]           i_imm_code,
    input logic       [NUM_ENT-1:0]           i_td,
    input logic       [NUM_ENT-1:0]           i_td_ecc,
    input logic       [NUM_ENT-1:0]           i_ecc,
    input logic       [NUM_ENT-1:0]           i_fault_first,
    input logic       [NUM_ENT-1:0]           i_halted,
    input logic       [NUM_ENT-1:0]           i_work_req,
    input logic       [NUM_ENT-1:0]           i_final_need,
    input logic       [NUM_ENT-1:0]           i_td_free_need,
    input logic       [NUM_ENT-1:0]           i_imm_need,
    input logic       [NUM_ENT-1:0]           i_house_req,

    // Entry updates
    output logic             o_free,
    output logic [ENT_W-1:0] o_free_ent,
    output logic [ENT_W-1:0] o_work_ent,
    output logic             o_work_take,
    input  logic [NUM_W-1:0] i_work_number,
    output logic [ENT_W-1:0] o_house_ent,
    output logic             o_final_load,
    input  logic [NUM_W-1:0] i_house_launched,
    output logic [ENT_W-1:0] o_resend_ent,
    output logic             o_resend_take,

    input  logic         i_resend_valid,
    output logic         o_resend_ready,
    input  kh_resend_t   i_resend,
    input  logic         i_msg_done_valid,
    output logic         o_msg_done_ready,
    input  kh_msg_done_t i_msg_done,
    output logic         o_final_valid,
    input  logic         i_final_ready,
    output kh_final_t    o_final,

    // Chunk opens, for READ_REQ resends
    input logic         i_event_valid,
    // verilator lint_off UNUSEDSIGNAL
    input kh_tx_event_t i_event,        // only the entry and chunk fields are used
    // verilator lint_on UNUSEDSIGNAL

    // Table word known bad one stage later
    input logic             i_table_bad,
    input logic [ENT_W-1:0] i_table_ent,

    input  logic                     i_credit_ok,
    input  logic        [NUM_VC-1:0] i_resend_credit_ok,
    output logic                     o_item_valid,
    output kh_tx_item_t              o_item
);

  localparam int RC_W = $clog2(NUM_RCHUNK);
  localparam int RESEND_DEPTH = 24;  // kh_rel caps the resends in flight at 24

  // RESEND INTAKE
  // Every resend is taken in the cycle kh_rel offers it and stamped with that cycle, which kh_net
  // uses for the copy age bound. Its timer pops then never wait on the packet queues here. Each VC
  // has a queue of its own, deep enough for every resend of kh_rel, so the resends of a VC whose
  // landing slots are all held never stand in front of the other VC.
  typedef struct packed {
    kh_resend_t            resend;
    logic [REQ_TIME_W-1:0] time_stamp;
  } resend_entry_t;

  logic          [NUM_VC-1:0]                             rs_valid;
  logic          [NUM_VC-1:0]                             rs_in_ready;
  logic          [NUM_VC-1:0]                             rs_pop;
  resend_entry_t [NUM_VC-1:0]                             rs_heads;
  resend_entry_t                                          rs_entry;
  resend_entry_t                                          rs_in;
  kh_resend_t                                             rs_head;
  // verilator lint_off UNUSEDSIGNAL
  logic          [NUM_VC-1:0][$clog2(RESEND_DEPTH+1)-1:0] rs_count;  // room comes from o_ready
  // verilator lint_on UNUSEDSIGNAL

  assign rs_in = '{resend: i_resend, time_stamp: i_time[REQ_TIME_W-1:0]};
  assign o_resend_ready = &rs_in_ready;

  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    kh_fifo #(
        .WIDTH($bits(resend_entry_t)),
        .DEPTH(RESEND_DEPTH)
    ) u_resend_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_resend_valid && o_resend_ready && resend_vc(i_resend.owner.kind) == 1'(v)),
        .o_ready(rs_in_ready[v]),
        .i_data (rs_in),
        .o_valid(rs_valid[v]),
        .i_ready(rs_pop[v]),
        .o_data (rs_heads[v]),
        .o_count(rs_count[v])
    );
  end

  // CHUNKS OPENED PER READ-TABLE INDEX
  logic [NUM_RCHUNK-1:0][     NUM_W-1:0] chunk_number_r;
  logic [NUM_RCHUNK-1:0][RTAG_GEN_W-1:0] chunk_gen_r;
  logic [NUM_RCHUNK-1:0][     ENT_W-1:0] chunk_ent_r;  // message that opened it
  logic [NUM_RCHUNK-1:0][          15:0] chunk_msg_gen_r;
  logic [     ENT_W-1:0]                 event_ent;

  // The launching entry is still allocated when its event comes, so its generation is the
  // launcher's
  assign event_ent = ENT_W'(i_event.entry);

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_RCHUNK; c++) begin
      if (i_event_valid && i_event.chunk && RC_W'(i_event.chunk_index) == RC_W'(c)) begin
        chunk_number_r[c]  <= i_event.number;
        chunk_gen_r[c]     <= i_event.chunk_gen;
        chunk_ent_r[c]     <= event_ent;
        chunk_msg_gen_r[c] <= i_gen[event_ent];
      end
    end
  end

  // A READ_REQ resend whose read-table index has been opened again since its own chunk, by
  // another message, by an earlier occupant of its entry or by a later chunk of the same READ,
  // cannot be rebuilt, so it is cancelled. The owner number carries the low generation bits of
  // the chunk it opened. READ_REQs resend on VC0 only.
  kh_owner_t                       head_owner;
  logic      [           RC_W-1:0] head_chunk;
  logic      [OWN_CHUNK_GEN_W-1:0] head_chunk_gen;
  logic      [          ENT_W-1:0] head_ent;
  logic                            head_chunk_old;

  assign head_owner = rs_heads[0].resend.owner;
  assign head_chunk = RC_W'(head_owner.number);
  assign head_chunk_gen = head_owner.number[RTAG_INDEX_W+:OWN_CHUNK_GEN_W];
  assign head_ent = ENT_W'(head_owner.slot);
  assign head_chunk_old = head_owner.kind == OWN_CHUNK &&
      (chunk_ent_r[head_chunk] != head_ent || chunk_msg_gen_r[head_chunk] != i_gen[head_ent] ||
       chunk_gen_r[head_chunk][OWN_CHUNK_GEN_W-1:0] != head_chunk_gen);

  // PICKS
  logic             work_valid;
  logic [ENT_W-1:0] work_pick;
  logic             work_accept;
  logic             house_valid;
  logic [ENT_W-1:0] house_pick;
  logic             house_accept;

  kh_prio_enc2 #(
      .N    (NUM_ENT),
      .GROUP(16)
  ) u_work_pick (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_work_req),
      .i_accept(work_accept),
      .o_valid (work_valid),
      .o_index (work_pick)
  );

  kh_prio_enc2 #(
      .N    (NUM_ENT),
      .GROUP(16)
  ) u_house_pick (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_house_req),
      .i_accept(house_accept),
      .o_valid (house_valid),
      .o_index (house_pick)
  );

  // CANDIDATES
  logic             final_valid_r;
  logic [ENT_W-1:0] done_ent;
  logic             done_match;
  logic [      7:0] done_status;
  logic [ENT_W-1:0] rs_ent;
  logic             rs_alive;
  logic             rs_vc;
  logic [ RC_W-1:0] rs_chunk;
  logic             house_ok;
  logic             house_td_free;
  logic             house_imm;
  logic             td_err;  // a torn-down served job tells its initiator
  logic             final_free;
  logic [      7:0] imm_status;

  assign done_ent = ENT_W'(i_msg_done.slot);
  assign done_match = 32'(i_msg_done.slot) < NUM_ENT && i_alloc[done_ent] &&
      i_gen[done_ent] == i_msg_done.gen && !i_imm[done_ent];
  assign done_status = i_ecc[done_ent] ? ST_ECC :
      i_fault_first[done_ent] ? ST_SRC_FAULT : i_msg_done.status;
  assign rs_ent = ENT_W'(rs_head.owner.slot);
  assign rs_alive = 32'(rs_head.owner.slot) < NUM_ENT && i_alloc[rs_ent] && !i_imm[rs_ent] &&
      !i_halted[rs_ent] && !(!rs_vc && head_chunk_old);
  assign rs_chunk = RC_W'(rs_head.owner.number);
  // A new final count waits for the register to empty, so that kh_rel's ready, which comes from
  // its issue select, does not reach the pick.
  assign final_free = !final_valid_r;
  assign house_td_free = i_td_free_need[house_pick];
  assign house_imm = i_imm_need[house_pick];
  assign td_err = i_kind[house_pick] == EK_SERVED && !i_imm[house_pick];
  assign house_ok = house_valid && i_house_req[house_pick] &&
      ((house_td_free && (!td_err || i_credit_ok)) || (house_imm && i_credit_ok) ||
       (i_final_need[house_pick] && final_free));

  always_comb begin
    case (i_imm_code[house_pick])
      IMM_SRC_FAULT: imm_status = ST_SRC_FAULT;
      IMM_BAD_DESC: imm_status = ST_BAD_DESC;
      default: imm_status = ST_OK;
    endcase
  end

  // STAGE 0
  // The item's entry is chosen first and its fields are read once at that entry. Resends go
  // first, on credits of their own VC, so a resend never waits behind new packets or behind
  // resends of the other VC. The VCs take turns when both can go.
  logic        [ ENT_W-1:0] item_ent;
  logic        [       1:0] item_kind;
  kh_tx_item_t              item;

  logic        [NUM_VC-1:0] rs_ready;
  logic                     rs_go;
  logic                     rs_turn_r;

  assign rs_ready = rs_valid & i_resend_credit_ok;
  assign rs_go = rs_ready != '0;
  assign rs_vc = &rs_ready ? rs_turn_r : rs_ready[1];
  assign rs_entry = rs_heads[rs_vc];
  assign rs_head = rs_entry.resend;
  assign rs_pop = rs_go ? NUM_VC'(1) << rs_vc : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_turn_r <= 1'b0;
    end else if (rs_go) begin
      rs_turn_r <= !rs_vc;
    end
  end

  always_comb begin
    if (rs_go) item_ent = rs_ent;
    else if (i_msg_done_valid) item_ent = done_ent;
    else if (house_ok) item_ent = house_pick;
    else item_ent = work_pick;
  end

  assign item_kind = i_kind[item_ent];

  always_comb begin
    o_item_valid = 1'b0;
    item = '0;
    item.entry = 8'(item_ent);
    item.gen = i_gen[item_ent];
    item.ekind = item_kind;
    o_msg_done_ready = 1'b0;
    o_resend_take = 1'b0;
    house_accept = 1'b0;
    work_accept = 1'b0;
    o_free = 1'b0;
    o_free_ent = item_ent;
    o_final_load = 1'b0;
    if (rs_go) begin
      o_resend_take = rs_alive;
      o_item_valid = 1'b1;
      item.kind = rs_alive ? IT_RESEND : IT_CANCEL;
      item.resend = rs_head;
      item.req_time = rs_entry.time_stamp;
      item.number = rs_head.owner.kind == OWN_CHUNK ? chunk_number_r[rs_chunk] :
          rs_head.owner.number;
      item.read_tag = {chunk_gen_r[rs_chunk], 8'(rs_chunk)};
    end else if (i_msg_done_valid) begin
      o_msg_done_ready = i_credit_ok;
      if (i_credit_ok && done_match) begin
        o_free = 1'b1;
        item.status = done_status;
        if (!i_td[done_ent]) begin
          if (item_kind != EK_SERVED) begin
            o_item_valid = 1'b1;
            item.kind = IT_CQ;
          end else if (done_status != ST_OK) begin
            o_item_valid = 1'b1;
            item.kind = IT_ERR;
          end
        end
      end
    end else if (house_ok) begin
      house_accept = 1'b1;
      item.status  = imm_status;
      if (house_td_free) begin
        o_free = 1'b1;
        o_item_valid = td_err;
        item.kind = IT_ERR;
        item.status = i_td_ecc[house_pick] ? 8'(ST_ECC) : 8'(ST_PROT);
      end else if (house_imm) begin
        o_free = 1'b1;
        o_item_valid = item_kind != EK_SERVED;
        item.kind = IT_CQ;
      end else begin
        o_final_load = 1'b1;
      end
    end else if (work_valid && i_work_req[work_pick] && i_credit_ok) begin
      work_accept = 1'b1;
      o_item_valid = 1'b1;
      item.kind = IT_NEW;
      item.number = i_work_number;
    end
  end

  // Side fields from the entry flops
  always_comb begin
    o_item = item;
    o_item.vi = i_vi[item_ent];
    o_item.ecc_known = i_ecc[item_ent] || (i_table_bad && i_table_ent == item_ent);
  end

  assign o_work_ent   = work_pick;
  assign o_work_take  = work_accept;
  assign o_house_ent  = house_pick;
  assign o_resend_ent = rs_ent;

  // FINAL COUNT
  kh_final_t final_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_valid_r <= 1'b0;
    end else if (o_final_load) begin
      final_valid_r <= 1'b1;
    end else if (i_final_ready) begin
      final_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_final_load) begin
      final_r.slot  <= 8'(house_pick);
      final_r.gen   <= item.gen;
      final_r.count <= i_house_launched;
    end
  end

  assign o_final_valid = final_valid_r;
  assign o_final = final_r;

  // ASSERTIONS
  a_final_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_final_valid && !i_final_ready |=> o_final_valid && $stable(
      o_final
  ));
  a_err_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_item_valid && o_item.kind == IT_ERR |-> 32'(o_item.entry) >= NUM_MSG);
  a_one_item_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {rs_go, o_msg_done_ready, house_accept, work_accept}
  ));

endmodule
