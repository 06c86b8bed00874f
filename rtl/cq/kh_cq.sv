// Completion queue unit: record writes, ordered tail publication, page-fault retries and teardown drain.
module kh_cq
  import kh_pkg::*;
  import kh_cq_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  kh_rb_req_t                 i_rb_req,
    output kh_rb_rsp_t                 o_rb_rsp,
    // Only NODE_ID, BACKOFF_BASE and RETRY_LIMIT matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [TIME_W-1:0] i_time,
    input  kh_teardown_t               i_teardown,
    output logic                       o_td_busy,
    output kh_ctr_vec_t                o_ctr,
    output logic                       o_log_valid,
    input  logic                       i_log_ready,
    output kh_log_rec_t                o_log,
    output logic                       o_log_lost,
    // Slot reservation from kh_tx
    input  logic                       i_rsv_valid,
    input  logic          [  VI_W-1:0] i_rsv_vi,
    output logic                       o_rsv_ready,
    // Records from kh_tx
    input  logic                       i_rec_valid,
    output logic                       o_rec_ready,
    input  kh_cq_rec_t                 i_rec,
    // Record writes to kh_axi_m
    output logic                       o_aw_valid,
    input  logic                       i_aw_ready,
    output kh_mem_req_t                o_aw,
    output logic                       o_aw_full,
    output logic                       o_w_valid,
    input  logic                       i_w_ready,
    output kh_mem_wbeat_t              o_w,
    input  logic                       i_b_valid,
    input  kh_mem_bresp_t              i_b,

    // ECC REPORT
    output kh_ecc_rpt_t o_ecc
);

  localparam int unsigned NUM_ENTRY = CQ_NUM_ENTRY;
  localparam int unsigned ENTRY_W = CQ_ENTRY_W;
  localparam int unsigned COUNT_W = $clog2(NUM_ENTRY + 1);
  localparam int unsigned WRITE_W = $bits(kh_cq_write_t);
  localparam int unsigned RETRY_W = $bits(kh_cq_retry_t);
  localparam int unsigned LOG_W = $bits(kh_log_rec_t);
  localparam int unsigned LOG_DEPTH = 4;
  localparam logic [STRB_W-1:0] LOW_HALF = {{(STRB_W / 2) {1'b0}}, {(STRB_W / 2) {1'b1}}};

  function automatic logic [NUM_ENTRY-1:0] lowest(input logic [NUM_ENTRY-1:0] request);
    return request & (~request + 1'b1);
  endfunction

  function automatic logic [ENTRY_W-1:0] encode(input logic [NUM_ENTRY-1:0] onehot);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int entry = 0; entry < NUM_ENTRY; entry++) begin
      if (onehot[entry]) begin
        index = index | ENTRY_W'(entry);
      end
    end
    return index;
  endfunction

  // ENTRY TABLE
  logic [NUM_ENTRY-1:0] valid_r;
  logic [NUM_ENTRY-1:0] pending_r;  // waits for AW and W
  logic [NUM_ENTRY-1:0] inflight_r;  // waits for B
  logic [NUM_ENTRY-1:0] done_r;  // written, or failed and logged
  logic [NUM_ENTRY-1:0] older_r[NUM_ENTRY];  // unpublished older records of the same VI
  logic [VI_W-1:0] vi_r[NUM_ENTRY];
  logic [31:0] index_r[NUM_ENTRY];
  logic [3:0] tries_r[NUM_ENTRY];
  logic [COUNT_W-1:0] used_r;

  // Sub-block wires
  logic ctx_enable;
  logic ctx_block;
  logic ctx_keep;
  logic [ASID_W-1:0] ctx_asid;
  logic [CQ_BASE_W-1:0] ctx_base;
  logic [4:0] ctx_log2;
  logic [31:0] ctx_index;
  logic publish_block;
  logic publish_valid;
  logic [VI_W-1:0] publish_vi;
  logic [31:0] publish_record;

  // RECORD INTAKE
  // Room is counted for the records in the lookup and address stages too, so every
  // accepted record finds a free entry.
  logic rec_take;
  logic rec_torn;
  logic rec_keep;
  logic s1_valid_r;
  kh_cq_rec_t s1_rec_r;
  logic s2_valid_r;
  kh_cq_rec_t s2_rec_r;
  logic [31:0] s2_index_r;
  logic [ASID_W-1:0] s2_asid_r;
  logic [CQ_BASE_W-1:0] s2_base_r;
  logic [4:0] s2_log2_r;

  assign o_rec_ready = i_rst_n && !ctx_block
      && (32'(used_r) + 32'(s1_valid_r) + 32'(s2_valid_r) < NUM_ENTRY);
  assign rec_take = i_rec_valid && o_rec_ready;
  assign rec_torn = i_teardown.valid && i_teardown.vi == i_rec.vi;
  assign rec_keep = rec_take && ctx_enable && !rec_torn;

  // LOOKUP STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= rec_keep;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_keep) begin
      s1_rec_r <= i_rec;
    end
  end

  // ADDRESS STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= ctx_keep;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctx_keep) begin
      s2_rec_r   <= s1_rec_r;
      s2_index_r <= ctx_index;
      s2_asid_r  <= ctx_asid;
      s2_base_r  <= ctx_base;
      s2_log2_r  <= ctx_log2;
    end
  end

  kh_cq_write_t s2_write;

  always_comb begin
    logic [CQ_MAX_LOG2-1:0] slot;
    // At the largest size the shifted one falls off and the mask is all ones
    slot = s2_index_r[CQ_MAX_LOG2-1:0] & ((CQ_MAX_LOG2'(1) << s2_log2_r) - CQ_MAX_LOG2'(1));
    s2_write.cookie = s2_rec_r.cookie;
    s2_write.desc_index = s2_rec_r.desc_index;
    s2_write.opcode = s2_rec_r.opcode;
    s2_write.status = s2_rec_r.status;
    // Phase is 1 on even passes of the ring
    s2_write.phase = !s2_index_r[s2_log2_r];
    s2_write.len = s2_rec_r.len;
    s2_write.addr = s2_base_r + CQ_BASE_W'(slot);
    s2_write.asid = s2_asid_r;
  end

  // ALLOCATION
  logic [NUM_ENTRY-1:0] alloc_onehot;
  logic [NUM_ENTRY-1:0] alloc_same_vi;
  logic [  ENTRY_W-1:0] alloc_index;

  assign alloc_onehot = s2_valid_r ? lowest(~valid_r) : '0;
  assign alloc_index  = encode(lowest(~valid_r));

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRY; entry++) begin
      alloc_same_vi[entry] = valid_r[entry] && vi_r[entry] == s2_rec_r.vi;
    end
  end

  // ISSUE
  logic                 issue_valid;
  // One-hot grant is not needed beside the index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_ENTRY-1:0] issue_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  ENTRY_W-1:0] issue_index;
  logic                 out_valid_r;
  logic [  ENTRY_W-1:0] out_entry_r;
  logic                 aw_done_r;
  logic                 w_done_r;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 out_free;
  logic                 load;
  logic [NUM_ENTRY-1:0] load_onehot;

  kh_rr_arb #(
      .N(NUM_ENTRY)
  ) u_issue_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (pending_r),
      .i_accept     (load),
      .o_grant      (issue_grant),
      .o_grant_index(issue_index),
      .o_valid      (issue_valid)
  );

  assign aw_fire = o_aw_valid && i_aw_ready;
  assign w_fire = o_w_valid && i_w_ready;
  assign out_free = !out_valid_r || ((aw_done_r || aw_fire) && (w_done_r || w_fire));
  assign load = issue_valid && out_free;
  assign load_onehot = load ? (NUM_ENTRY'(1) << issue_index) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_entry_r <= '0;
      aw_done_r   <= 1'b0;
      w_done_r    <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= load;
      out_entry_r <= issue_index;
      aw_done_r   <= 1'b0;
      w_done_r    <= 1'b0;
    end else begin
      aw_done_r <= aw_done_r || aw_fire;
      w_done_r  <= w_done_r || w_fire;
    end
  end

  // RECORD STORE
  // Read only on a load, so the W beat stays stable while it waits.
  logic         [WRITE_W-1:0] store_data;
  kh_cq_write_t               out_write;

  kh_ram_1r1w #(
      .DEPTH(NUM_ENTRY),
      .WIDTH(WRITE_W)
  ) u_store (
      .i_clk    (i_clk),
      .i_wr_en  (s2_valid_r),
      .i_wr_addr(alloc_index),
      .i_wr_data(s2_write),
      .i_rd_en  (load),
      .i_rd_addr(issue_index),
      .o_rd_data(store_data)
  );

  assign out_write  = kh_cq_write_t'(store_data);

  // WRITE OUT
  // The record goes in both halves of the beat, so only the strobes follow the address.
  assign o_aw_valid = i_rst_n && out_valid_r && !aw_done_r;
  assign o_w_valid  = i_rst_n && out_valid_r && !w_done_r;
  assign o_aw_full  = 1'b0;

  always_comb begin
    o_aw = '0;
    o_aw.addr = {out_write.addr[CQ_BASE_W-1:1], 6'b0};
    o_aw.len = '0;
    o_aw.asid = out_write.asid;
    o_aw.tag = MEM_CLIENT_TAG_W'(out_entry_r);
    o_w.data = {2{cq_image(out_write)}};
    o_w.strb = out_write.addr[0] ? ~LOW_HALF : LOW_HALF;
    o_w.last = 1'b1;
  end

  // WRITE RESPONSES
  logic [ENTRY_W-1:0] b_entry;
  logic [NUM_ENTRY-1:0] b_onehot;
  logic b_ok;
  logic [3:0] b_tries;
  logic [3:0] retry_limit;
  logic b_retry;
  logic b_fail;
  logic [NUM_ENTRY-1:0] finish_onehot;

  assign b_entry = ENTRY_W'(i_b.tag);
  assign b_onehot = i_b_valid ? (NUM_ENTRY'(1) << b_entry) : '0;
  assign b_ok = i_b_valid && i_b.fault == MFLT_NONE;
  assign b_tries = tries_r[b_entry] + 4'd1;
  // A limit of zero allows the first attempt only
  assign retry_limit = (i_cfg.retry_limit == '0) ? 4'd1 : i_cfg.retry_limit;
  assign b_retry = i_b_valid && i_b.fault == MFLT_PAGE && b_tries < retry_limit;
  assign b_fail = i_b_valid && !b_ok && !b_retry;
  assign finish_onehot = (b_ok || b_fail) ? b_onehot : '0;

  // RETRY QUEUE
  // The backoff is the same for every record, so the due times leave in queue order.
  kh_cq_retry_t                 retry_push_data;
  logic                         retry_in_ready;
  logic                         retry_valid;
  logic         [  RETRY_W-1:0] retry_head_data;
  kh_cq_retry_t                 retry_head;
  logic                         retry_due;
  logic         [NUM_ENTRY-1:0] retry_onehot;
  // Queue fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [  COUNT_W-1:0] retry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign retry_push_data.entry = b_entry;
  assign retry_push_data.due = i_time + TIME_W'(i_cfg.backoff_base);
  assign retry_head = kh_cq_retry_t'(retry_head_data);
  assign retry_due = retry_valid && !(($signed(i_time - retry_head.due)) < 0);
  assign retry_onehot = retry_due ? (NUM_ENTRY'(1) << retry_head.entry) : '0;

  kh_fifo #(
      .WIDTH(RETRY_W),
      .DEPTH(NUM_ENTRY)
  ) u_retry_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(b_retry),
      .o_ready(retry_in_ready),
      .i_data (retry_push_data),
      .o_valid(retry_valid),
      .i_ready(retry_due),
      .o_data (retry_head_data),
      .o_count(retry_count)
  );

  // PUBLICATION
  // The oldest unpublished record of a VI moves CQ_TAIL once it is written or has failed.
  logic [NUM_ENTRY-1:0] publish_ready;
  logic [NUM_ENTRY-1:0] publish_onehot;
  logic [  ENTRY_W-1:0] publish_index;

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRY; entry++) begin
      publish_ready[entry] = valid_r[entry] && done_r[entry] && older_r[entry] == '0
          && !publish_block;
    end
  end

  assign publish_onehot = lowest(publish_ready);
  assign publish_index = encode(publish_onehot);
  assign publish_valid = publish_onehot != '0;
  assign publish_vi = vi_r[publish_index];
  assign publish_record = index_r[publish_index];

  // TABLE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      pending_r  <= '0;
      inflight_r <= '0;
      done_r     <= '0;
      used_r     <= '0;
      for (int entry = 0; entry < NUM_ENTRY; entry++) begin
        older_r[entry] <= '0;
        tries_r[entry] <= '0;
      end
    end else begin
      valid_r <= (valid_r & ~publish_onehot) | alloc_onehot;
      pending_r <= (pending_r & ~load_onehot) | alloc_onehot | retry_onehot;
      inflight_r <= (inflight_r & ~b_onehot) | load_onehot;
      done_r <= (done_r & ~alloc_onehot) | finish_onehot;
      used_r <= used_r + COUNT_W'(s2_valid_r) - COUNT_W'(publish_valid);
      for (int entry = 0; entry < NUM_ENTRY; entry++) begin
        older_r[entry] <= older_r[entry] & ~publish_onehot;
        if (alloc_onehot[entry]) begin
          older_r[entry] <= alloc_same_vi & ~publish_onehot;
          tries_r[entry] <= '0;
        end else if (b_onehot[entry]) begin
          tries_r[entry] <= b_tries;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < NUM_ENTRY; entry++) begin
      if (alloc_onehot[entry]) begin
        vi_r[entry]    <= s2_rec_r.vi;
        index_r[entry] <= s2_index_r;
      end
    end
  end

  // TEARDOWN
  logic                 teardown_active_r;
  logic [     VI_W-1:0] teardown_vi_r;
  logic [NUM_ENTRY-1:0] teardown_entries;
  logic                 vi_busy;

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRY; entry++) begin
      teardown_entries[entry] = valid_r[entry] && vi_r[entry] == teardown_vi_r;
    end
  end

  assign vi_busy = teardown_entries != '0 || (s1_valid_r && s1_rec_r.vi == teardown_vi_r)
      || (s2_valid_r && s2_rec_r.vi == teardown_vi_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      teardown_active_r <= 1'b0;
      teardown_vi_r <= '0;
    end else if (i_teardown.valid) begin
      teardown_active_r <= 1'b1;
      teardown_vi_r <= i_teardown.vi;
    end else if (!vi_busy) begin
      teardown_active_r <= 1'b0;
    end
  end

  assign o_td_busy = teardown_active_r && vi_busy;

  // ERROR LOG
  kh_log_rec_t                           log_push_data;
  logic                                  log_in_ready;
  logic        [              LOG_W-1:0] log_pop_data;
  logic                                  log_valid;
  // Log fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(LOG_DEPTH+1)-1:0] log_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    log_push_data.kind = LOG_MSG_FAILED;
    log_push_data.vi   = vi_r[b_entry];
    log_push_data.node = i_cfg.node_id;
    log_push_data.tag  = index_r[b_entry];
    log_push_data.code = 8'(i_b.fault);
  end

  kh_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(LOG_DEPTH)
  ) u_log_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(b_fail),
      .o_ready(log_in_ready),
      .i_data (log_push_data),
      .o_valid(log_valid),
      .i_ready(i_log_ready && i_rst_n),
      .o_data (log_pop_data),
      .o_count(log_count)
  );

  assign o_log_valid = i_rst_n && log_valid;
  assign o_log = kh_log_rec_t'(log_pop_data);

  // COUNTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctr <= '0;
      o_log_lost <= 1'b0;
    end else begin
      o_ctr <= '0;
      o_ctr[CTR_RDMA_DONE] <= b_ok;
      o_log_lost <= b_fail && !log_in_ready;
    end
  end

  // SUB-BLOCKS
  kh_cq_ctx #(
      .NUM_VI(NUM_VI)
  ) u_ctx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rb_req       (i_rb_req),
      .o_rb_rsp       (o_rb_rsp),
      .i_teardown     (i_teardown),
      .i_rsv_valid    (i_rsv_valid),
      .i_rsv_vi       (i_rsv_vi),
      .o_rsv_ready    (o_rsv_ready),
      .o_rec_block    (ctx_block),
      .i_rec_vi       (i_rec.vi),
      .o_rec_enable   (ctx_enable),
      .i_rec_take     (rec_keep),
      .o_rec_keep     (ctx_keep),
      .o_rec_asid     (ctx_asid),
      .o_rec_base     (ctx_base),
      .o_rec_log2     (ctx_log2),
      .o_rec_index    (ctx_index),
      .o_publish_block(publish_block),
      .i_publish_valid(publish_valid),
      .i_publish_vi   (publish_vi),
      .i_publish_index(publish_record),
      .o_ecc          (o_ecc)
  );

  // ASSERTIONS
  a_rec_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rec_ready && !o_aw_valid && !o_w_valid &&
      !o_log_valid);
  a_alloc_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> !(&valid_r));
  a_used_matches_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r == COUNT_W'($countones(valid_r)));
  a_b_matches_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> 32'(i_b.tag) < NUM_ENTRY && valid_r[b_entry] && inflight_r[b_entry] &&
      !(out_valid_r && out_entry_r == b_entry));
  a_retry_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_retry |-> retry_in_ready);
  a_issue_only_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pending_r & ~valid_r) == '0 && (pending_r & inflight_r) == '0 && (done_r & pending_r) == '0);
  a_publish_only_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (publish_onehot & (inflight_r | pending_r)) == '0);
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));
  a_one_strobe_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_valid |-> o_w.strb == LOW_HALF || o_w.strb == ~LOW_HALF);

endmodule
