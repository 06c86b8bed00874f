// Tracking table, message records and the in-order read-modify-write event pipeline.
module kh_rel_pipe
  import kh_pkg::*;
  import kh_rel_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int NUM_TRACK = LARGE_NUM_TRACK,
    parameter int NUM_MSG = LARGE_NUM_MSG,
    localparam int IDX_W = $clog2(NUM_TRACK)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_cfg_t                   i_cfg,       // timing fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [TIME_W-1:0] i_time,
    input  kh_teardown_t              i_teardown,
    output logic                      o_td_busy,

    // Events
    input  logic          i_launch_valid,
    input  kh_launch_t    i_launch,
    input  logic          i_depart_valid,
    input  kh_depart_t    i_depart,
    input  logic          i_ans_valid,         // incarnation already checked
    input  kh_answer_rx_t i_ans,
    input  logic          i_pkt_cancel_valid,
    output logic          o_pkt_cancel_ready,
    input  kh_cancel_t    i_pkt_cancel,
    input  logic          i_tx_cancel_valid,
    output logic          o_tx_cancel_ready,
    input  kh_cancel_t    i_tx_cancel,
    input  logic          i_final_valid,
    output logic          o_final_ready,
    input  kh_final_t     i_final,
    input  logic          i_chunk_done_valid,
    output logic          o_chunk_done_ready,
    input  kh_msg_done_t  i_chunk_done,
    input  logic          i_msg_room,          // stop and done FIFOs can take three more
    input  logic          i_resend_room,       // both resend FIFOs can take three more

    // Timer wheel
    output logic              o_alloc_link_valid,
    output logic [ IDX_W-1:0] o_alloc_link_index,
    output logic [TIME_W-1:0] o_alloc_link_deadline,
    output logic              o_pipe_link_valid,
    output logic [ IDX_W-1:0] o_pipe_link_index,
    output logic [TIME_W-1:0] o_pipe_link_deadline,
    input  logic              i_pop_valid,
    input  logic [ IDX_W-1:0] i_pop_index,
    output logic              o_pop_take,

    // Results
    output logic          o_free_valid,
    output kh_tag_offer_t o_free,
    output logic          o_resend_valid,
    output kh_resend_t    o_resend,
    output logic          o_chan_done_valid,
    output kh_chan_done_t o_chan_done,
    output logic          o_path_rpt_valid,
    output kh_path_rpt_t  o_path_rpt,
    output logic          o_msg_stop_valid,
    output kh_msg_ref_t   o_msg_stop,
    output logic          o_msg_done_valid,
    output kh_msg_done_t  o_msg_done,
    output logic          o_log_valid,
    output kh_log_rec_t   o_log,
    output logic          o_ctr_ack,
    output logic          o_ctr_nack,
    output logic          o_ctr_stale,
    output logic          o_ctr_retransmit,
    output logic          o_ctr_timeout,
    output logic          o_ctr_exhausted
);

  localparam int MSG_W = $clog2(NUM_MSG);
  localparam int VIX_W = $clog2(NUM_VI);
  localparam int CNT_W = $clog2(NUM_TRACK + 1);
  localparam int NUM_STAGE = 3;
  localparam int ANS_DEPTH = 8;
  // Resends requested and not yet departed or cancelled are capped, so their departures
  // always fit the queue however long answers keep the pipeline busy.
  localparam int RESEND_LIMIT = 8;
  localparam int DEP_DEPTH = RESEND_LIMIT;
  localparam int RESEND_CNT_W = $clog2(RESEND_LIMIT + 1);
  localparam int STATIC_W = $bits(kh_rel_static_t);
  localparam int DYN_W = $bits(kh_rel_dyn_t);
  localparam int MSG_REC_W = $bits(kh_rel_msg_t);

  localparam kh_rel_dyn_t DYN_FRESH = '{
      state: ES_WAIT,
      attempt: '0,
      ack_seen: 1'b0,
      resent: 1'b0,
      nacks: '0,
      status: ST_OK,
      last_depart: '0,
      deadline: '0
  };

  // Event sources in priority order
  typedef enum logic [2:0] {
    SRC_ANS  = 3'd0,
    SRC_DEP  = 3'd1,
    SRC_PCAN = 3'd2,
    SRC_TCAN = 3'd3,
    SRC_CHNK = 3'd4,
    SRC_FIN  = 3'd5,
    SRC_POP  = 3'd6
  } src_e;
  localparam int NUM_SRC = 7;

  function automatic logic is_late(input logic [TIME_W-1:0] diff);
    return !diff[TIME_W-1];
  endfunction

  function automatic logic [TIME_W-1:0] backoff_delay(
      input logic [23:0] base, input logic [3:0] max_shift, input logic [3:0] count);
    logic [ 3:0] shift;
    logic [39:0] wide;
    shift = (count < max_shift) ? count : max_shift;
    wide  = {16'b0, base} << shift;
    return (wide >= (40'd1 << WAIT_CAP_W)) ? (TIME_W'(1) << WAIT_CAP_W) : wide[TIME_W-1:0];
  endfunction

  function automatic kh_status_e nack_status(input kh_nack_e code);
    case (code)
      NACK_FAULT: return ST_FAULT;
      NACK_FULL: return ST_FULL;
      NACK_BUSY: return ST_BUSY;
      default: return ST_PROT;
    endcase
  endfunction

  // TIME BASES
  // Registered differences keep each deadline test to one subtraction.
  logic [TIME_W-1:0] now_r;
  logic [TIME_W-1:0] timeout_base_r;
  logic [TIME_W-1:0] drain_base_r;

  always_ff @(posedge i_clk) begin
    now_r          <= i_time;
    timeout_base_r <= i_time - TIME_W'(i_cfg.timeout);
    drain_base_r   <= i_time - TIME_W'(i_cfg.drain);
  end

  // ENTRY FLOPS
  logic [NUM_TRACK-1:0] live_r;
  logic [NUM_TRACK-1:0] linked_r;
  logic [NUM_TRACK-1:0] fresh_r;  // dynamic word not yet written since allocation
  logic [NUM_TRACK-1:0] departed_r;  // first copy has left
  logic [NUM_TRACK-1:0] has_msg_r;
  logic [MSG_W-1:0] msg_slot_r[NUM_TRACK];
  logic [NUM_MSG-1:0] rec_valid_r;
  logic [NUM_VI-1:0] epoch_r;
  logic [CNT_W-1:0] live_count_r[NUM_VI];

  // INPUT QUEUES
  logic ans_in_ready;
  logic ans_valid;
  logic ans_take;
  /* verilator lint_off UNUSEDSIGNAL */
  kh_answer_rx_t ans_head;  // incarnation was checked on entry
  logic [$clog2(ANS_DEPTH+1)-1:0] ans_count;  // never full, checked by assertion
  /* verilator lint_on UNUSEDSIGNAL */
  logic dep_blind;
  logic dep_queue;
  logic dep_in_ready;
  logic dep_valid;
  logic dep_take;
  kh_depart_t dep_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEP_DEPTH+1)-1:0] dep_count;  // bounded by the resend cap
  /* verilator lint_on UNUSEDSIGNAL */

  kh_fifo #(
      .WIDTH($bits(kh_answer_rx_t)),
      .DEPTH(ANS_DEPTH)
  ) u_ans_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ans_valid),
      .o_ready(ans_in_ready),
      .i_data (i_ans),
      .o_valid(ans_valid),
      .i_ready(ans_take),
      .o_data (ans_head),
      .o_count(ans_count)
  );

  // First copies only record their time, so they never take a pipeline slot.
  assign dep_blind = i_depart_valid && i_depart.tag.attempt == '0 && !i_depart.expired;
  assign dep_queue = i_depart_valid && !dep_blind;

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
  logic [    MSG_W-1:0] key_msg_r     [NUM_STAGE];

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

  function automatic logic msg_busy(input logic [MSG_W-1:0] slot, input logic [NUM_STAGE-1:0] valid,
                                    input logic [NUM_STAGE-1:0] has_msg,
                                    input logic [MSG_W-1:0] keys[NUM_STAGE]);
    logic hit;
    hit = 1'b0;
    for (int stage = 0; stage < NUM_STAGE; stage++) begin
      hit |= valid[stage] && has_msg[stage] && keys[stage] == slot;
    end
    return hit;
  endfunction

  // ISSUE
  logic          [RESEND_CNT_W-1:0] resend_out_r;
  logic          [     NUM_SRC-1:0] cand_valid;
  logic          [     NUM_SRC-1:0] cand_entry;
  logic          [       IDX_W-1:0] cand_idx     [NUM_SRC];
  logic          [     NUM_SRC-1:0] cand_idx_ok;
  logic          [       MSG_W-1:0] cand_slot    [NUM_SRC];
  logic          [     NUM_SRC-1:0] cand_slot_ok;
  kh_rel_event_t                    cand_ev      [NUM_SRC];
  logic                             pop_drop;
  logic                             sel_found;
  src_e                             sel;
  logic                             sel_has_msg;
  logic          [       MSG_W-1:0] sel_msg;
  logic                             issue;

  // Helpers look at the index field only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IDX_W-1:0] tag_idx(input kh_tag_t tag);
    return tag.index[IDX_W-1:0];
  endfunction

  function automatic logic idx_in_range(input kh_tag_t tag);
    return 32'(tag.index) < NUM_TRACK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      cand_ev[src] = '0;
      cand_slot[src] = '0;
      cand_slot_ok[src] = 1'b0;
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
    cand_valid[SRC_PCAN] = i_pkt_cancel_valid;
    cand_entry[SRC_PCAN] = 1'b1;
    cand_idx[SRC_PCAN] = tag_idx(i_pkt_cancel.tag);
    cand_idx_ok[SRC_PCAN] = idx_in_range(i_pkt_cancel.tag);

    cand_ev[SRC_TCAN].kind = EV_CANCEL;
    cand_ev[SRC_TCAN].tag = i_tx_cancel.tag;
    cand_valid[SRC_TCAN] = i_tx_cancel_valid;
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
    cand_slot[SRC_CHNK] = i_chunk_done.slot[MSG_W-1:0];
    cand_slot_ok[SRC_CHNK] = 32'(i_chunk_done.slot) < NUM_MSG;

    cand_ev[SRC_FIN].kind = EV_FINAL;
    cand_ev[SRC_FIN].slot = i_final.slot;
    cand_ev[SRC_FIN].gen = i_final.gen;
    cand_ev[SRC_FIN].count = i_final.count;
    cand_valid[SRC_FIN] = i_final_valid;
    cand_entry[SRC_FIN] = 1'b0;
    cand_idx[SRC_FIN] = '0;
    cand_slot[SRC_FIN] = i_final.slot[MSG_W-1:0];
    cand_slot_ok[SRC_FIN] = 32'(i_final.slot) < NUM_MSG;

    // A popped entry that is already free leaves its list here, with no slot used
    cand_ev[SRC_POP].kind = EV_POP;
    cand_ev[SRC_POP].tag.index = TAG_INDEX_W'(i_pop_index);
    cand_valid[SRC_POP] = i_pop_valid && live_r[i_pop_index] && i_resend_room &&
        resend_out_r <= RESEND_CNT_W'(RESEND_LIMIT - NUM_STAGE - 1);
    cand_entry[SRC_POP] = 1'b1;
    cand_idx[SRC_POP] = i_pop_index;
  end

  assign pop_drop = i_pop_valid && !live_r[i_pop_index];

  // Highest priority source that is clear of the stages ahead
  always_comb begin
    sel_found = 1'b0;
    sel = SRC_ANS;
    for (int src = 0; src < NUM_SRC; src++) begin
      if (!sel_found && cand_valid[src]) begin
        if (cand_entry[src] ? !entry_busy(
                cand_idx[src], key_valid_r, key_entry_r, key_idx_r
            ) : !(cand_slot_ok[src] && msg_busy(
                cand_slot[src], key_valid_r, key_has_msg_r, key_msg_r
            ))) begin
          sel_found = 1'b1;
          sel = src_e'(src);
        end
      end
    end
  end

  // The message of an entry event is known from flops, and a clash with it costs a bubble
  assign sel_has_msg = cand_entry[sel] ?
      (cand_idx_ok[sel] && has_msg_r[cand_idx[sel]]) : cand_slot_ok[sel];
  assign sel_msg = cand_entry[sel] ? msg_slot_r[cand_idx[sel]] : cand_slot[sel];
  assign issue = sel_found && i_msg_room && !(sel_has_msg && msg_busy(
      sel_msg, key_valid_r, key_has_msg_r, key_msg_r
  ));

  assign ans_take = issue && sel == SRC_ANS;
  assign dep_take = issue && sel == SRC_DEP;
  assign o_pkt_cancel_ready = issue && sel == SRC_PCAN;
  assign o_tx_cancel_ready = issue && sel == SRC_TCAN;
  assign o_chunk_done_ready = issue && sel == SRC_CHNK;
  assign o_final_ready = issue && sel == SRC_FIN;
  assign o_pop_take = pop_drop || (issue && sel == SRC_POP);

  // OUTSTANDING RESENDS
  logic resend_back;

  assign resend_back = dep_take || o_pkt_cancel_ready || o_tx_cancel_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resend_out_r <= '0;
    end else if (o_resend_valid && !resend_back) begin
      resend_out_r <= resend_out_r + 1'b1;
    end else if (!o_resend_valid && resend_back && resend_out_r != '0) begin
      resend_out_r <= resend_out_r - 1'b1;
    end
  end

  // ALLOCATION
  logic                       alloc;
  logic           [IDX_W-1:0] alloc_idx;
  logic           [VIX_W-1:0] alloc_vi;
  logic                       alloc_vi_ok;
  kh_rel_static_t             alloc_word;
  logic                       alloc_link;
  logic           [IDX_W-1:0] launch_idx;

  assign alloc = i_launch_valid && i_launch.first;
  assign launch_idx = tag_idx(i_launch.tag);
  assign alloc_idx = launch_idx;
  assign alloc_vi = i_launch.vi[VIX_W-1:0];
  assign alloc_vi_ok = 32'(i_launch.vi) < NUM_VI;
  assign alloc_word = '{
          gen: i_launch.tag.gen,
          owner: i_launch.owner,
          msg_gen: i_launch.msg_gen,
          mbx: i_launch.mbx,
          vi: i_launch.vi,
          epoch: alloc_vi_ok ? epoch_r[alloc_vi] : 1'b0
      };

  // An entry dropped from its list in this very cycle needs a fresh link.
  assign alloc_link = alloc && (!linked_r[alloc_idx] || (pop_drop && i_pop_index == alloc_idx));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_alloc_link_valid <= 1'b0;
    end else begin
      o_alloc_link_valid <= alloc_link;
    end
  end

  always_ff @(posedge i_clk) begin
    o_alloc_link_index    <= alloc_idx;
    o_alloc_link_deadline <= i_launch.time_stamp + TIME_W'(i_cfg.timeout);
  end

  // TRACKING RAMS
  // Four arrays with one writer each: allocation, pipeline, first departure and launch.
  // SECDED wrappers go here once kh_err takes their reports.
  logic                        rd_entry;
  logic                        rd_msg;
  logic        [ STATIC_W-1:0] static_rd_bits;
  logic        [    DYN_W-1:0] dyn_rd_bits;
  logic        [   TIME_W-1:0] depart_rd;
  logic        [   PATH_W-1:0] path_rd;
  logic        [MSG_REC_W-1:0] msg_rd_bits;

  logic                        s3_dyn_we;
  logic        [    IDX_W-1:0] s3_idx;
  kh_rel_dyn_t                 s3_dyn;
  logic                        s3_msg_we;
  logic        [    MSG_W-1:0] s3_msg;
  kh_rel_msg_t                 s3_rec;

  assign rd_entry = issue && cand_entry[sel];
  assign rd_msg   = issue && sel_has_msg;

  kh_ram_1r1w #(
      .DEPTH(NUM_TRACK),
      .WIDTH(STATIC_W)
  ) u_static_ram (
      .i_clk    (i_clk),
      .i_wr_en  (alloc),
      .i_wr_addr(alloc_idx),
      .i_wr_data(alloc_word),
      .i_rd_en  (rd_entry),
      .i_rd_addr(cand_idx[sel]),
      .o_rd_data(static_rd_bits)
  );

  kh_ram_1r1w #(
      .DEPTH(NUM_TRACK),
      .WIDTH(DYN_W)
  ) u_dyn_ram (
      .i_clk    (i_clk),
      .i_wr_en  (s3_dyn_we),
      .i_wr_addr(s3_idx),
      .i_wr_data(s3_dyn),
      .i_rd_en  (rd_entry),
      .i_rd_addr(cand_idx[sel]),
      .o_rd_data(dyn_rd_bits)
  );

  kh_ram_1r1w #(
      .DEPTH(NUM_TRACK),
      .WIDTH(TIME_W)
  ) u_depart_ram (
      .i_clk    (i_clk),
      .i_wr_en  (dep_blind),
      .i_wr_addr(tag_idx(i_depart.tag)),
      .i_wr_data(i_depart.time_stamp),
      .i_rd_en  (rd_entry),
      .i_rd_addr(cand_idx[sel]),
      .o_rd_data(depart_rd)
  );

  kh_ram_1r1w #(
      .DEPTH(NUM_TRACK),
      .WIDTH(PATH_W)
  ) u_path_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_launch_valid),
      .i_wr_addr(launch_idx),
      .i_wr_data(i_launch.path),
      .i_rd_en  (rd_entry),
      .i_rd_addr(cand_idx[sel]),
      .o_rd_data(path_rd)
  );

  kh_ram_1r1w #(
      .DEPTH(NUM_MSG),
      .WIDTH(MSG_REC_W)
  ) u_msg_ram (
      .i_clk    (i_clk),
      .i_wr_en  (s3_msg_we),
      .i_wr_addr(s3_msg),
      .i_wr_data(s3_rec),
      .i_rd_en  (rd_msg),
      .i_rd_addr(sel_msg),
      .o_rd_data(msg_rd_bits)
  );

  // STAGE 1: READ
  logic                      s1_valid;
  kh_rel_event_t             s1_ev;
  logic          [IDX_W-1:0] s1_idx;
  logic                      s1_entry;
  logic                      s1_live;
  logic                      s1_fresh;
  logic                      s1_departed;
  logic                      s1_has_msg;
  logic          [MSG_W-1:0] s1_msg;
  logic                      s1_rec_valid;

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
    key_msg_r[0]  <= sel_msg;
    for (int stage = 1; stage < NUM_STAGE; stage++) begin
      key_idx_r[stage] <= key_idx_r[stage-1];
      key_msg_r[stage] <= key_msg_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    s1_ev        <= cand_ev[sel];
    s1_live      <= cand_idx_ok[sel] && live_r[cand_idx[sel]];
    s1_fresh     <= fresh_r[cand_idx[sel]];
    s1_departed  <= departed_r[cand_idx[sel]];
    s1_rec_valid <= rec_valid_r[sel_msg];
  end

  assign s1_valid = key_valid_r[0];
  assign s1_idx = key_idx_r[0];
  assign s1_entry = key_entry_r[0];
  assign s1_has_msg = key_has_msg_r[0];
  assign s1_msg = key_msg_r[0];

  // STAGE 1: ARITHMETIC
  kh_rel_static_t              s1_sta;
  kh_rel_dyn_t                 s1_dyn;
  kh_rel_msg_t                 s1_rec;
  kh_rel_msg_t                 s1_base;
  logic           [TIME_W-1:0] s1_last;
  logic                        s1_sent;
  logic           [      15:0] s1_gen;
  logic           [      15:0] s1_gen_diff;

  assign s1_sta = kh_rel_static_t'(static_rd_bits);
  assign s1_dyn = s1_fresh ? DYN_FRESH : kh_rel_dyn_t'(dyn_rd_bits);
  assign s1_rec = kh_rel_msg_t'(msg_rd_bits);
  assign s1_last = (s1_ev.kind == EV_DEPART) ? s1_ev.time_stamp :
      (s1_dyn.resent ? s1_dyn.last_depart : depart_rd);
  assign s1_sent = s1_dyn.resent || s1_departed || s1_ev.kind == EV_DEPART;
  assign s1_gen = s1_entry ? s1_sta.msg_gen : s1_ev.gen;
  assign s1_gen_diff = s1_gen - s1_rec.gen;

  always_comb begin
    if (s1_rec_valid && s1_rec.gen == s1_gen) begin
      s1_base = s1_rec;
    end else begin
      s1_base = '0;
      s1_base.gen = s1_gen;
      s1_base.first_err = ST_OK;
    end
  end

  // STAGE 2: DECIDE
  logic                        s2_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rel_event_t               s2_ev;  // message fields are consumed in stage 1
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [ IDX_W-1:0] s2_idx;
  logic                        s2_entry;
  logic                        s2_has_msg;
  logic           [ MSG_W-1:0] s2_msg;
  logic                        s2_match;
  logic                        s2_fenced;
  kh_rel_static_t              s2_sta;
  kh_rel_dyn_t                 s2_dyn;
  logic           [PATH_W-1:0] s2_path;
  logic           [TIME_W-1:0] s2_first_time;
  logic                        s2_wait_expired;
  logic                        s2_deadline_expired;
  logic                        s2_drain_done;
  logic           [TIME_W-1:0] s2_wait_deadline;
  logic           [TIME_W-1:0] s2_drain_deadline;
  logic           [TIME_W-1:0] s2_backoff_deadline;
  logic                        s2_msg_same;
  logic                        s2_msg_newer;
  kh_rel_msg_t                 s2_base;
  logic           [      23:0] s2_fin_plus;
  logic                        s2_eq_final_plus;
  logic                        s2_eq_count_fin;
  logic                        s2_last_try;

  always_ff @(posedge i_clk) begin
    s2_ev <= s1_ev;
    s2_match <= s1_live && (s1_ev.kind == EV_POP || s1_sta.gen == s1_ev.tag.gen);
    s2_fenced <= 32'(s1_sta.vi) < NUM_VI && epoch_r[s1_sta.vi[VIX_W-1:0]] != s1_sta.epoch;
    s2_sta <= s1_sta;
    s2_dyn <= s1_dyn;
    s2_path <= path_rd;
    s2_first_time <= depart_rd;
    s2_wait_expired <= s1_sent && is_late(timeout_base_r - s1_last);
    s2_deadline_expired <= is_late(now_r - s1_dyn.deadline);
    s2_drain_done <= is_late(drain_base_r - s1_last);
    s2_wait_deadline <= (s1_sent ? s1_last : now_r) + TIME_W'(i_cfg.timeout);
    s2_drain_deadline <= s1_last + TIME_W'(i_cfg.drain);
    s2_backoff_deadline <= now_r + backoff_delay(
        i_cfg.backoff_base, i_cfg.backoff_max, s1_dyn.nacks
    );
    s2_msg_same <= s1_rec_valid && s1_rec.gen == s1_gen;
    s2_msg_newer <= !s1_rec_valid || (s1_gen_diff != '0 && !s1_gen_diff[15]);
    s2_base <= s1_base;
    s2_fin_plus <= s1_base.finished + 24'd1;
    s2_eq_final_plus <= s1_base.final_count == s1_base.finished + 24'd1;
    s2_eq_count_fin <= s1_ev.count == s1_base.finished;
    s2_last_try <= 32'(s1_dyn.attempt) + 1 >= ((i_cfg.retry_limit == '0) ? 1 :
                                               32'(i_cfg.retry_limit));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_idx     <= s1_idx;
    s2_entry   <= s1_entry;
    s2_has_msg <= s1_has_msg;
    s2_msg     <= s1_msg;
  end

  // Decision outputs
  kh_rel_dyn_t                d_dyn;
  logic                       d_dyn_we;
  logic                       d_free;
  logic                       d_hold;  // entry stays live and needs a timer
  logic          [TIME_W-1:0] d_deadline;
  logic                       d_resend;
  logic                       d_chan_valid;
  kh_chan_done_t              d_chan;
  logic                       d_rpt_valid;
  kh_path_rpt_t               d_rpt;
  logic                       d_log_valid;
  logic                       d_ack;
  logic                       d_nack;
  logic                       d_stale;
  logic                       d_retransmit;
  logic                       d_timeout;
  logic                       d_exhausted;
  logic                       d_msg_we;
  kh_rel_msg_t                d_rec;
  logic                       d_stop;
  logic                       d_done;
  kh_status_e                 d_status;

  always_comb begin
    logic fin;
    logic fin_now;
    logic fence_free;
    logic stopped;
    logic is_write;
    logic msg_count;
    logic msg_final;
    logic done_now;
    kh_status_e fin_status;
    kh_status_e msg_err;
    kh_status_e code_status;

    d_dyn = s2_dyn;
    d_dyn_we = 1'b0;
    d_free = 1'b0;
    d_hold = 1'b0;
    d_deadline = s2_dyn.deadline;
    d_resend = 1'b0;
    d_chan_valid = 1'b0;
    d_chan = '0;
    d_rpt_valid = 1'b0;
    d_rpt = '0;
    d_log_valid = 1'b0;
    d_ack = 1'b0;
    d_nack = 1'b0;
    d_stale = 1'b0;
    d_retransmit = 1'b0;
    d_timeout = 1'b0;
    d_exhausted = 1'b0;
    d_msg_we = 1'b0;
    d_rec = s2_base;
    d_stop = 1'b0;
    d_done = 1'b0;
    d_status = ST_OK;

    fin = 1'b0;
    fin_now = 1'b0;
    fence_free = 1'b0;
    fin_status = ST_OK;
    msg_count = 1'b0;
    msg_final = 1'b0;
    msg_err = ST_OK;
    done_now = 1'b0;
    stopped = s2_msg_same && s2_base.first_err != ST_OK;
    is_write = s2_sta.owner.kind == OWN_MSG || (s2_sta.owner.kind == OWN_PKT && !s2_sta.mbx);
    code_status = nack_status(s2_ev.code);

    // EVENT
    case (s2_ev.kind)
      EV_ANS: begin
        if (!s2_match) begin
          d_stale = 1'b1;
        end else if (s2_fenced) begin
          d_stale = 1'b1;
          fence_free = 1'b1;
        end else if (s2_dyn.state == ES_DRAIN) begin
          d_stale = 1'b1;
        end else if (!s2_ev.nack) begin
          d_ack = 1'b1;
          d_rpt_valid = 1'b1;
          d_rpt = '{timeout: 1'b0, path: s2_ev.path};
          if (s2_dyn.state == ES_RESEND) begin
            d_dyn.ack_seen = 1'b1;
            d_dyn_we = 1'b1;
          end else begin
            fin = 1'b1;
          end
        end else if (s2_ev.tag.attempt != s2_dyn.attempt || s2_dyn.state != ES_WAIT) begin
          d_stale = 1'b1;
        end else begin
          d_nack = 1'b1;
          if (s2_ev.code == NACK_STALE) begin
            fin = 1'b1;
          end else if (s2_ev.code == NACK_FAULT || s2_ev.code == NACK_FULL ||
                       s2_ev.code == NACK_BUSY) begin
            if (stopped || s2_last_try) begin
              d_exhausted = !stopped;
              fin = 1'b1;
              fin_status = code_status;
            end else begin
              d_dyn.state = ES_BACKOFF;
              d_dyn.deadline = s2_backoff_deadline;
              d_dyn.nacks = (s2_dyn.nacks == 4'hf) ? 4'hf : s2_dyn.nacks + 4'd1;
              d_dyn.status = code_status;
              d_dyn_we = 1'b1;
              d_hold = 1'b1;
              d_deadline = s2_backoff_deadline;
            end
          end else begin
            fin = 1'b1;
            fin_status = ST_PROT;
          end
        end
      end

      EV_POP: begin
        if (s2_fenced) begin
          fence_free = 1'b1;
        end else begin
          case (s2_dyn.state)
            ES_WAIT: begin
              if (!s2_wait_expired) begin
                d_hold = 1'b1;
                d_deadline = s2_wait_deadline;
              end else begin
                d_timeout = 1'b1;
                d_rpt_valid = 1'b1;
                d_rpt = '{timeout: 1'b1, path: s2_path};
                if (stopped || s2_last_try) begin
                  d_exhausted = !stopped;
                  fin = 1'b1;
                  fin_status = ST_TIMEOUT;
                end else begin
                  d_resend = 1'b1;
                end
              end
            end
            ES_BACKOFF: begin
              if (!s2_deadline_expired) begin
                d_hold = 1'b1;
              end else if (stopped) begin
                fin = 1'b1;
                fin_status = s2_dyn.status;
              end else begin
                d_resend = 1'b1;
              end
            end
            ES_DRAIN: begin
              if (!s2_deadline_expired) begin
                d_hold = 1'b1;
              end else begin
                fin_now = 1'b1;
                fin_status = s2_dyn.status;
              end
            end
            default: ;
          endcase
        end
      end

      EV_DEPART: begin
        if (s2_match && s2_dyn.state == ES_RESEND && s2_ev.tag.attempt == s2_dyn.attempt) begin
          if (s2_fenced) begin
            fence_free = 1'b1;
          end else if (s2_ev.expired) begin
            fin_now = 1'b1;
            fin_status = ST_TIMEOUT;
          end else begin
            d_dyn.resent = 1'b1;
            d_dyn.last_depart = s2_ev.time_stamp;
            d_dyn_we = 1'b1;
            if (s2_dyn.ack_seen) begin
              fin = 1'b1;
            end else begin
              d_dyn.state = ES_WAIT;
              d_hold = 1'b1;
              d_deadline = s2_wait_deadline;
            end
          end
        end
      end

      EV_CANCEL: begin
        if (s2_match && s2_dyn.state == ES_RESEND && s2_ev.tag.attempt == s2_dyn.attempt) begin
          if (s2_fenced) begin
            fence_free = 1'b1;
          end else begin
            fin = 1'b1;
            fin_status = s2_dyn.ack_seen ? ST_OK : ST_TIMEOUT;
          end
        end
      end

      EV_CHUNK: begin
        msg_count = 1'b1;
        msg_err   = s2_ev.status;
      end

      EV_FINAL: begin
        msg_final = 1'b1;
      end

      default: ;
    endcase

    // RESEND
    if (d_resend) begin
      d_retransmit = 1'b1;
      d_dyn.state = ES_RESEND;
      d_dyn.attempt = s2_dyn.attempt + 1'b1;
      d_dyn.ack_seen = 1'b0;
      d_dyn_we = 1'b1;
    end

    // FINISH
    // A resent WRITE holds its completion until DRAIN after its last copy left.
    if (fin && is_write && d_dyn.resent && !s2_drain_done) begin
      // The message stops at the failure, the unit is counted when the drain ends
      if (s2_sta.owner.kind == OWN_MSG) begin
        msg_err = fin_status;
      end
      d_dyn.state = ES_DRAIN;
      d_dyn.deadline = s2_drain_deadline;
      d_dyn.status = fin_status;
      d_dyn_we = 1'b1;
      d_hold = 1'b1;
      d_deadline = s2_drain_deadline;
    end else if (fin || fin_now) begin
      d_free = 1'b1;
      d_status = fin_status;
      d_log_valid = fin_status != ST_OK;
      case (s2_sta.owner.kind)
        OWN_PKT: begin
          d_chan_valid = 1'b1;
          d_chan.vi = s2_sta.owner.slot;
          d_chan.chan = s2_sta.owner.number[CHAN_W-1:0];
          d_chan.code = fin_status;
          d_chan.state = (fin_status == ST_OK) ? CH_ACKED :
              (fin_status == ST_TIMEOUT) ? CH_TIMEOUT : CH_NACKED;
        end
        OWN_CHUNK: msg_err = fin_status;
        default: begin
          msg_count = 1'b1;
          msg_err   = fin_status;
        end
      endcase
    end

    if (fence_free) begin
      d_free   = 1'b1;
      d_dyn_we = 1'b0;
      d_hold   = 1'b0;
    end

    // MESSAGE RECORD
    if (s2_has_msg && (msg_count || msg_final || msg_err != ST_OK)) begin
      if ((s2_msg_same && s2_base.done) || (!s2_msg_same && !s2_msg_newer)) begin
        d_stale = 1'b1;
      end else begin
        d_msg_we = 1'b1;
        if (msg_count) begin
          d_rec.finished = s2_fin_plus;
        end
        if (msg_final) begin
          d_rec.final_valid = 1'b1;
          d_rec.final_count = s2_ev.count;
          done_now = s2_eq_count_fin;
        end else if (msg_count) begin
          done_now = s2_base.final_valid && s2_eq_final_plus;
        end
        if (msg_err != ST_OK && s2_base.first_err == ST_OK) begin
          d_rec.first_err = msg_err;
          if (!s2_base.stop_sent && !done_now) begin
            d_rec.stop_sent = 1'b1;
            d_stop = 1'b1;
          end
        end
        if (done_now) begin
          d_rec.done = 1'b1;
          d_done = 1'b1;
        end
      end
    end
  end

  // STAGE 3: WRITE BACK
  logic                        s3_valid;
  logic                        s3_pop;
  logic                        s3_free;
  logic                        s3_hold;
  logic           [TIME_W-1:0] s3_deadline;
  /* verilator lint_off UNUSEDSIGNAL */
  kh_rel_static_t              s3_sta;  // generation and VI only
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        s3_link;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid          <= 1'b0;
      s3_dyn_we         <= 1'b0;
      s3_msg_we         <= 1'b0;
      s3_free           <= 1'b0;
      s3_hold           <= 1'b0;
      s3_pop            <= 1'b0;
      o_resend_valid    <= 1'b0;
      o_chan_done_valid <= 1'b0;
      o_path_rpt_valid  <= 1'b0;
      o_msg_stop_valid  <= 1'b0;
      o_msg_done_valid  <= 1'b0;
      o_log_valid       <= 1'b0;
      o_ctr_ack         <= 1'b0;
      o_ctr_nack        <= 1'b0;
      o_ctr_stale       <= 1'b0;
      o_ctr_retransmit  <= 1'b0;
      o_ctr_timeout     <= 1'b0;
      o_ctr_exhausted   <= 1'b0;
    end else begin
      s3_valid          <= s2_valid;
      s3_dyn_we         <= s2_valid && s2_entry && d_dyn_we && !d_free;
      s3_msg_we         <= s2_valid && d_msg_we;
      s3_free           <= s2_valid && s2_entry && d_free;
      s3_hold           <= s2_valid && s2_entry && d_hold && !d_free;
      s3_pop            <= s2_valid && s2_ev.kind == EV_POP;
      o_resend_valid    <= s2_valid && d_resend;
      o_chan_done_valid <= s2_valid && d_chan_valid;
      o_path_rpt_valid  <= s2_valid && d_rpt_valid;
      o_msg_stop_valid  <= s2_valid && d_stop;
      o_msg_done_valid  <= s2_valid && d_done;
      o_log_valid       <= s2_valid && d_log_valid;
      o_ctr_ack         <= s2_valid && d_ack;
      o_ctr_nack        <= s2_valid && d_nack;
      o_ctr_stale       <= s2_valid && d_stale;
      o_ctr_retransmit  <= s2_valid && d_retransmit;
      o_ctr_timeout     <= s2_valid && d_timeout;
      o_ctr_exhausted   <= s2_valid && d_exhausted;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_idx <= s2_idx;
    s3_dyn <= d_dyn;
    s3_msg <= s2_msg;
    s3_rec <= d_rec;
    s3_deadline <= d_deadline;
    s3_sta <= s2_sta;
    o_resend <= '{
        owner: s2_sta.owner,
        tag: '{attempt: d_dyn.attempt, gen: s2_sta.gen, index: TAG_INDEX_W'(s2_idx)},
        avoid_path: s2_path,
        first_time: s2_first_time
    };
    o_chan_done <= d_chan;
    o_path_rpt <= d_rpt;
    o_msg_stop <= '{slot: 8'(s2_msg), gen: s2_base.gen};
    o_msg_done <= '{slot: 8'(s2_msg), gen: s2_base.gen, status: d_rec.first_err};
    o_log <= '{
        kind: LOG_PKT_FAILED,
        vi: s2_sta.vi,
        node: (s2_ev.kind == EV_ANS) ? s2_ev.node : '0,
        tag: {s2_dyn.attempt, s2_sta.gen, TAG_INDEX_W'(s2_idx)},
        code: d_status
    };
  end

  // A popped entry is out of its list, so it is relinked whenever it still needs a timer.
  assign s3_link = s3_hold && (s3_pop || !linked_r[s3_idx]);
  assign o_pipe_link_valid = s3_link;
  assign o_pipe_link_index = s3_idx;
  assign o_pipe_link_deadline = s3_deadline;
  assign o_free_valid = s3_free;
  assign o_free = '{index: TAG_INDEX_W'(s3_idx), gen: s3_sta.gen + 1'b1};

  // ENTRY FLOP UPDATES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r   <= '0;
      linked_r <= '0;
    end else begin
      if (pop_drop) begin
        linked_r[i_pop_index] <= 1'b0;
      end
      if (s3_valid && s3_pop && !s3_link) begin
        linked_r[s3_idx] <= 1'b0;
      end
      if (s3_link) begin
        linked_r[s3_idx] <= 1'b1;
      end
      if (alloc_link) begin
        linked_r[alloc_idx] <= 1'b1;
      end
      if (s3_free) begin
        live_r[s3_idx] <= 1'b0;
      end
      if (alloc) begin
        live_r[alloc_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_dyn_we) begin
      fresh_r[s3_idx] <= 1'b0;
    end
    if (alloc) begin
      fresh_r[alloc_idx]    <= 1'b1;
      departed_r[alloc_idx] <= 1'b0;
      has_msg_r[alloc_idx]  <= i_launch.owner.kind != OWN_PKT && 32'(i_launch.owner.slot) < NUM_MSG;
      msg_slot_r[alloc_idx] <= i_launch.owner.slot[MSG_W-1:0];
    end
    if (dep_blind) begin
      departed_r[tag_idx(i_depart.tag)] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '0;
    end else if (s3_msg_we) begin
      rec_valid_r[s3_msg] <= 1'b1;
    end
  end

  // TEARDOWN
  // Entries keep the VI epoch of their allocation, so a teardown fences them all by
  // flipping one bit. Only one teardown runs at a time, so one bit is enough.
  logic             td_active_r;
  logic [VIX_W-1:0] td_vi_r;
  logic [VIX_W-1:0] free_vi;
  logic             free_vi_ok;
  logic             count_up;
  logic             count_down;
  logic [CNT_W-1:0] count_up_value;
  logic [CNT_W-1:0] count_down_value;

  assign free_vi = s3_sta.vi[VIX_W-1:0];
  assign free_vi_ok = 32'(s3_sta.vi) < NUM_VI;
  assign count_up = alloc && alloc_vi_ok && !(s3_free && free_vi_ok && free_vi == alloc_vi);
  assign count_down = s3_free && free_vi_ok && !(alloc && alloc_vi_ok && free_vi == alloc_vi);
  assign count_up_value = live_count_r[alloc_vi] + 1'b1;
  assign count_down_value = live_count_r[free_vi] - 1'b1;
  assign o_td_busy = td_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_active_r <= 1'b0;
      td_vi_r     <= '0;
      epoch_r     <= '0;
      for (int vi = 0; vi < NUM_VI; vi++) begin
        live_count_r[vi] <= '0;
      end
    end else begin
      if (i_teardown.valid && 32'(i_teardown.vi) < NUM_VI) begin
        td_active_r <= 1'b1;
        td_vi_r <= i_teardown.vi[VIX_W-1:0];
        epoch_r[i_teardown.vi[VIX_W-1:0]] <= !epoch_r[i_teardown.vi[VIX_W-1:0]];
      end else if (live_count_r[td_vi_r] == '0) begin
        td_active_r <= 1'b0;
      end
      if (count_up) begin
        live_count_r[alloc_vi] <= count_up_value;
      end
      if (count_down) begin
        live_count_r[free_vi] <= count_down_value;
      end
    end
  end

  // ASSERTIONS
  a_ans_never_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ans_valid |-> ans_in_ready);
  a_depart_never_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dep_queue |-> dep_in_ready);
  a_resend_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resend_out_r <= RESEND_CNT_W'(RESEND_LIMIT));
  a_resend_back_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resend_back && !o_resend_valid |-> resend_out_r != '0);
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !live_r[alloc_idx]);
  a_alloc_first_attempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> i_launch.tag.attempt == '0);
  a_alloc_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid |-> 32'(i_launch.tag.index) < NUM_TRACK);
  a_free_was_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_free |-> live_r[s3_idx]);
  a_no_alloc_while_in_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> !(s3_valid && s3_free && s3_idx == alloc_idx));
  a_live_linked_or_resending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_dyn_we && s3_dyn.state == ES_RESEND |-> !s3_hold);
  a_single_link_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_link && alloc_link |-> s3_idx != alloc_idx);
  a_count_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_down |-> live_count_r[free_vi] != '0);
  a_issue_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        ans_take,
        dep_take,
        o_pkt_cancel_ready,
        o_tx_cancel_ready,
        o_chunk_done_ready,
        o_final_ready,
        issue && sel == SRC_POP
      }
  ));
  a_msg_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msg_done_valid |-> !s3_rec.done || s3_msg_we);
  a_finished_not_past_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_msg_we && s3_rec.final_valid |-> s3_rec.finished <= s3_rec.final_count);

endmodule
