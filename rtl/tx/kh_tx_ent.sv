// Per-entry state of the message and served-job table.
module kh_tx_ent
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    parameter int NUM_MSG = LARGE_NUM_MSG,
    parameter int NUM_SERVED = LARGE_NUM_SERVED,
    localparam int NUM_ENT = NUM_MSG + NUM_SERVED,
    localparam int ENT_W = $clog2(NUM_ENT),
    localparam int MSG_W = $clog2(NUM_MSG),
    localparam int JOB_W = NUM_SERVED > 1 ? $clog2(NUM_SERVED) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // New message from a fetched descriptor
    input logic                   i_fetch_alloc,
    input logic       [MSG_W-1:0] i_fetch_msg,
    input logic       [      1:0] i_fetch_kind,
    input logic       [ VI_W-1:0] i_fetch_vi,
    input logic       [NUM_W-1:0] i_fetch_total,
    input logic                   i_fetch_imm,
    input kh_tx_imm_e             i_fetch_imm_code,
    input logic                   i_fetch_td,

    // New served job
    input logic             i_job_alloc,
    input logic [JOB_W-1:0] i_job,
    input logic [ VI_W-1:0] i_job_vi,
    input logic [NUM_W-1:0] i_job_total,
    input logic             i_job_td,
    input logic             i_job_td_ecc,

    // Scheduler stage 0
    input  logic             i_free,
    input  logic [ENT_W-1:0] i_free_ent,
    input  logic [ENT_W-1:0] i_work_ent,
    input  logic             i_work_take,
    output logic [NUM_W-1:0] o_work_number,
    input  logic [ENT_W-1:0] i_house_ent,
    input  logic             i_final_load,
    output logic [NUM_W-1:0] o_house_launched,
    input  logic [ENT_W-1:0] i_resend_ent,
    input  logic             i_resend_take,
    input  logic             i_drop,            // a taken resend turned out stale
    input  logic [ENT_W-1:0] i_drop_ent,
    input  logic             i_stale,           // found stale, dropped two cycles later
    input  logic [ENT_W-1:0] i_stale_ent,
    input  logic             i_ecc_bad,
    input  logic [ENT_W-1:0] i_ecc_ent,

    // Events
    input  logic                    i_stop_valid,
    input  kh_msg_ref_t             i_stop,
    input  logic                    i_event_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  kh_tx_event_t            i_event,        // only kind, entry and fault are used
    // verilator lint_on UNUSEDSIGNAL
    input  kh_teardown_t            i_teardown,
    input  logic         [VI_W-1:0] i_td_vi,
    output logic                    o_td_busy,

    // Entry state
    output logic       [NUM_ENT-1:0]           o_alloc,
    output logic       [NUM_ENT-1:0][     1:0] o_kind,
    output logic       [NUM_ENT-1:0][    15:0] o_gen,
    output logic       [NUM_ENT-1:0][VI_W-1:0] o_vi,
    output logic       [NUM_ENT-1:0]           o_imm,
    output kh_tx_imm_e [NUM_ENT-1:0]           o_imm_code,
    output logic       [NUM_ENT-1:0]           o_td,
    output logic       [NUM_ENT-1:0]           o_td_ecc,
    output logic       [NUM_ENT-1:0]           o_ecc,
    output logic       [NUM_ENT-1:0]           o_fault_first,
    output logic       [NUM_ENT-1:0]           o_halted,
    output logic       [NUM_ENT-1:0]           o_work_req,
    output logic       [NUM_ENT-1:0]           o_final_need,
    output logic       [NUM_ENT-1:0]           o_td_free_need,
    output logic       [NUM_ENT-1:0]           o_imm_need,
    output logic       [NUM_ENT-1:0]           o_house_req
);

  localparam int PIPE_W = 6;  // packets of one entry inside the unit
  localparam logic [PIPE_W-1:0] PIPE_MAX = PIPE_W'(48);

  function automatic logic [NUM_ENT-1:0] decode(input logic valid, input logic [ENT_W-1:0] index);
    for (int e = 0; e < NUM_ENT; e++) begin
      decode[e] = valid && index == ENT_W'(e);
    end
  endfunction

  // STATE
  logic       [NUM_ENT-1:0]             alloc_r;
  logic       [NUM_ENT-1:0][       1:0] kind_r;
  logic       [NUM_ENT-1:0][  VI_W-1:0] vi_r;
  logic       [NUM_ENT-1:0][PIPE_W-1:0] new_pipe_r;
  logic       [NUM_ENT-1:0][PIPE_W-1:0] resend_pipe_r;
  logic       [NUM_ENT-1:0]             stop_r;  // stop from kh_rel
  logic       [NUM_ENT-1:0]             fault_r;  // source fault
  logic       [NUM_ENT-1:0]             fault_first_r;  // source fault before any stop
  logic       [NUM_ENT-1:0]             final_sent_r;
  logic       [NUM_ENT-1:0]             td_r;
  logic       [NUM_ENT-1:0]             td_ecc_r;  // torn down after an uncorrectable error
  logic       [NUM_ENT-1:0]             ecc_r;  // table word uncorrectable
  logic       [NUM_ENT-1:0]             imm_r;  // completes without traffic
  kh_tx_imm_e [NUM_ENT-1:0]             imm_code_r;
  logic       [NUM_ENT-1:0]             more;  // packets left to issue

  // REQUESTS
  always_comb begin
    for (int e = 0; e < NUM_ENT; e++) begin
      o_halted[e] = stop_r[e] || fault_r[e] || td_r[e] || ecc_r[e];
      o_work_req[e] = alloc_r[e] && !imm_r[e] && !o_halted[e] && !final_sent_r[e] && more[e] &&
          new_pipe_r[e] < PIPE_MAX;
      o_final_need[e] = alloc_r[e] && !imm_r[e] && !td_r[e] && !final_sent_r[e] &&
          new_pipe_r[e] == '0 && (!more[e] || stop_r[e] || fault_r[e] || ecc_r[e]);
      o_td_free_need[e] = alloc_r[e] && td_r[e] && new_pipe_r[e] == '0 && resend_pipe_r[e] == '0;
      o_imm_need[e] = alloc_r[e] && imm_r[e] && !td_r[e];
      o_house_req[e] = o_final_need[e] || o_td_free_need[e] || o_imm_need[e];
    end
  end

  assign o_alloc       = alloc_r;
  assign o_kind        = kind_r;
  assign o_vi          = vi_r;
  assign o_imm         = imm_r;
  assign o_imm_code    = imm_code_r;
  assign o_td          = td_r;
  assign o_td_ecc      = td_ecc_r;
  assign o_ecc         = ecc_r;
  assign o_fault_first = fault_first_r;

  // COUNTS
  logic [ENT_W-1:0] event_ent;
  logic             stop_match;
  logic             stop_gen_match;
  logic             event_launch;

  assign event_ent  = ENT_W'(i_event.entry);
  // A stop from a dead kh_rel record may carry the generation of an older message, so it
  // applies to any generation and marks the entry ECC. The record's counts are gone, and a
  // done that kh_rel posts later would otherwise report OK.
  assign stop_match = 32'(i_stop.slot) < NUM_ENT && alloc_r[ENT_W'(i_stop.slot)] &&
      (stop_gen_match || (i_stop.dead && !imm_r[ENT_W'(i_stop.slot)]));

  kh_tx_count #(
      .NUM_MSG   (NUM_MSG),
      .NUM_SERVED(NUM_SERVED)
  ) u_count (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fetch_alloc   (i_fetch_alloc),
      .i_fetch_msg     (i_fetch_msg),
      .i_fetch_total   (i_fetch_total),
      .i_job_alloc     (i_job_alloc),
      .i_job           (i_job),
      .i_job_total     (i_job_total),
      .i_work_take     (i_work_take),
      .i_work_ent      (i_work_ent),
      .o_work_number   (o_work_number),
      .i_house_ent     (i_house_ent),
      .o_house_launched(o_house_launched),
      .i_launch        (event_launch),
      .i_launch_ent    (event_ent),
      .i_stop          (i_stop),
      .o_stop_gen_match(stop_gen_match),
      .o_gen           (o_gen),
      .o_more          (more)
  );

  // WRITE ENABLES
  logic [NUM_ENT-1:0] fetch_hit;
  logic [NUM_ENT-1:0] job_hit;
  logic [NUM_ENT-1:0] alloc_hit;
  logic [NUM_ENT-1:0] free_hit;
  logic [NUM_ENT-1:0] work_hit;
  logic [NUM_ENT-1:0] resend_hit;
  logic [NUM_ENT-1:0] drop_hit;
  logic [NUM_ENT-1:0] final_hit;
  logic [NUM_ENT-1:0] ecc_hit;
  logic [NUM_ENT-1:0] stop_hit;
  logic [NUM_ENT-1:0] event_hit;
  logic [NUM_ENT-1:0] td_hit;
  logic               event_new;
  logic               event_resent;
  logic               event_fault;

  assign event_new = i_event_valid && (i_event.kind == EV_LAUNCH || i_event.kind == EV_DROP);
  assign event_resent = i_event_valid && i_event.kind == EV_RESENT;
  assign event_launch = i_event_valid && i_event.kind == EV_LAUNCH;
  assign event_fault = i_event_valid && i_event.fault;

  always_comb begin
    fetch_hit = '0;
    job_hit = '0;
    fetch_hit[NUM_MSG-1:0] = NUM_MSG'(decode(i_fetch_alloc, ENT_W'(i_fetch_msg)));
    job_hit[NUM_ENT-1:NUM_MSG] = NUM_SERVED'(decode(i_job_alloc, ENT_W'(i_job)));
    alloc_hit = fetch_hit | job_hit;
    free_hit = decode(i_free, i_free_ent);
    work_hit = decode(i_work_take, i_work_ent);
    resend_hit = decode(i_resend_take, i_resend_ent);
    drop_hit = decode(i_drop, i_drop_ent);
    final_hit = decode(i_final_load, i_house_ent);
    ecc_hit = decode(i_ecc_bad, i_ecc_ent);
    stop_hit = decode(i_stop_valid && stop_match, ENT_W'(i_stop.slot));
    event_hit = decode(1'b1, event_ent);
    for (int e = 0; e < NUM_ENT; e++) begin
      td_hit[e] = i_teardown.valid && alloc_r[e] && vi_r[e] == i_teardown.vi;
    end
  end

  logic job_imm;

  assign job_imm = i_job_total == '0;

  // CONTROL STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r       <= '0;
      new_pipe_r    <= '0;
      resend_pipe_r <= '0;
      stop_r        <= '0;
      fault_r       <= '0;
      fault_first_r <= '0;
      final_sent_r  <= '0;
      td_r          <= '0;
      td_ecc_r      <= '0;
      ecc_r         <= '0;
      imm_r         <= '0;
    end else begin
      for (int e = 0; e < NUM_ENT; e++) begin
        new_pipe_r[e] <= new_pipe_r[e] + PIPE_W'(work_hit[e]) - PIPE_W'(event_new && event_hit[e]);
        resend_pipe_r[e] <= resend_pipe_r[e] + PIPE_W'(resend_hit[e]) -
            PIPE_W'(event_resent && event_hit[e]) - PIPE_W'(drop_hit[e]);

        if (alloc_hit[e]) begin
          alloc_r[e]       <= 1'b1;
          stop_r[e]        <= 1'b0;
          fault_r[e]       <= 1'b0;
          fault_first_r[e] <= 1'b0;
          final_sent_r[e]  <= 1'b0;
          td_r[e]          <= e < NUM_MSG ? i_fetch_td : i_job_td;
          td_ecc_r[e]      <= e < NUM_MSG ? 1'b0 : i_job_td_ecc;
          ecc_r[e]         <= 1'b0;
          imm_r[e]         <= e < NUM_MSG ? i_fetch_imm : job_imm;
        end else begin
          if (free_hit[e]) alloc_r[e] <= 1'b0;
          if (td_hit[e]) begin
            td_r[e]     <= 1'b1;
            td_ecc_r[e] <= i_teardown.ecc;
          end
          if (stop_hit[e]) stop_r[e] <= 1'b1;
          if (event_fault && event_hit[e]) begin
            fault_r[e] <= 1'b1;
            if (!stop_r[e] && !fault_r[e]) fault_first_r[e] <= 1'b1;
          end
          if (final_hit[e]) final_sent_r[e] <= 1'b1;
          if (ecc_hit[e] || (stop_hit[e] && i_stop.dead)) ecc_r[e] <= 1'b1;
        end
      end
    end
  end

  // FIELDS
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENT; e++) begin
      if (alloc_hit[e]) begin
        kind_r[e]     <= e < NUM_MSG ? i_fetch_kind : EK_SERVED;
        vi_r[e]       <= e < NUM_MSG ? i_fetch_vi : i_job_vi;
        imm_code_r[e] <= e < NUM_MSG ? i_fetch_imm_code : IMM_OK;
      end
    end
  end

  // TEARDOWN
  always_comb begin
    o_td_busy = 1'b0;
    for (int e = 0; e < NUM_ENT; e++) begin
      if (alloc_r[e] && vi_r[e] == i_td_vi) o_td_busy = 1'b1;
    end
  end

  // ASSERTIONS
  a_event_entry_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid && i_event.kind != EV_RESENT |-> alloc_r[event_ent] && new_pipe_r[event_ent] != '0);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_alloc |-> !alloc_r[ENT_W'(i_fetch_msg)]);
  a_job_freed_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free && 32'(i_free_ent) >= NUM_MSG |->
      new_pipe_r[i_free_ent] == '0 && resend_pipe_r[i_free_ent] ==
      PIPE_W'(i_drop && i_drop_ent == i_free_ent) +
      PIPE_W'(i_stale && i_stale_ent == i_free_ent));
endmodule
