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

  // HEAD CHOICE
  // The staged resend or cancel goes ahead of the queue head, unless only the queue head has
  // room in its kh_fmt ring.
  logic            main_room;
  logic            pick_resend;
  kh_tx_plan_t     h_plan;
  kh_tx_landed_t   h_landed;
  logic            h_ready;
  logic            h_room;
  logic            h_pop;
  logic            h_stop;
  logic            h_payload;
  logic            h_fault;
  logic            h_page_fault;
  logic            h_retry;
  logic            h_read_req;
  logic            page_cancel;

  logic            desc_push;
  kh_tx_desc_t     desc_in;
  logic            job_push;
  kh_tx_read_job_t job_in;
  logic            cancel_push;
  logic            retry_push;
  kh_tx_retry_t    retry_in;
  logic            event_push;
  kh_tx_event_t    event_in;

  // The queue head leaves the room of its VC to a resend picked this cycle. Otherwise it would
  // claim that room while the resend is staged, and could do so each time the room returns.
  assign main_room = i_vc_room[opcode_vc(
      i_main_plan.desc.opcode
  )] && !i_resend_wants_room[opcode_vc(
      i_main_plan.desc.opcode
  )];
  assign pick_resend = i_resend_valid && (i_resend_room || !i_main_valid || !main_room);
  assign h_plan = pick_resend ? i_resend_plan : i_main_plan;
  assign h_landed = pick_resend ? i_resend_landed : i_main_landed;
  assign h_ready = i_resend_valid || i_main_valid;
  assign o_main_pop = h_pop && !pick_resend;
  assign o_resend_pop = h_pop && pick_resend;
  assign h_stop = i_stop[ENT_W'(h_plan.entry)];
  assign h_payload = h_landed.nsrc != '0;
  assign h_fault = h_landed.fault != MFLT_NONE;
  assign h_page_fault = h_landed.fault == MFLT_PAGE;
  assign h_retry = h_page_fault && h_plan.kind == IT_NEW && h_plan.attempts < i_cfg.retry_limit;
  assign h_read_req = h_plan.desc.opcode == OP_READ_REQ;
  assign h_room = pick_resend ? i_vc_room[opcode_vc(h_plan.desc.opcode)] : main_room;

  // Retry delay, capped at 2^30 cycles
  logic [ 3:0] backoff_shift;
  logic [54:0] backoff;

  always_comb begin
    backoff_shift = h_plan.attempts - 1'b1;
    if (backoff_shift > i_cfg.backoff_max) backoff_shift = i_cfg.backoff_max;
    backoff = 55'(i_cfg.backoff_base) << backoff_shift;
    if (backoff > 55'(1 << 30)) backoff = 55'(1 << 30);
  end

  // Rotator job
  logic [5:0] h_dst_low;
  logic [5:0] h_src_low;

  always_comb begin
    h_dst_low = h_plan.desc.va[5:0];
    h_src_low = h_plan.src_va[5:0];
    job_in.skip = !desc_push;
    job_in.base = h_landed.base;
    job_in.nsrc = h_landed.nsrc;
    job_in.nout = payload_flits(h_dst_low, h_plan.desc.len);
    job_in.prime = h_src_low >= h_dst_low;
    job_in.rot = h_src_low - h_dst_low;
    job_in.lo = h_dst_low;
    job_in.hi = 6'(h_dst_low + 6'(h_plan.desc.len) - 1'b1);
  end

  always_comb begin
    h_pop = 1'b0;
    desc_push = 1'b0;
    job_push = 1'b0;
    cancel_push = 1'b0;
    page_cancel = 1'b0;
    retry_push = 1'b0;
    event_push = 1'b0;
    o_tag_ready = 1'b0;
    o_chunk_ready = 1'b0;
    o_open_valid = 1'b0;
    desc_in = h_plan.desc;
    retry_in.plan = h_plan;
    retry_in.plan.attempts = h_plan.attempts + 1'b1;
    retry_in.due = i_time + TIME_W'(backoff);
    event_in = '0;
    event_in.entry = h_plan.entry;
    event_in.number = h_plan.number;
    event_in.kind = h_plan.kind == IT_NEW ? EV_DROP : EV_RESENT;
    if (h_ready) begin
      case (h_plan.kind)
        IT_CANCEL: begin
          if (i_cancel_room) begin
            h_pop = 1'b1;
            cancel_push = 1'b1;
          end
        end
        IT_ERR: begin
          if (i_desc_room && h_room) begin
            h_pop = 1'b1;
            desc_push = 1'b1;
          end
        end
        default: begin
          if (h_fault && h_retry) begin
            if (i_retry_room && i_reader_room) begin
              h_pop = 1'b1;
              retry_push = 1'b1;
              job_push = 1'b1;
            end
          end else if (h_page_fault && h_plan.kind == IT_RESEND && !h_stop) begin
            // kh_rel backs off and resends, so the message sees no fault
            if (i_reader_room && i_cancel_room) begin
              h_pop = 1'b1;
              job_push = h_payload;
              cancel_push = 1'b1;
              page_cancel = 1'b1;
              event_push = 1'b1;
            end
          end else if (h_fault || h_stop) begin
            if (i_reader_room && (h_plan.kind == IT_NEW || i_cancel_room)) begin
              h_pop = 1'b1;
              job_push = h_payload;
              cancel_push = h_plan.kind != IT_NEW;
              event_push = 1'b1;
              event_in.fault = h_fault;
            end
          end else if (h_plan.kind == IT_RESEND) begin
            if (i_desc_room && h_room && i_reader_room) begin
              h_pop = 1'b1;
              desc_push = 1'b1;
              job_push = h_payload;
              event_push = 1'b1;
            end
          end else if (h_read_req) begin
            o_open_valid = i_desc_room && h_room && i_tag_valid && i_chunk_valid;
            if (o_open_valid && i_open_ready) begin
              h_pop = 1'b1;
              desc_push = 1'b1;
              o_tag_ready = 1'b1;
              o_chunk_ready = 1'b1;
              event_push = 1'b1;
              event_in.kind = EV_LAUNCH;
              event_in.chunk = 1'b1;
              event_in.chunk_index = i_chunk.index;
              event_in.chunk_gen = i_chunk.gen;
            end
          end else begin
            if (i_desc_room && h_room && i_reader_room && i_tag_valid) begin
              h_pop = 1'b1;
              desc_push = 1'b1;
              job_push = 1'b1;
              o_tag_ready = 1'b1;
              event_push = 1'b1;
              event_in.kind = EV_LAUNCH;
            end
          end
        end
      endcase
    end
    if (h_plan.kind == IT_NEW) begin
      desc_in.tag = '{attempt: '0, gen: i_tag.gen, index: i_tag.index};
      desc_in.retransmit = 1'b0;
      desc_in.avoid_valid = 1'b0;
    end
    if (h_plan.kind == IT_NEW && h_read_req) begin
      desc_in.read_tag = {i_chunk.gen, i_chunk.index};
      desc_in.owner.number = {i_chunk.gen[OWN_CHUNK_GEN_W-1:0], i_chunk.index};
    end
  end

  assign o_open.index = i_chunk.index;
  assign o_open.gen = i_chunk.gen;
  assign o_open.va = h_plan.desc.aux_va;
  assign o_open.len = h_plan.desc.len;
  assign o_open.vi = h_plan.desc.src_vi;
  assign o_open.asid = h_plan.asid;
  assign o_open.msg_slot = h_plan.entry;
  assign o_open.msg_gen = h_plan.desc.msg_gen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event_valid <= 1'b0;
    end else begin
      o_event_valid <= event_push;
    end
  end

  always_ff @(posedge i_clk) begin
    o_event <= event_in;
  end

  // OUTPUTS
  assign o_desc_push = desc_push;
  assign o_desc = desc_in;
  assign o_job_push = job_push;
  assign o_job = job_in;
  assign o_cancel_push = cancel_push;
  assign o_cancel = '{page_fault: page_cancel, tag: h_plan.desc.tag};
  assign o_retry_push = retry_push;
  assign o_retry = retry_in;

  // ASSERTIONS
  a_retry_new_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry_push |-> h_plan.kind == IT_NEW);
  a_open_needs_offers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open_valid |-> i_chunk_valid && i_tag_valid);

endmodule
