// Source reads, landing buffer and packet queue of the transmit path.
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

  typedef logic [LB_W:0] lb_count_t;

  // INTAKE
  logic                      retry_valid;
  kh_tx_retry_t              retry_head;
  logic                      retry_due;
  logic                      retry_pop;
  logic         [       2:0] retry_count;
  logic                      cur_valid_r;
  kh_tx_plan_t               cur_r;
  logic                      cur_first_r;
  logic         [  VA_W-7:0] cur_line_r;
  logic         [       4:0] cur_remain_r;
  logic         [       4:0] cur_nsrc_r;
  logic         [SLOT_W-1:0] cur_slot_r;
  logic                      cur_burst_r;

  logic                      load;
  kh_tx_plan_t               load_plan;
  logic         [       4:0] load_lines;
  logic         [       4:0] retry_lines;
  logic         [       4:0] plan_lines;
  logic         [NUM_VC-1:0] resend_ok;  // plan waiting and a slot of its VC free
  logic                      resend_go;
  logic                      resend_pick;  // VC of the resend plan taken
  logic                      intake_turn_r;
  logic                      plan_go;
  logic                      plan_fits;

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
  logic [NUM_VC-1:0] rs_alloc_valid;
  logic [NUM_VC-1:0][RQ_W-1:0] rs_alloc_slot;  // next slot of each VC
  logic [RESEND_DEPTH-1:0] rs_free;  // slot and its lines not held
  logic [NUM_VC-1:0] rs_wants_room;  // candidates that will claim room, by VC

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
  assign cur_rs_slot = rs_alloc_slot[cur_vc];
  assign lane_ready = cur_resend ? rs_alloc_valid[cur_vc] : q_in_ready;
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
  assign resend_ok = i_resend_plan_valid & rs_alloc_valid;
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

  // RESEND SLOTS
  logic        [RESEND_DEPTH-1:0] rs_landed;
  logic        [RESEND_DEPTH-1:0] rs_faulted;
  logic                           rs_valid;
  logic        [        RQ_W-1:0] rs_slot_index;
  kh_tx_plan_t                    rs_plan;
  logic                           rs_room;
  logic                           job_push;
  logic                           free_valid;
  logic        [        LB_W-1:0] free_base;

  always_comb begin
    for (int s = 0; s < RESEND_DEPTH; s++) begin
      rs_landed[s]  = q_landed_r[QUEUE_DEPTH+s] == q_expect_r[QUEUE_DEPTH+s];
      rs_faulted[s] = q_fault_r[QUEUE_DEPTH+s] != MFLT_NONE;
    end
  end

  kh_tx_resend u_resend (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_alloc_valid (rs_alloc_valid),
      .o_alloc_slot  (rs_alloc_slot),
      .i_push        (rs_push),
      .i_push_vc     (cur_vc),
      .i_push_room_vc(opcode_vc(cur_r.desc.opcode)),
      .i_push_cancel (cur_r.kind == IT_CANCEL),
      .i_push_plan   (cur_r),
      .i_landed      (rs_landed),
      .i_faulted     (rs_faulted),
      .i_vc_room     (i_vc_room),
      .o_staged_valid(rs_valid),
      .o_staged_slot (rs_slot_index),
      .o_staged_plan (rs_plan),
      .o_staged_room (rs_room),
      .o_wants_room  (rs_wants_room),
      .i_launch      (rs_pop),
      .i_launch_lines(job_push),
      .i_free_valid  (free_valid),
      .i_free_base   (free_base),
      .o_free        (rs_free)
  );

  // LAUNCH DECISION
  logic            [SLOT_W-1:0] rs_slot;
  logic                         main_ready;
  kh_tx_landed_t                main_landed;
  kh_tx_landed_t                rs_landed_state;
  logic                         desc_room;
  logic                         reader_room;
  logic                         cancel_room;
  logic                         retry_room;
  logic                         desc_push;
  kh_tx_desc_t                  desc_in;
  kh_tx_read_job_t              job_in;
  logic                         cancel_push;
  kh_cancel_t                   cancel_in;
  logic                         retry_push;
  kh_tx_retry_t                 retry_in;

  assign rs_slot = SLOT_W'(QUEUE_DEPTH) + SLOT_W'(rs_slot_index);
  assign main_ready = q_valid && q_landed_r[q_rd_ptr_r] == q_expect_r[q_rd_ptr_r];
  assign main_landed = '{
          base: q_base_r[q_rd_ptr_r],
          nsrc: q_nsrc_r[q_rd_ptr_r],
          fault: q_fault_r[q_rd_ptr_r]
      };
  assign rs_landed_state = '{
          base: q_base_r[rs_slot],
          nsrc: q_nsrc_r[rs_slot],
          fault: q_fault_r[rs_slot]
      };

  kh_tx_launch #(
      .NUM_ENT(NUM_ENT)
  ) u_launch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (i_cfg),
      .i_time             (i_time),
      .i_stop             (i_stop),
      .i_vc_room          (i_vc_room),
      .i_main_valid       (main_ready),
      .i_main_plan        (q_head),
      .i_main_landed      (main_landed),
      .o_main_pop         (q_pop),
      .i_resend_valid     (rs_valid),
      .i_resend_room      (rs_room),
      .i_resend_wants_room(rs_wants_room),
      .i_resend_plan      (rs_plan),
      .i_resend_landed    (rs_landed_state),
      .o_resend_pop       (rs_pop),
      .i_desc_room        (desc_room),
      .i_reader_room      (reader_room),
      .i_cancel_room      (cancel_room),
      .i_retry_room       (retry_room),
      .i_tag_valid        (i_tag_valid),
      .o_tag_ready        (o_tag_ready),
      .i_tag              (i_tag),
      .i_chunk_valid      (i_chunk_valid),
      .o_chunk_ready      (o_chunk_ready),
      .i_chunk            (i_chunk),
      .o_open_valid       (o_open_valid),
      .i_open_ready       (i_open_ready),
      .o_open             (o_open),
      .o_desc_push        (desc_push),
      .o_desc             (desc_in),
      .o_job_push         (job_push),
      .o_job              (job_in),
      .o_cancel_push      (cancel_push),
      .o_cancel           (cancel_in),
      .o_retry_push       (retry_push),
      .o_retry            (retry_in),
      .o_event_valid      (o_event_valid),
      .o_event            (o_event)
  );

  // OUTPUT AND SIDE QUEUES
  logic last_pop;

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
      .WIDTH($bits(kh_tx_retry_t)),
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
  logic [4:0] free_lines;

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
      retry_held_r <= retry_held_r + (retry_push ? lb_count_t'(job_in.nsrc) : '0) -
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
      if (!rs_free[a]) begin
        if (q_base_r[QUEUE_DEPTH+a] < LB_W'(LB_NEW_LINES) ||
            lb_count_t'(q_base_r[QUEUE_DEPTH+a]) + lb_count_t'(q_nsrc_r[QUEUE_DEPTH+a]) >
            lb_count_t'(LB_DEPTH)) begin
          rs_lines_outside = 1'b1;
        end
        for (int b = a + 1; b < RESEND_DEPTH; b++) begin
          if (!rs_free[b] && q_nsrc_r[QUEUE_DEPTH+a] != '0 && q_nsrc_r[QUEUE_DEPTH+b] != '0 &&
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
  a_resend_lines_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rs_lines_shared && !rs_lines_outside);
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

endmodule
