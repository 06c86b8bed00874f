// Launch decision between the staged resend and the head of the packet queue.
module kh_tx_launch
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    parameter int NUM_ENT = LARGE_NUM_MSG + LARGE_NUM_SERVED
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input kh_cfg_t               i_cfg,     // only the retry fields are used
    // verilator lint_on UNUSEDSIGNAL
    input logic    [ TIME_W-1:0] i_time,
    input logic    [NUM_ENT-1:0] i_stop,
    input logic    [ NUM_VC-1:0] i_vc_room,

    // Landed queue head and staged resend
    input  logic                       i_main_valid,
    input  kh_tx_plan_t                i_main_plan,
    input  kh_tx_landed_t              i_main_landed,
    output logic                       o_main_pop,
    input  logic                       i_resend_valid,
    input  logic                       i_resend_room,
    input  logic          [NUM_VC-1:0] i_resend_wants_room,
    input  kh_tx_plan_t                i_resend_plan,
    input  kh_tx_landed_t              i_resend_landed,
    output logic                       o_resend_pop,

    // Room in the queues behind the launch
    input logic i_desc_room,
    input logic i_reader_room,
    input logic i_cancel_room,
    input logic i_retry_room,

    input  logic            i_tag_valid,
    output logic            o_tag_ready,
    input  kh_tag_offer_t   i_tag,
    input  logic            i_chunk_valid,
    output logic            o_chunk_ready,
    input  kh_chunk_offer_t i_chunk,
    output logic            o_open_valid,
    input  logic            i_open_ready,
    output kh_chunk_open_t  o_open,

    output logic            o_desc_push,
    output kh_tx_desc_t     o_desc,
    output logic            o_job_push,
    output kh_tx_read_job_t o_job,
    output logic            o_cancel_push,
    output kh_cancel_t      o_cancel,
    output logic            o_retry_push,
    output kh_tx_retry_t    o_retry,
    output logic            o_event_valid,
    output kh_tx_event_t    o_event
);

  localparam int ENT_W = $clog2(NUM_ENT);
  localparam int NUM_HEAD = 2;
  localparam int MAIN = 0;  // queue head
  localparam int RESEND = 1;  // staged resend, the index that pick_resend selects

  // HEAD CHOICE
  // The staged resend or cancel goes ahead of the queue head, unless only the queue head has
  // room in its kh_fmt ring.
  logic                           main_room;
  logic                           pick_resend;
  logic                           h_ready;

  kh_tx_plan_t     [NUM_HEAD-1:0] head_plan;
  kh_tx_landed_t   [NUM_HEAD-1:0] head_landed;
  logic            [NUM_HEAD-1:0] head_room;
  logic            [NUM_HEAD-1:0] head_pop;
  logic            [NUM_HEAD-1:0] head_desc_push;
  logic            [NUM_HEAD-1:0] head_job_push;
  logic            [NUM_HEAD-1:0] head_cancel_push;
  logic            [NUM_HEAD-1:0] head_page_cancel;
  logic            [NUM_HEAD-1:0] head_retry_push;
  logic            [NUM_HEAD-1:0] head_event_push;
  logic            [NUM_HEAD-1:0] head_tag_ready;
  logic            [NUM_HEAD-1:0] head_chunk_ready;
  logic            [NUM_HEAD-1:0] head_open_valid;
  kh_tx_desc_t     [NUM_HEAD-1:0] head_desc;
  kh_tx_read_job_t [NUM_HEAD-1:0] head_job;
  kh_tx_retry_t    [NUM_HEAD-1:0] head_retry;
  kh_tx_event_t    [NUM_HEAD-1:0] head_event;

  // The queue head leaves the room of its VC to a resend picked this cycle. Otherwise it would
  // claim that room while the resend is staged, and could do so each time the room returns.
  assign main_room = i_vc_room[opcode_vc(
      i_main_plan.desc.opcode
  )] && !i_resend_wants_room[opcode_vc(
      i_main_plan.desc.opcode
  )];
  assign pick_resend = i_resend_valid && (i_resend_room || !i_main_valid || !main_room);
  assign h_ready = i_resend_valid || i_main_valid;

  assign head_plan[MAIN] = i_main_plan;
  assign head_plan[RESEND] = i_resend_plan;
  assign head_landed[MAIN] = i_main_landed;
  assign head_landed[RESEND] = i_resend_landed;
  assign head_room[MAIN] = main_room;
  assign head_room[RESEND] = i_vc_room[opcode_vc(i_resend_plan.desc.opcode)];

  // PER-HEAD DECISION
  // Both heads are decoded in full and pick_resend only selects the results. It comes late from
  // the kh_fmt room flags and drives a wide mux, so no decode may sit behind it.
  for (genvar c = 0; c < NUM_HEAD; c++) begin : g_head
    kh_tx_plan_t     plan;
    kh_tx_landed_t   landed;
    logic            room;
    logic            stop;
    logic            payload;
    logic            fault;
    logic            page_fault;
    logic            retry;
    logic            read_req;
    logic            is_new;
    logic            pop;
    logic            desc_push;
    logic            job_push;
    logic            cancel_push;
    logic            page_cancel;
    logic            retry_push;
    logic            event_push;
    logic            tag_ready;
    logic            chunk_ready;
    logic            open_valid;
    kh_tx_desc_t     desc;
    kh_tx_read_job_t job;
    kh_tx_retry_t    retry_item;
    kh_tx_event_t    event_item;

    assign plan = head_plan[c];
    assign landed = head_landed[c];
    assign room = head_room[c];
    assign stop = i_stop[ENT_W'(plan.entry)];
    assign payload = landed.nsrc != '0;
    assign fault = landed.fault != MFLT_NONE;
    assign page_fault = landed.fault == MFLT_PAGE;
    assign is_new = plan.kind == IT_NEW;
    assign retry = page_fault && is_new && plan.attempts < i_cfg.retry_limit;
    assign read_req = plan.desc.opcode == OP_READ_REQ;

    // Retry delay, capped at 2^30 cycles
    logic [ 3:0] backoff_shift;
    logic [54:0] backoff;

    always_comb begin
      backoff_shift = plan.attempts - 1'b1;
      if (backoff_shift > i_cfg.backoff_max) backoff_shift = i_cfg.backoff_max;
      backoff = 55'(i_cfg.backoff_base) << backoff_shift;
      if (backoff > 55'(1 << 30)) backoff = 55'(1 << 30);
    end

    // Rotator job
    logic [5:0] dst_low;
    logic [5:0] src_low;

    always_comb begin
      dst_low = plan.desc.va[5:0];
      src_low = plan.src_va[5:0];
      job.skip = !desc_push;
      job.base = landed.base;
      job.nsrc = landed.nsrc;
      job.nout = payload_flits(dst_low, plan.desc.len);
      job.prime = src_low >= dst_low;
      job.rot = src_low - dst_low;
      job.lo = dst_low;
      job.hi = 6'(dst_low + 6'(plan.desc.len) - 1'b1);
    end

    always_comb begin
      pop = 1'b0;
      desc_push = 1'b0;
      job_push = 1'b0;
      cancel_push = 1'b0;
      page_cancel = 1'b0;
      retry_push = 1'b0;
      event_push = 1'b0;
      tag_ready = 1'b0;
      chunk_ready = 1'b0;
      open_valid = 1'b0;
      desc = plan.desc;
      retry_item.plan = plan;
      retry_item.plan.attempts = plan.attempts + 1'b1;
      retry_item.due = i_time + TIME_W'(backoff);
      event_item = '0;
      event_item.entry = plan.entry;
      event_item.number = plan.number;
      event_item.kind = is_new ? EV_DROP : EV_RESENT;
      if (h_ready) begin
        case (plan.kind)
          IT_CANCEL: begin
            if (i_cancel_room) begin
              pop = 1'b1;
              cancel_push = 1'b1;
            end
          end
          IT_ERR: begin
            if (i_desc_room && room) begin
              pop = 1'b1;
              desc_push = 1'b1;
            end
          end
          default: begin
            if (fault && retry) begin
              if (i_retry_room && i_reader_room) begin
                pop = 1'b1;
                retry_push = 1'b1;
                job_push = 1'b1;
              end
            end else if (page_fault && plan.kind == IT_RESEND && !stop) begin
              // kh_rel backs off and resends, so the message sees no fault
              if (i_reader_room && i_cancel_room) begin
                pop = 1'b1;
                job_push = payload;
                cancel_push = 1'b1;
                page_cancel = 1'b1;
                event_push = 1'b1;
              end
            end else if (fault || stop) begin
              if (i_reader_room && (is_new || i_cancel_room)) begin
                pop = 1'b1;
                job_push = payload;
                cancel_push = !is_new;
                event_push = 1'b1;
                event_item.fault = fault;
              end
            end else if (plan.kind == IT_RESEND) begin
              if (i_desc_room && room && i_reader_room) begin
                pop = 1'b1;
                desc_push = 1'b1;
                job_push = payload;
                event_push = 1'b1;
              end
            end else if (read_req) begin
              open_valid = i_desc_room && room && i_tag_valid && i_chunk_valid;
              if (open_valid && i_open_ready) begin
                pop = 1'b1;
                desc_push = 1'b1;
                tag_ready = 1'b1;
                chunk_ready = 1'b1;
                event_push = 1'b1;
                event_item.kind = EV_LAUNCH;
                event_item.chunk = 1'b1;
                event_item.chunk_index = i_chunk.index;
                event_item.chunk_gen = i_chunk.gen;
              end
            end else begin
              if (i_desc_room && room && i_reader_room && i_tag_valid) begin
                pop = 1'b1;
                desc_push = 1'b1;
                job_push = 1'b1;
                tag_ready = 1'b1;
                event_push = 1'b1;
                event_item.kind = EV_LAUNCH;
              end
            end
          end
        endcase
      end
      if (is_new) begin
        desc.tag = '{attempt: '0, gen: i_tag.gen, index: i_tag.index};
        desc.retransmit = 1'b0;
        desc.avoid_valid = 1'b0;
      end
      if (is_new && read_req) begin
        desc.read_tag = {i_chunk.gen, i_chunk.index};
        desc.owner.number = {i_chunk.gen[OWN_CHUNK_GEN_W-1:0], i_chunk.index};
      end
    end

    assign head_pop[c] = pop;
    assign head_desc_push[c] = desc_push;
    assign head_job_push[c] = job_push;
    assign head_cancel_push[c] = cancel_push;
    assign head_page_cancel[c] = page_cancel;
    assign head_retry_push[c] = retry_push;
    assign head_event_push[c] = event_push;
    assign head_tag_ready[c] = tag_ready;
    assign head_chunk_ready[c] = chunk_ready;
    assign head_open_valid[c] = open_valid;
    assign head_desc[c] = desc;
    assign head_job[c] = job;
    assign head_retry[c] = retry_item;
    assign head_event[c] = event_item;
  end

  // PICK
  logic h_pop;
  logic retry_push;

  assign h_pop = head_pop[pick_resend];
  assign retry_push = head_retry_push[pick_resend];
  assign o_main_pop = h_pop && !pick_resend;
  assign o_resend_pop = h_pop && pick_resend;
  assign o_tag_ready = head_tag_ready[pick_resend];
  assign o_chunk_ready = head_chunk_ready[pick_resend];
  assign o_open_valid = head_open_valid[pick_resend];

  assign o_open.index = i_chunk.index;
  assign o_open.gen = i_chunk.gen;
  assign o_open.va = head_plan[pick_resend].desc.aux_va;
  assign o_open.len = head_plan[pick_resend].desc.len;
  assign o_open.vi = head_plan[pick_resend].desc.src_vi;
  assign o_open.asid = head_plan[pick_resend].asid;
  assign o_open.msg_slot = head_plan[pick_resend].entry;
  assign o_open.msg_gen = head_plan[pick_resend].desc.msg_gen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event_valid <= 1'b0;
    end else begin
      o_event_valid <= head_event_push[pick_resend];
    end
  end

  always_ff @(posedge i_clk) begin
    o_event <= head_event[pick_resend];
  end

  // OUTPUTS
  assign o_desc_push = head_desc_push[pick_resend];
  assign o_desc = head_desc[pick_resend];
  assign o_job_push = head_job_push[pick_resend];
  assign o_job = head_job[pick_resend];
  assign o_cancel_push = head_cancel_push[pick_resend];
  assign o_cancel = '{
          page_fault: head_page_cancel[pick_resend],
          tag: head_plan[pick_resend].desc.tag
      };
  assign o_retry_push = retry_push;
  assign o_retry = head_retry[pick_resend];

  // ASSERTIONS
  a_retry_new_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry_push |-> head_plan[pick_resend].kind == IT_NEW);
  a_open_needs_offers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open_valid |-> i_chunk_valid && i_tag_valid);

endmodule
