// Source reads, landing buffer and launch decisions.
module kh_tx_src
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    parameter int NUM_ENT = LARGE_NUM_MSG + LARGE_NUM_SERVED
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input  kh_cfg_t              i_cfg,       // only the retry fields are used
    // verilator lint_on UNUSEDSIGNAL
    input  logic    [TIME_W-1:0] i_time,
    input  logic                 i_td_start,
    output logic                 o_td_busy,

    input  logic                       i_plan_valid,
    output logic                       o_plan_ready,
    input  kh_tx_plan_t                i_plan,
    input  logic         [ NUM_VC-1:0] i_resend_plan_valid,
    output logic         [ NUM_VC-1:0] o_resend_plan_ready,
    input  kh_tx_plan_t  [ NUM_VC-1:0] i_resend_plan,
    input  logic         [NUM_ENT-1:0] i_stop,
    output logic                       o_event_valid,
    output kh_tx_event_t               o_event,

    input  logic          i_tag_valid,
    output logic          o_tag_ready,
    input  kh_tag_offer_t i_tag,

    input  logic            i_chunk_valid,
    output logic            o_chunk_ready,
    input  kh_chunk_offer_t i_chunk,
    output logic            o_open_valid,
    input  logic            i_open_ready,
    output kh_chunk_open_t  o_open,

    input  logic        [    NUM_VC-1:0] i_vc_room,
    output logic                         o_claim_valid,
    output logic                         o_claim_vc,
    output logic        [FLIT_CNT_W-1:0] o_claim_flits,
    output logic                         o_desc_valid,
    input  logic                         i_desc_ready,
    output kh_tx_desc_t                  o_desc,
    output logic                         o_data_valid,
    input  logic                         i_data_ready,
    output kh_beat_t                     o_data,

    output logic       o_cancel_valid,
    input  logic       i_cancel_ready,
    output kh_cancel_t o_cancel,

    output logic          o_sr_valid,
    input  logic          i_sr_ready,
    output kh_mem_req_t   o_sr,
    input  logic          i_sr_r_valid,
    input  kh_mem_rbeat_t i_r
);

  localparam int QUEUE_DEPTH = 32;  // packets between read issue and launch
  localparam int Q_W = $clog2(QUEUE_DEPTH);
  // Resends and cancels pass the new packets. A resend holds its slot from its first burst until
  // the rotator has read its lines, about one longest source read, so the 14 slots of a VC keep
  // 17-flit copies of that VC at line rate through a 200-cycle read.
  localparam int RESEND_DEPTH = RESEND_SLOTS;
  localparam int RQ_W = $clog2(RESEND_DEPTH);
  localparam int NUM_SLOT = QUEUE_DEPTH + RESEND_DEPTH;  // resend slots follow the queue slots
  localparam int SLOT_W = $clog2(NUM_SLOT);
  localparam int RETRY_DEPTH = 4;
  localparam int ENT_W = $clog2(NUM_ENT);

  typedef logic [LB_W:0] lb_count_t;

  typedef struct packed {
    kh_tx_plan_t       plan;
    logic [TIME_W-1:0] due;
  } retry_t;

  // INTAKE
  logic                     retry_valid;
  retry_t                   retry_head;
  logic                     retry_due;
  logic                     retry_pop;
  logic        [       2:0] retry_count;
  logic                     cur_valid_r;
  kh_tx_plan_t              cur_r;
  logic                     cur_first_r;
  logic        [  VA_W-7:0] cur_line_r;
  logic        [       4:0] cur_remain_r;
  logic        [       4:0] cur_nsrc_r;
  logic        [SLOT_W-1:0] cur_slot_r;
  logic                     cur_burst_r;

  logic                     load;
  kh_tx_plan_t              load_plan;
  logic        [       4:0] load_lines;
  logic        [       4:0] retry_lines;
  logic        [       4:0] plan_lines;
  logic        [NUM_VC-1:0] resend_ok;  // plan waiting and a slot of its VC free
  logic                     resend_go;
  logic                     resend_pick;  // VC of the resend plan taken
  logic                     intake_turn_r;
  logic                     plan_go;
  logic                     plan_fits;

  function automatic logic is_vc1(kh_opcode_e opcode);
    return opcode == OP_READ_RESP || opcode == OP_READ_ERR;
  endfunction

  function automatic logic is_resend(kh_tx_item_e kind);
    return kind == IT_RESEND || kind == IT_CANCEL;
  endfunction

  // Source lines a plan reads into the landing buffer
  function automatic logic [4:0] source_lines(kh_tx_item_e kind, kh_opcode_e opcode,
                                              logic [5:0] src_low, logic [LEN_W-1:0] len);
    logic [11:0] span;
    span = 12'(src_low) + len[11:0] + 12'd63;
    if ((kind == IT_NEW || kind == IT_RESEND) && (opcode == OP_WRITE || opcode == OP_READ_RESP) &&
        len != '0) begin
      return 5'(span >> 6);
    end
    return 5'd0;
  endfunction

  // Queue bookkeeping
  logic cur_resend;
  logic cur_vc;
  logic [RQ_W-1:0] cur_rs_slot;
  logic lane_ready;
  logic [SLOT_W-1:0] push_slot;
  logic slot_push;
  logic q_push;
  logic q_pop;
  logic q_in_ready;
  logic q_valid;
  kh_tx_plan_t q_head;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] q_count;
  logic [Q_W-1:0] q_wr_ptr_r;
  logic [Q_W-1:0] q_rd_ptr_r;
  logic rs_push;
  logic rs_pop;
  logic [NUM_SLOT-1:0][LB_W-1:0] q_base_r;
  logic [NUM_SLOT-1:0][4:0] q_split_r;
  logic [NUM_SLOT-1:0][4:0] q_nsrc_r;
  logic [NUM_SLOT-1:0][1:0] q_expect_r;
  logic [NUM_SLOT-1:0][1:0] q_landed_r;
  logic [NUM_SLOT-1:0][1:0] q_fault_r;
  logic [NUM_SLOT-1:0][1:0][4:0] q_beat_r;

  // Resend slots
  logic [RESEND_DEPTH-1:0] rs_free_r;  // slot and its lines not held
  logic [RESEND_DEPTH-1:0] rs_pend_r;  // plan waiting for launch
  logic [RESEND_DEPTH-1:0] rs_cancel_r;
  logic [RESEND_DEPTH-1:0] rs_vc1_r;
  // Row taken before column, among the slots of one VC
  logic [NUM_VC-1:0][VC_RESEND_SLOTS-1:0][VC_RESEND_SLOTS-1:0] rs_older_r;
  logic [NUM_VC-1:0] rs_wants_room;  // picked slots that will claim room, by VC
  logic [NUM_VC-1:0] rs_alloc_valid_r;
  logic [NUM_VC-1:0][RQ_W-1:0] rs_alloc_r;  // next slot of each VC to allocate

  // Burst issue
  // The region of new packets is a ring freed in allocation order, because the queue pops in
  // order and the reader takes jobs in pop order. Each resend slot owns 17 lines of its own.
  logic [LB_W-1:0] alloc_ptr_r;
  logic [LB_W-1:0] free_ptr_r;
  lb_count_t used_r;
  lb_count_t retry_held_r;  // lines of queued retries
  logic free_resend;
  logic [4:0] burst_beats;
  logic [6:0] to_page;
  logic space_ok;
  logic burst_go;
  logic empty_push;
  logic [SLOT_W-1:0] burst_slot;

  always_comb begin
    to_page = 7'd64 - 7'(cur_line_r[5:0]);
    burst_beats = cur_remain_r;
    if (burst_beats > 5'd16) burst_beats = 5'd16;
    if (7'(burst_beats) > to_page) burst_beats = 5'(to_page);
    space_ok = cur_resend || used_r + lb_count_t'(burst_beats) <= lb_count_t'(LB_NEW_LINES);
  end

  assign cur_resend = is_resend(cur_r.kind);
  assign cur_vc = resend_vc(cur_r.desc.owner.kind);
  assign cur_rs_slot = rs_alloc_r[cur_vc];
  assign lane_ready = cur_resend ? rs_alloc_valid_r[cur_vc] : q_in_ready;
  assign push_slot = cur_resend ? SLOT_W'(QUEUE_DEPTH) + SLOT_W'(cur_rs_slot) : SLOT_W'(q_wr_ptr_r);
  assign burst_slot = cur_first_r ? push_slot : cur_slot_r;
  assign o_sr_valid = cur_valid_r && cur_remain_r != '0 && space_ok && (!cur_first_r || lane_ready);
  assign o_sr.addr = {cur_line_r, 6'd0};
  assign o_sr.len = 8'(burst_beats - 1'b1);
  assign o_sr.asid = cur_r.asid;
  assign o_sr.tag = MEM_CLIENT_TAG_W'({burst_slot, cur_burst_r});
  assign burst_go = o_sr_valid && i_sr_ready;
  assign empty_push = cur_valid_r && cur_first_r && cur_remain_r == '0 && lane_ready;
  assign slot_push = empty_push || (burst_go && cur_first_r);
  assign q_push = slot_push && !cur_resend;
  assign rs_push = slot_push && cur_resend;

  // A new packet is taken only when its lines and a queue slot are free beside those held for
  // the retry queue, so it never holds the intake while a resend waits. Holding them also lets
  // a due retry load at once. Otherwise new packets could fill the region while a faulting head
  // waits for retry room, and neither would move.
  assign retry_lines = source_lines(
      retry_head.plan.kind,
      retry_head.plan.desc.opcode,
      retry_head.plan.src_va[5:0],
      retry_head.plan.desc.len
  );
  assign plan_lines = source_lines(
      i_plan.kind, i_plan.desc.opcode, i_plan.src_va[5:0], i_plan.desc.len
  );
  assign plan_fits = used_r + retry_held_r + lb_count_t'(plan_lines) <= lb_count_t'(LB_NEW_LINES) &&
      32'(q_count) + 32'(retry_count) < QUEUE_DEPTH;

  // A resend plan is taken only when a slot of its VC is free, so a resend of a VC whose slots
  // are all held never stands in the intake in front of the other VC or of new packets.
  assign retry_due = retry_valid && $signed(i_time - retry_head.due) >= 0;
  assign resend_ok = i_resend_plan_valid & rs_alloc_valid_r;
  assign resend_pick = &resend_ok ? intake_turn_r : resend_ok[1];
  assign resend_go = !retry_due && resend_ok != '0;
  assign plan_go = !retry_due && resend_ok == '0 && i_plan_valid && plan_fits;
  assign load = !cur_valid_r && (retry_due || resend_go || plan_go);
  assign retry_pop = load && retry_due;
  assign o_resend_plan_ready = !cur_valid_r && resend_go ? NUM_VC'(1) << resend_pick : '0;
  assign o_plan_ready = !cur_valid_r && plan_go;
  assign load_plan = retry_due ? retry_head.plan : resend_go ? i_resend_plan[resend_pick] : i_plan;
  assign load_lines = retry_due ? retry_lines : resend_go ? source_lines(
      i_resend_plan[resend_pick].kind,
      i_resend_plan[resend_pick].desc.opcode,
      i_resend_plan[resend_pick].src_va[5:0],
      i_resend_plan[resend_pick].desc.len
  ) : plan_lines;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r   <= 1'b0;
      alloc_ptr_r   <= '0;
      intake_turn_r <= 1'b0;
    end else begin
      if (load && resend_go) begin
        intake_turn_r <= !resend_pick;
      end
      if (load) begin
        cur_valid_r <= 1'b1;
      end else if (empty_push || (burst_go && cur_remain_r == burst_beats)) begin
        cur_valid_r <= 1'b0;
      end
      if (burst_go && !cur_resend) begin
        alloc_ptr_r <= lb_line(alloc_ptr_r, 6'(burst_beats));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_r        <= load_plan;
      cur_first_r  <= 1'b1;
      cur_burst_r  <= 1'b0;
      cur_line_r   <= load_plan.src_va[VA_W-1:6];
      cur_remain_r <= load_lines;
      cur_nsrc_r   <= load_lines;
    end else if (burst_go) begin
      cur_first_r  <= 1'b0;
      cur_burst_r  <= 1'b1;
      cur_slot_r   <= burst_slot;
      cur_line_r   <= cur_line_r + (VA_W - 6)'(burst_beats);
      cur_remain_r <= cur_remain_r - burst_beats;
    end
  end

  kh_fifo_ram #(
      .WIDTH($bits(kh_tx_plan_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (q_push),
      .o_ready    (q_in_ready),
      .i_data     (cur_r),
      .o_valid    (q_valid),
      .i_ready    (q_pop),
      .o_data     (q_head),
      .o_count    (q_count),
      .o_corrected(),
      .o_lost     (),
      .o_lost_addr()
  );

  // Plans of the resend slots, read a cycle before the staged resend launches. Neither RAM is
  // a power of two deep, so their enables are held low in reset, when the address flops are not
  // yet known to be in range.
  kh_tx_plan_t            rs_plan;
  logic                   rs_load;
  logic        [RQ_W-1:0] rs_pick;

  kh_ram_1r1w #(
      .DEPTH(RESEND_DEPTH),
      .WIDTH($bits(kh_tx_plan_t))
  ) u_resend_plans (
      .i_clk    (i_clk),
      .i_wr_en  (rs_push && i_rst_n),
      .i_wr_addr(cur_rs_slot),
      .i_wr_data(cur_r),
      .i_rd_en  (rs_load && i_rst_n),
      .i_rd_addr(rs_pick),
      .o_rd_data(rs_plan)
  );

  // LANDING
  logic [SLOT_W-1:0] land_slot;
  logic              land_burst;
  logic              land_wr_r;
  logic [  LB_W-1:0] land_addr_r;
  logic [DATA_W-1:0] land_data_r;

  assign land_slot  = SLOT_W'(i_r.tag >> 1);
  assign land_burst = i_r.tag[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_wr_r <= 1'b0;
    end else begin
      land_wr_r <= i_sr_r_valid;
    end
  end

  logic [LB_W-1:0] land_base;

  assign land_base = q_base_r[land_slot];

  always_ff @(posedge i_clk) begin
    land_addr_r <= lb_line(
        land_base,
        (land_burst ? 6'(q_split_r[land_slot]) : 6'd0) + 6'(q_beat_r[land_slot][land_burst])
    );
    land_data_r <= i_r.data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_wr_ptr_r <= '0;
      q_rd_ptr_r <= '0;
    end else begin
      if (q_push) q_wr_ptr_r <= q_wr_ptr_r + 1'b1;
      if (q_pop) q_rd_ptr_r <= q_rd_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_push) begin
      q_base_r[push_slot]   <= cur_resend ? resend_base(cur_rs_slot) : alloc_ptr_r;
      q_split_r[push_slot]  <= burst_beats;
      q_nsrc_r[push_slot]   <= cur_nsrc_r;
      q_expect_r[push_slot] <= empty_push ? 2'd0 : (cur_remain_r > burst_beats ? 2'd2 : 2'd1);
      q_landed_r[push_slot] <= '0;
      q_fault_r[push_slot]  <= MFLT_NONE;
      q_beat_r[push_slot]   <= '0;
    end
    if (i_sr_r_valid) begin
      q_beat_r[land_slot][land_burst] <= q_beat_r[land_slot][land_burst] + 1'b1;
      if (i_r.last) q_landed_r[land_slot] <= q_landed_r[land_slot] + 1'b1;
      if (q_fault_r[land_slot] == MFLT_NONE) q_fault_r[land_slot] <= i_r.fault;
    end
  end

  logic [DATA_W-1:0] lb_rd_data;
  logic              lb_rd_en;
  logic [  LB_W-1:0] lb_rd_addr;

  kh_ram_1r1w #(
      .DEPTH(LB_DEPTH),
      .WIDTH(DATA_W)
  ) u_landing (
      .i_clk    (i_clk),
      .i_wr_en  (land_wr_r && i_rst_n),
      .i_wr_addr(land_addr_r),
      .i_wr_data(land_data_r),
      .i_rd_en  (lb_rd_en && i_rst_n),
      .i_rd_addr(lb_rd_addr),
      .o_rd_data(lb_rd_data)
  );

  // LAUNCH DECISION
  // The staged resend or cancel goes ahead of the queue head, unless only the queue head has
  // room in its kh_fmt ring.
  logic                         rs_valid_r;
  logic            [  RQ_W-1:0] rs_slot_r;
  logic            [SLOT_W-1:0] hs;
  logic            [SLOT_W-1:0] rs_slot;
  logic                         main_ready;
  logic                         pick_resend;
  logic                         rs_vc1;
  logic                         rs_room;
  logic                         main_room;
  logic                         h_room;
  logic                         h_pop;
  kh_tx_plan_t                  h_plan;
  logic                         h_ready;
  logic                         h_stop;
  logic                         h_payload;
  logic                         h_fault;
  logic                         h_page_fault;
  logic                         h_retry;
  logic                         page_cancel;
  logic                         h_read_req;
  logic                         desc_room;
  logic                         reader_room;
  logic                         cancel_room;
  logic                         retry_room;

  logic                         desc_push;
  kh_tx_desc_t                  desc_in;
  logic                         job_push;
  kh_tx_read_job_t              job_in;
  logic                         cancel_push;
  logic                         retry_push;
  retry_t                       retry_in;
  logic                         event_push;
  kh_tx_event_t                 event_in;

  assign rs_slot = SLOT_W'(QUEUE_DEPTH) + SLOT_W'(rs_slot_r);
  assign main_ready = q_valid && q_landed_r[q_rd_ptr_r] == q_expect_r[q_rd_ptr_r];
  assign rs_vc1 = rs_vc1_r[rs_slot_r];
  assign rs_room = rs_cancel_r[rs_slot_r] || q_fault_r[rs_slot] != MFLT_NONE || i_vc_room[rs_vc1];
  // The queue head leaves the room of its VC to a resend picked this cycle. Otherwise it would
  // claim that room while the resend is staged, and could do so each time the room returns.
  assign main_room = i_vc_room[is_vc1(
      q_head.desc.opcode
  )] && !rs_wants_room[is_vc1(
      q_head.desc.opcode
  )];
  assign pick_resend = rs_valid_r && (rs_room || !main_ready || !main_room);
  assign hs = pick_resend ? rs_slot : SLOT_W'(q_rd_ptr_r);
  assign h_plan = pick_resend ? rs_plan : q_head;
  assign h_ready = rs_valid_r || main_ready;
  assign q_pop = h_pop && !pick_resend;
  assign rs_pop = h_pop && pick_resend;
  assign h_stop = i_stop[ENT_W'(h_plan.entry)];
  assign h_payload = q_nsrc_r[hs] != '0;
  assign h_fault = q_fault_r[hs] != MFLT_NONE;
  assign h_page_fault = q_fault_r[hs] == MFLT_PAGE;
  assign h_retry = h_page_fault && h_plan.kind == IT_NEW && h_plan.attempts < i_cfg.retry_limit;
  assign h_read_req = h_plan.desc.opcode == OP_READ_REQ;
  assign h_room = pick_resend ? i_vc_room[is_vc1(h_plan.desc.opcode)] : main_room;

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
    job_in.base = q_base_r[hs];
    job_in.nsrc = q_nsrc_r[hs];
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
          if (cancel_room) begin
            h_pop = 1'b1;
            cancel_push = 1'b1;
          end
        end
        IT_ERR: begin
          if (desc_room && h_room) begin
            h_pop = 1'b1;
            desc_push = 1'b1;
          end
        end
        default: begin
          if (h_fault && h_retry) begin
            if (retry_room && reader_room) begin
              h_pop = 1'b1;
              retry_push = 1'b1;
              job_push = 1'b1;
            end
          end else if (h_page_fault && h_plan.kind == IT_RESEND && !h_stop) begin
            // kh_rel backs off and resends, so the message sees no fault
            if (reader_room && cancel_room) begin
              h_pop = 1'b1;
              job_push = h_payload;
              cancel_push = 1'b1;
              page_cancel = 1'b1;
              event_push = 1'b1;
            end
          end else if (h_fault || h_stop) begin
            if (reader_room && (h_plan.kind == IT_NEW || cancel_room)) begin
              h_pop = 1'b1;
              job_push = h_payload;
              cancel_push = h_plan.kind != IT_NEW;
              event_push = 1'b1;
              event_in.fault = h_fault;
            end
          end else if (h_plan.kind == IT_RESEND) begin
            if (desc_room && h_room && reader_room) begin
              h_pop = 1'b1;
              desc_push = 1'b1;
              job_push = h_payload;
              event_push = 1'b1;
            end
          end else if (h_read_req) begin
            o_open_valid = desc_room && h_room && i_tag_valid && i_chunk_valid;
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
            if (desc_room && h_room && reader_room && i_tag_valid) begin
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
      desc_in.owner.number = 24'(i_chunk.index);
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

  // OUTPUT AND SIDE QUEUES
  kh_cancel_t cancel_in;
  logic       last_pop;

  assign cancel_in.page_fault = page_cancel;
  assign cancel_in.tag = h_plan.desc.tag;
  assign last_pop = o_data_valid && i_data_ready && o_data.last;

  kh_tx_out u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_td_start    (i_td_start),
      .o_td_busy     (o_td_busy),
      .i_desc_push   (desc_push),
      .o_desc_room   (desc_room),
      .i_desc        (desc_in),
      .i_payload_push(desc_push && job_push && job_in.nout != '0),
      .o_claim_valid (o_claim_valid),
      .o_claim_vc    (o_claim_vc),
      .o_claim_flits (o_claim_flits),
      .o_desc_valid  (o_desc_valid),
      .i_desc_ready  (i_desc_ready),
      .o_desc        (o_desc),
      .i_cancel_push (cancel_push),
      .o_cancel_room (cancel_room),
      .i_cancel      (cancel_in),
      .o_cancel_valid(o_cancel_valid),
      .i_cancel_ready(i_cancel_ready),
      .o_cancel      (o_cancel),
      .i_last_pop    (last_pop)
  );

  kh_fifo #(
      .WIDTH($bits(retry_t)),
      .DEPTH(RETRY_DEPTH)
  ) u_retry_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(retry_push),
      .o_ready(retry_room),
      .i_data (retry_in),
      .o_valid(retry_valid),
      .i_ready(retry_pop),
      .o_data (retry_head),
      .o_count(retry_count)
  );

  // READER AND ROTATOR
  logic            free_valid;
  logic [     4:0] free_lines;
  logic [LB_W-1:0] free_base;

  kh_tx_rotate u_rotate (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (job_push),
      .o_job_ready (reader_room),
      .i_job       (job_in),
      .o_lb_rd_en  (lb_rd_en),
      .o_lb_rd_addr(lb_rd_addr),
      .i_lb_rd_data(lb_rd_data),
      .o_free_valid(free_valid),
      .o_free_lines(free_lines),
      .o_free_base (free_base),
      .o_data_valid(o_data_valid),
      .i_data_ready(i_data_ready),
      .o_data      (o_data)
  );

  // RESEND SLOTS
  // Among the landed resend slots of each VC whose room is there, the oldest is a candidate, and
  // the VCs take turns when both have one. The staged candidate's plan is read. A staged resend
  // that loses its room leaves the stage, so it never holds back a resend of the other VC.
  localparam int VC_SLOT_W = $clog2(VC_RESEND_SLOTS);

  logic [RESEND_DEPTH-1:0]                rs_eligible;
  logic [RESEND_DEPTH-1:0]                rs_oldest;
  logic [      NUM_VC-1:0]                rs_vc_valid;
  logic [      NUM_VC-1:0][VC_SLOT_W-1:0] rs_vc_pick;
  logic                                   rs_pick_vc;
  logic                                   rs_pick_valid;
  logic                                   rs_keep;
  logic                                   launch_turn_r;

  always_comb begin
    for (int s = 0; s < RESEND_DEPTH; s++) begin
      rs_eligible[s] = rs_pend_r[s] && q_landed_r[QUEUE_DEPTH+s] == q_expect_r[QUEUE_DEPTH+s] &&
          !(rs_valid_r && rs_slot_r == RQ_W'(s)) &&
          (rs_cancel_r[s] || q_fault_r[QUEUE_DEPTH+s] != MFLT_NONE || i_vc_room[rs_vc1_r[s]]);
    end
    rs_wants_room = '0;
    for (int s = 0; s < RESEND_DEPTH; s++) begin
      if (rs_eligible[s] && !rs_cancel_r[s] && q_fault_r[QUEUE_DEPTH+s] == MFLT_NONE) begin
        rs_wants_room[rs_vc1_r[s]] = 1'b1;
      end
    end
    for (int v = 0; v < NUM_VC; v++) begin
      for (int s = 0; s < VC_RESEND_SLOTS; s++) begin
        rs_oldest[v*VC_RESEND_SLOTS+s] = rs_eligible[v*VC_RESEND_SLOTS+s];
        for (int o = 0; o < VC_RESEND_SLOTS; o++) begin
          if (rs_eligible[v*VC_RESEND_SLOTS+o] && rs_older_r[v][o][s]) begin
            rs_oldest[v*VC_RESEND_SLOTS+s] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar v = 0; v < NUM_VC; v++) begin : g_pick
    kh_first_set #(
        .N(VC_RESEND_SLOTS)
    ) u_resend_pick (
        .i_req  (rs_oldest[v*VC_RESEND_SLOTS+:VC_RESEND_SLOTS]),
        .o_valid(rs_vc_valid[v]),
        .o_index(rs_vc_pick[v])
    );
  end

  assign rs_pick_vc = &rs_vc_valid ? launch_turn_r : rs_vc_valid[1];
  assign rs_pick_valid = rs_vc_valid != '0;
  assign rs_pick = rs_pick_vc ? RQ_W'(VC_RESEND_SLOTS) + RQ_W'(rs_vc_pick[1]) : RQ_W'(rs_vc_pick[0]);
  assign rs_keep = rs_valid_r && !rs_pop && rs_room;
  assign rs_load = !rs_keep && rs_pick_valid;

  // The turn passes to the other VC at each resend launch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_valid_r    <= 1'b0;
      rs_slot_r     <= '0;
      launch_turn_r <= 1'b0;
    end else begin
      rs_valid_r <= rs_keep || rs_pick_valid;
      if (rs_load) rs_slot_r <= rs_pick;
      if (rs_pop) launch_turn_r <= 32'(rs_slot_r) < VC_RESEND_SLOTS;
    end
  end

  // Slot allocation and release
  // A slot is released when the rotator has read its lines, or at launch when it has none.
  logic [RESEND_DEPTH-1:0] rs_alloc_mask;
  logic [RESEND_DEPTH-1:0] rs_launch_mask;
  logic [RESEND_DEPTH-1:0] rs_release_mask;
  logic [RESEND_DEPTH-1:0] rs_free_nxt;
  logic [NUM_VC-1:0] rs_any_free;
  logic [NUM_VC-1:0][$clog2(VC_RESEND_SLOTS)-1:0] rs_first_free;

  always_comb begin
    rs_alloc_mask   = rs_push ? RESEND_DEPTH'(1) << cur_rs_slot : '0;
    rs_launch_mask  = rs_pop ? RESEND_DEPTH'(1) << rs_slot_r : '0;
    rs_release_mask = rs_pop && !job_push ? rs_launch_mask : '0;
    for (int s = 0; s < RESEND_DEPTH; s++) begin
      if (free_valid && free_base == resend_base(RQ_W'(s))) rs_release_mask[s] = 1'b1;
    end
    rs_free_nxt = rs_free_r & ~rs_alloc_mask | rs_release_mask;
  end

  // Slots 0 to 13 belong to VC0 and 14 to 27 to VC1
  for (genvar v = 0; v < NUM_VC; v++) begin : g_alloc
    kh_first_set #(
        .N(VC_RESEND_SLOTS)
    ) u_resend_alloc (
        .i_req  (rs_free_nxt[v*VC_RESEND_SLOTS+:VC_RESEND_SLOTS]),
        .o_valid(rs_any_free[v]),
        .o_index(rs_first_free[v])
    );
  end

  // The next slot of a VC is chosen a cycle ahead and held until taken, because it goes out on
  // the memory tag of a first burst that may wait for the AR handshake.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_free_r        <= '1;
      rs_pend_r        <= '0;
      rs_older_r       <= '0;
      rs_alloc_valid_r <= '1;
      for (int v = 0; v < NUM_VC; v++) rs_alloc_r[v] <= RQ_W'(v * VC_RESEND_SLOTS);
    end else begin
      rs_free_r <= rs_free_nxt;
      rs_pend_r <= (rs_pend_r | rs_alloc_mask) & ~rs_launch_mask;
      for (int v = 0; v < NUM_VC; v++) begin
        for (int o = 0; o < VC_RESEND_SLOTS; o++) begin
          for (int s = 0; s < VC_RESEND_SLOTS; s++) begin
            if (rs_alloc_mask[v*VC_RESEND_SLOTS+o]) rs_older_r[v][o][s] <= 1'b0;
            else if (rs_alloc_mask[v*VC_RESEND_SLOTS+s]) rs_older_r[v][o][s] <= 1'b1;
          end
        end
      end
      for (int v = 0; v < NUM_VC; v++) begin
        if (!rs_alloc_valid_r[v] || (rs_push && cur_vc == 1'(v))) begin
          rs_alloc_valid_r[v] <= rs_any_free[v];
          rs_alloc_r[v]       <= RQ_W'(v * VC_RESEND_SLOTS) + RQ_W'(rs_first_free[v]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rs_push) begin
      rs_cancel_r[cur_rs_slot] <= cur_r.kind == IT_CANCEL;
      rs_vc1_r[cur_rs_slot]    <= is_vc1(cur_r.desc.opcode);
    end
  end

  // LANDING SPACE
  assign free_resend = free_base >= LB_W'(LB_NEW_LINES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_ptr_r   <= '0;
      used_r       <= '0;
      retry_held_r <= '0;
    end else begin
      if (free_valid && !free_resend) free_ptr_r <= lb_line(free_base, 6'(free_lines));
      used_r <= used_r + (burst_go && !cur_resend ? lb_count_t'(burst_beats) : '0) -
          (free_valid && !free_resend ? lb_count_t'(free_lines) : '0);
      retry_held_r <= retry_held_r + (retry_push ? lb_count_t'(q_nsrc_r[hs]) : '0) -
          (retry_pop ? lb_count_t'(retry_lines) : '0);
    end
  end

  // ASSERTIONS
  lb_count_t ring_span;  // lines from the free to the allocation pointer
  logic      rs_lines_shared;
  logic      rs_lines_outside;
  lb_count_t land_offset;

  always_comb begin
    ring_span = lb_count_t'(alloc_ptr_r) - lb_count_t'(free_ptr_r);
    if (alloc_ptr_r < free_ptr_r) ring_span = ring_span + lb_count_t'(LB_NEW_LINES);
  end

  // Lines held by two resend slots at once, or outside the resend region
  always_comb begin
    rs_lines_shared  = 1'b0;
    rs_lines_outside = 1'b0;
    for (int a = 0; a < RESEND_DEPTH; a++) begin
      if (!rs_free_r[a]) begin
        if (q_base_r[QUEUE_DEPTH+a] < LB_W'(LB_NEW_LINES) ||
            lb_count_t'(q_base_r[QUEUE_DEPTH+a]) + lb_count_t'(q_nsrc_r[QUEUE_DEPTH+a]) >
            lb_count_t'(LB_DEPTH)) begin
          rs_lines_outside = 1'b1;
        end
        for (int b = a + 1; b < RESEND_DEPTH; b++) begin
          if (!rs_free_r[b] && q_nsrc_r[QUEUE_DEPTH+a] != '0 && q_nsrc_r[QUEUE_DEPTH+b] != '0 &&
              lb_count_t'(q_base_r[QUEUE_DEPTH+a]) <
              lb_count_t'(q_base_r[QUEUE_DEPTH+b]) + lb_count_t'(q_nsrc_r[QUEUE_DEPTH+b]) &&
              lb_count_t'(q_base_r[QUEUE_DEPTH+b]) <
              lb_count_t'(q_base_r[QUEUE_DEPTH+a]) + lb_count_t'(q_nsrc_r[QUEUE_DEPTH+a])) begin
            rs_lines_shared = 1'b1;
          end
        end
      end
    end
    land_offset = (land_burst ? lb_count_t'(q_split_r[land_slot]) : '0) +
        lb_count_t'(q_beat_r[land_slot][land_burst]);
  end

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_push |-> q_in_ready);
  a_resend_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rs_push |-> rs_alloc_valid_r[cur_vc] && rs_free_r[cur_rs_slot] && !rs_pend_r[cur_rs_slot]);
  a_resend_slot_vc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rs_push |-> (32'(cur_rs_slot) >= VC_RESEND_SLOTS) == cur_vc);
  a_resend_alloc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!rs_alloc_valid_r[0] || rs_free_r[rs_alloc_r[0]]) &&
      (!rs_alloc_valid_r[1] || rs_free_r[rs_alloc_r[1]]));
  a_resend_lines_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rs_lines_shared && !rs_lines_outside);
  a_resend_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rs_release_mask & (rs_free_r | rs_pend_r & ~rs_launch_mask)) == '0);
  a_resend_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid && free_resend |-> rs_release_mask != '0);
  a_resend_pick_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      rs_oldest[VC_RESEND_SLOTS-1:0]
  ) && $onehot0(
      rs_oldest[RESEND_DEPTH-1:VC_RESEND_SLOTS]
  ));
  a_resend_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rs_valid_r |-> rs_pend_r[rs_slot_r] && q_landed_r[rs_slot] == q_expect_r[rs_slot]);
  a_resend_plan_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rs_push && rs_load |-> cur_rs_slot != rs_pick);
  // A burst takes lines at the allocation pointer and a free takes them at the free pointer, so
  // together these mean that no allocation overlaps lines not yet read.
  a_alloc_free_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_go && !cur_resend |-> used_r + lb_count_t'(burst_beats) <= lb_count_t'(LB_NEW_LINES));
  a_free_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid && !free_resend |-> free_base == free_ptr_r &&
      lb_count_t'(free_lines) <= used_r);
  a_region_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= lb_count_t'(LB_NEW_LINES));
  a_lines_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_span == (used_r == lb_count_t'(LB_NEW_LINES) ? '0 : used_r));
  a_land_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sr_r_valid |-> land_offset < lb_count_t'(q_nsrc_r[land_slot]));
  a_retry_new_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry_push |-> h_plan.kind == IT_NEW);
  a_retry_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retry_pop |-> 32'(q_count) < QUEUE_DEPTH && retry_held_r >= lb_count_t'(retry_lines));
  a_land_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sr_r_valid |-> q_landed_r[land_slot] < q_expect_r[land_slot]);
  a_sr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sr_valid && !i_sr_ready |=> o_sr_valid && $stable(
      o_sr
  ));
  a_claim_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim_valid |-> i_vc_room[o_claim_vc]);
  a_open_needs_offers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open_valid |-> i_chunk_valid && i_tag_valid);

endmodule
