// Doorbells, descriptor ring pointers, VI pick and descriptor fetch.
module kh_tx_db
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    parameter int NUM_VI  = LARGE_NUM_VI,
    parameter int NUM_MSG = LARGE_NUM_MSG
) (
    input logic i_clk,
    input logic i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input kh_rb_req_t i_rb_req,  // priv, chan and line are not needed here
    output kh_rb_rsp_t o_rb_rsp,
    input kh_teardown_t i_teardown,  // the cause does not change the fetch side
    input logic [VI_W-1:0] i_td_vi,
    output logic o_td_busy,
    output logic [NUM_VI-1:0] o_enable,
    input logic [$clog2(NUM_MSG+1)-1:0] i_free_count,

    // ASID lookup for served jobs, answered one cycle after the accept
    input  logic              i_look_valid,
    output logic              o_look_ready,
    input  logic [  VI_W-1:0] i_look_vi,
    output logic              o_look_done,
    output logic [ASID_W-1:0] o_look_asid,
    output logic              o_look_bad,

    output logic                     o_rsv_valid,
    output logic          [VI_W-1:0] o_rsv_vi,
    input  logic                     i_rsv_ready,
    output logic                     o_dr_valid,
    input  logic                     i_dr_ready,
    output kh_mem_req_t              o_dr,
    input  logic                     i_dr_r_valid,
    input  kh_mem_rbeat_t            i_r,           // the fault code counts as a flag only
    // verilator lint_on UNUSEDSIGNAL

    output logic           o_fetch_valid,
    input  logic           i_fetch_ready,
    output kh_tx_fetched_t o_fetch,

    output kh_ecc_rpt_t o_ecc
);

  localparam int VI_IDX_W = $clog2(NUM_VI);
  localparam int SLOTS = 4;  // descriptor reads in flight
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int BASE_W = VA_W - 6;

  typedef struct packed {
    logic [PDID_W-1:0] pdid;
    logic [ASID_W-1:0] asid;
    logic [BASE_W-1:0] base;  // descriptor ring base, 64-byte lines
    logic [4:0]        log2;
  } ctx_word_t;

  typedef struct packed {
    logic [31:0] tail;
    logic [31:0] head;
  } ptr_word_t;

  typedef enum logic [2:0] {
    OP_RB_READ = 3'd0,
    OP_RB_TAIL = 3'd1,
    OP_RB_CTX  = 3'd2,
    OP_LOOK    = 3'd3,
    OP_FETCH   = 3'd4
  } op_e;

  // PER-VI FLOPS
  logic [NUM_VI-1:0] enable_r;
  logic [NUM_VI-1:0] pending_r;  // DB_TAIL written since the fetch last found the ring empty
  logic [NUM_VI-1:0] written_r;  // both RAM words written since reset
  logic              td_hit;

  assign td_hit = i_teardown.valid && 32'(i_teardown.vi) < NUM_VI;

  // STAGE 0: ONE OPERATION PER CYCLE
  // Register beats cannot wait, so they take the RAM read ports first, then job lookups,
  // then fetch picks.
  logic                s0_rb;
  logic                s0_rb_doorbell;
  logic                s0_look;
  logic                s0_fetch;
  logic                s0_valid;
  op_e                 s0_op;
  logic [VI_IDX_W-1:0] s0_vi;

  logic                pick_valid;
  logic [VI_IDX_W-1:0] pick_vi;
  logic                pick_accept;
  logic                fetch_idle;

  assign s0_rb_doorbell = i_rb_req.region == RB_DOORBELL;
  assign s0_rb = i_rb_req.valid && 32'(i_rb_req.vi) < NUM_VI &&
      (s0_rb_doorbell || (i_rb_req.region == RB_CONTEXT && i_rb_req.write));
  assign s0_look = !s0_rb && i_look_valid;
  assign pick_accept = !s0_rb && !s0_look && pick_valid && pending_r[pick_vi] &&
      enable_r[pick_vi] && fetch_idle;
  assign s0_fetch = pick_accept;
  assign s0_valid = s0_rb || s0_look || s0_fetch;
  assign o_look_ready = s0_look;

  always_comb begin
    s0_op = OP_FETCH;
    s0_vi = pick_vi;
    if (s0_rb) begin
      s0_vi = VI_IDX_W'(i_rb_req.vi);
      if (!s0_rb_doorbell) s0_op = OP_RB_CTX;
      else if (i_rb_req.write) s0_op = OP_RB_TAIL;
      else s0_op = OP_RB_READ;
    end else if (s0_look) begin
      s0_op = OP_LOOK;
      s0_vi = VI_IDX_W'(i_look_vi);
    end
  end

  kh_prio_enc2 #(
      .N    (NUM_VI),
      .GROUP(16)
  ) u_pick (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (pending_r & enable_r),
      .i_accept(pick_accept),
      .o_valid (pick_valid),
      .o_index (pick_vi)
  );

  // RAMS
  logic                     ctx_rd_en;
  logic                     ptr_rd_en;
  logic                     ctx_wr_en;
  logic                     ptr_wr_en;
  ctx_word_t                ctx_wr_data;
  ptr_word_t                ptr_wr_data;
  ctx_word_t                ctx_rd_data;
  ptr_word_t                ptr_rd_data;
  // verilator lint_off UNUSEDSIGNAL
  logic                     ctx_rd_valid;  // every read is paired with its stage 1 op
  logic                     ptr_rd_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic                     ctx_corrected;
  logic                     ctx_uncorrectable;
  logic                     ptr_corrected;
  logic                     ptr_uncorrectable;
  logic                     s1_valid_r;
  op_e                      s1_op_r;
  logic      [VI_IDX_W-1:0] s1_vi_r;

  assign ctx_rd_en = s0_valid && s0_op != OP_RB_READ;
  assign ptr_rd_en = s0_valid && s0_op != OP_RB_CTX && s0_op != OP_LOOK;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W ($bits(ctx_word_t)),
      .OUT_REG(1'b0)
  ) u_ctx_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (ctx_wr_en),
      .i_wr_addr          (s1_vi_r),
      .i_wr_data          (ctx_wr_data),
      .i_rd_en            (ctx_rd_en),
      .i_rd_addr          (s0_vi),
      .o_rd_valid         (ctx_rd_valid),
      .o_rd_data          (ctx_rd_data),
      .o_err_corrected    (ctx_corrected),
      .o_err_uncorrectable(ctx_uncorrectable)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W ($bits(ptr_word_t)),
      .OUT_REG(1'b0)
  ) u_ptr_ram (
      .i_clk              (i_clk),
      .i_wr_en            (ptr_wr_en),
      .i_rst_n            (i_rst_n),
      .i_wr_addr          (s1_vi_r),
      .i_wr_data          (ptr_wr_data),
      .i_rd_en            (ptr_rd_en),
      .i_rd_addr          (s0_vi),
      .o_rd_valid         (ptr_rd_valid),
      .o_rd_data          (ptr_rd_data),
      .o_err_corrected    (ptr_corrected),
      .o_err_uncorrectable(ptr_uncorrectable)
  );

  // STAGE 1: MERGE, DECIDE AND WRITE BACK
  logic      [        47:0] s1_word0_r;  // DB_TAIL, or ENABLE, PDID and ASID
  logic      [         5:0] s1_strb0_r;
  logic      [        47:0] s1_base_r;
  logic      [         5:0] s1_base_strb_r;
  logic      [         4:0] s1_log2_r;
  logic                     s1_log2_strb_r;
  logic                     fwd_ctx_r;  // last cycle wrote this word
  logic                     fwd_ptr_r;
  logic      [VI_IDX_W-1:0] fwd_vi_r;
  ctx_word_t                fwd_ctx_data_r;
  ptr_word_t                fwd_ptr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_op_r        <= s0_op;
    s1_vi_r        <= s0_vi;
    s1_word0_r     <= i_rb_req.wdata[47:0];
    s1_strb0_r     <= i_rb_req.wstrb[5:0];
    s1_base_r      <= i_rb_req.wdata[111:64];
    s1_base_strb_r <= i_rb_req.wstrb[13:8];
    s1_log2_r      <= i_rb_req.wdata[132:128];
    s1_log2_strb_r <= i_rb_req.wstrb[16];
  end

  // A RAM read in the cycle of a write returns the old word, so the write of the previous
  // cycle is forwarded. Older writes are already in the RAM.
  logic      s1_written;
  logic      s1_enabled;
  logic      s1_rb;
  logic      ctx_hit;
  logic      ptr_hit;
  logic      ctx_used;
  logic      ptr_used;
  logic      ctx_bad;
  logic      ptr_bad;
  logic      ctx_fixed;
  logic      ptr_fixed;
  ctx_word_t ctx_cur;
  ptr_word_t ptr_cur;

  always_comb begin
    s1_written = written_r[s1_vi_r];
    // The teardown pulse disables the VI in its own cycle
    s1_enabled = enable_r[s1_vi_r] && !(td_hit && i_teardown.vi == VI_W'(s1_vi_r));
    s1_rb = s1_op_r == OP_RB_READ || s1_op_r == OP_RB_TAIL || s1_op_r == OP_RB_CTX;
    ctx_hit = fwd_ctx_r && fwd_vi_r == s1_vi_r;
    ptr_hit = fwd_ptr_r && fwd_vi_r == s1_vi_r;
    // A datapath event of a VI disabled meanwhile does not use the word and reports nothing
    ctx_used = s1_valid_r && s1_op_r != OP_RB_READ && s1_written && !ctx_hit &&
        (s1_rb || s1_enabled);
    ptr_used = s1_valid_r && s1_op_r != OP_RB_CTX && s1_op_r != OP_LOOK && s1_written &&
        !ptr_hit && (s1_rb || s1_enabled);
    ctx_bad = ctx_used && ctx_uncorrectable;
    ptr_bad = ptr_used && ptr_uncorrectable;
    ctx_fixed = ctx_used && ctx_corrected;
    ptr_fixed = ptr_used && ptr_corrected;
    ctx_cur = !s1_written ? '0 : ctx_hit ? fwd_ctx_data_r : ctx_rd_data;
    ptr_cur = !s1_written ? '0 : ptr_hit ? fwd_ptr_data_r : ptr_rd_data;
  end

  // Doorbell register
  // The pointer word holds the fetch pointer. DB_HEAD as software sees it stays behind it by the
  // descriptor slots of the VI not yet retired. Reads can land out of order across IDs, and
  // slots retire in fetch order, so DB_HEAD passes a descriptor only once it and every earlier
  // one are held.
  logic            s1_rb_read;
  logic            s1_rb_tail;
  logic [    31:0] tail_new;
  logic [    32:0] ring_size;
  logic [    32:0] ring_left;
  logic [SLOT_W:0] s1_slots_busy;
  logic [    31:0] head_seen;
  logic            tail_err;
  logic            tail_commit;

  assign s1_rb_read = s1_valid_r && s1_op_r == OP_RB_READ;
  assign s1_rb_tail = s1_valid_r && s1_op_r == OP_RB_TAIL;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      tail_new[8*b+:8] = s1_strb0_r[b] ? s1_word0_r[8*b+:8] : ptr_cur.tail[8*b+:8];
    end
    ring_size = 33'(1) << ctx_cur.log2;
    ring_left = ring_size - 33'(s1_slots_busy);
    head_seen = ptr_cur.head - 32'(s1_slots_busy);
    // TAIL - DB_HEAD over the ring, also a TAIL behind a descriptor still being fetched
    tail_err = {1'b0, tail_new - ptr_cur.head} > ring_left || ring_size < 33'(s1_slots_busy);
    tail_commit = s1_rb_tail && |s1_strb0_r[3:0] && !tail_err && !ctx_bad && !ptr_bad;
  end

  // Context line
  logic                 s1_ctx_write;
  logic                 enable_rise;
  // verilator lint_off UNUSEDSIGNAL
  logic      [VA_W-1:0] base_merged;  // bits 5:0 fall below the line
  // verilator lint_on UNUSEDSIGNAL
  ctx_word_t            ctx_merged;

  assign s1_ctx_write = s1_valid_r && s1_op_r == OP_RB_CTX;
  assign enable_rise  = s1_ctx_write && s1_strb0_r[0] && s1_word0_r[0] && !enable_r[s1_vi_r];

  always_comb begin
    // A partial write over an uncorrectable word merges into zeros
    ctx_merged  = ctx_bad ? '0 : ctx_cur;
    base_merged = {ctx_merged.base, 6'd0};
    for (int b = 0; b < 2; b++) begin
      if (s1_strb0_r[2+b]) ctx_merged.pdid[8*b+:8] = s1_word0_r[16+8*b+:8];
      if (s1_strb0_r[4+b]) ctx_merged.asid[8*b+:8] = s1_word0_r[32+8*b+:8];
    end
    for (int b = 0; b < 6; b++) begin
      if (s1_base_strb_r[b]) base_merged[8*b+:8] = s1_base_r[8*b+:8];
    end
    ctx_merged.base = base_merged[VA_W-1:6];
    if (s1_log2_strb_r) ctx_merged.log2 = s1_log2_r;
  end

  // Fetch
  logic s1_fetch;
  logic ring_empty;
  logic rsv_done;

  assign s1_fetch = s1_valid_r && s1_op_r == OP_FETCH;
  assign ring_empty = ptr_cur.head == ptr_cur.tail;
  assign o_rsv_valid = s1_fetch && s1_enabled && !ring_empty && !ctx_bad && !ptr_bad;
  assign o_rsv_vi = VI_W'(s1_vi_r);
  assign rsv_done = o_rsv_valid && i_rsv_ready;

  // Lookup
  assign o_look_done = s1_valid_r && s1_op_r == OP_LOOK;
  assign o_look_asid = ctx_cur.asid;
  assign o_look_bad = ctx_bad;

  // Write back. An unwritten VI gets both words whole on its first write.
  always_comb begin
    ctx_wr_en   = s1_ctx_write || (tail_commit && !s1_written);
    ctx_wr_data = s1_ctx_write ? ctx_merged : '0;
    ptr_wr_en   = (s1_ctx_write && (enable_rise || !s1_written)) || tail_commit || rsv_done;
    ptr_wr_data = '0;
    if (tail_commit) ptr_wr_data = '{tail: tail_new, head: ptr_cur.head};
    if (rsv_done) ptr_wr_data = '{tail: ptr_cur.tail, head: ptr_cur.head + 1'b1};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_ctx_r <= 1'b0;
      fwd_ptr_r <= 1'b0;
    end else begin
      fwd_ctx_r <= ctx_wr_en;
      fwd_ptr_r <= ptr_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    fwd_vi_r       <= s1_vi_r;
    fwd_ctx_data_r <= ctx_wr_data;
    fwd_ptr_data_r <= ptr_wr_data;
  end

  // Register answer
  logic        rsp_err_r;
  logic [63:0] rsp_tail_r;
  logic [63:0] rsp_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_err_r  <= 1'b0;
      rsp_tail_r <= '0;
      rsp_head_r <= '0;
    end else begin
      rsp_err_r  <= s1_rb_tail && |s1_strb0_r[3:0] && tail_err && !ctx_bad && !ptr_bad;
      rsp_tail_r <= '0;
      rsp_head_r <= '0;
      if (s1_rb_read && !ptr_bad) begin
        rsp_tail_r <= {32'd0, ptr_cur.tail};
        rsp_head_r <= {32'd0, head_seen};
      end
    end
  end

  assign o_rb_rsp.err   = rsp_err_r;
  assign o_rb_rsp.rdata = {384'd0, rsp_head_r, rsp_tail_r};

  // PER-VI FLOP UPDATES
  // The pick clears the pending bit and the fetch sets it again while the ring still holds
  // descriptors. A DB_TAIL commit in the pick cycle sets it, so the set is written last.
  logic vi_bad;
  logic more_left;

  assign vi_bad = (ctx_bad || ptr_bad) && s1_enabled && !s1_ctx_write;
  assign more_left = rsv_done ? ptr_cur.head + 1'b1 != ptr_cur.tail : !ring_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= '0;
      pending_r <= '0;
      written_r <= '0;
    end else begin
      if (ctx_wr_en || ptr_wr_en) written_r[s1_vi_r] <= 1'b1;
      if (pick_accept) pending_r[pick_vi] <= 1'b0;
      if (enable_rise) pending_r[s1_vi_r] <= 1'b0;
      if (s1_fetch && s1_enabled && !ctx_bad && !ptr_bad && more_left) pending_r[s1_vi_r] <= 1'b1;
      if (tail_commit) pending_r[s1_vi_r] <= 1'b1;
      if (s1_ctx_write && s1_strb0_r[0]) enable_r[s1_vi_r] <= s1_word0_r[0];
      if (vi_bad) enable_r[s1_vi_r] <= 1'b0;
      if (td_hit) enable_r[VI_IDX_W'(i_teardown.vi)] <= 1'b0;
    end
  end

  assign o_enable = enable_r;

  // ECC REPORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc <= '0;
    end else begin
      o_ecc.corrected   <= ECC_CNT_W'(ctx_fixed) + ECC_CNT_W'(ptr_fixed);
      o_ecc.uncorrected <= ECC_CNT_W'(ctx_bad) + ECC_CNT_W'(ptr_bad);
      o_ecc.ram         <= ctx_bad || ptr_bad ? ECC_RAM_TX_CTX : 8'd0;
      o_ecc.index       <= ctx_bad || ptr_bad ? ECC_INDEX_W'(s1_vi_r) : '0;
      o_ecc.disable_vi  <= vi_bad;
    end
  end

  // DESCRIPTOR READ REQUEST
  logic                                      dr_load_r;
  logic                                      dr_valid_r;
  kh_mem_req_t                               dr_r;
  logic           [BASE_W-1:0]               dr_base_r;
  logic           [      31:0]               dr_line_r;
  logic           [ASID_W-1:0]               dr_asid_r;
  logic           [SLOT_W-1:0]               dr_slot_r;

  // Descriptor slots, retired in fetch order
  logic           [ SLOTS-1:0]               slot_busy_r;
  logic           [ SLOTS-1:0]               slot_landed_r;
  logic           [ SLOTS-1:0][VI_IDX_W-1:0] slot_vi_r;
  kh_tx_fetched_t                            slot_r        [SLOTS];
  logic           [SLOT_W-1:0]               alloc_ptr_r;
  logic           [SLOT_W-1:0]               retire_ptr_r;
  logic           [  SLOT_W:0]               slot_count_r;
  logic                                      slot_alloc;
  logic                                      slot_retire;

  // A pick needs a free slot and a free message entry for every slot in use
  assign fetch_idle = !(s1_valid_r && s1_op_r == OP_FETCH) && !dr_load_r && !dr_valid_r &&
      slot_count_r < (SLOT_W + 1)'(SLOTS) && 32'(i_free_count) > 32'(slot_count_r);
  assign slot_alloc = rsv_done;
  assign o_dr_valid = dr_valid_r;
  assign o_dr = dr_r;

  // The ring address is added one cycle after the decode to keep the RAM path short
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dr_load_r  <= 1'b0;
      dr_valid_r <= 1'b0;
    end else begin
      dr_load_r <= rsv_done;
      if (dr_load_r) begin
        dr_valid_r <= 1'b1;
      end else if (i_dr_ready) begin
        dr_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsv_done) begin
      dr_base_r <= ctx_cur.base;
      dr_line_r <= ptr_cur.head & ~(32'hFFFF_FFFF << ctx_cur.log2);
      dr_asid_r <= ctx_cur.asid;
      dr_slot_r <= alloc_ptr_r;
    end
    if (dr_load_r) begin
      dr_r.addr <= {dr_base_r + BASE_W'(dr_line_r), 6'd0};
      dr_r.len  <= 8'd0;
      dr_r.asid <= dr_asid_r;
      dr_r.tag  <= MEM_CLIENT_TAG_W'(dr_slot_r);
    end
  end

  // Slot bookkeeping
  logic [SLOT_W-1:0] land_slot;

  always_comb begin
    s1_slots_busy = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      s1_slots_busy += (SLOT_W + 1)'(slot_busy_r[slot] && slot_vi_r[slot] == s1_vi_r);
    end
  end

  assign land_slot = SLOT_W'(i_r.tag);
  assign o_fetch_valid = slot_busy_r[retire_ptr_r] && slot_landed_r[retire_ptr_r] &&
      enable_r[slot_vi_r[retire_ptr_r]];
  assign o_fetch = slot_r[retire_ptr_r];
  // A slot of a VI torn down meanwhile is dropped without a record
  assign slot_retire = slot_busy_r[retire_ptr_r] && slot_landed_r[retire_ptr_r] &&
      (i_fetch_ready || !enable_r[slot_vi_r[retire_ptr_r]]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r   <= '0;
      slot_landed_r <= '0;
      alloc_ptr_r   <= '0;
      retire_ptr_r  <= '0;
      slot_count_r  <= '0;
    end else begin
      if (slot_alloc) begin
        slot_busy_r[alloc_ptr_r]   <= 1'b1;
        slot_landed_r[alloc_ptr_r] <= 1'b0;
        alloc_ptr_r                <= alloc_ptr_r + 1'b1;
      end
      if (i_dr_r_valid) begin
        slot_landed_r[land_slot] <= 1'b1;
      end
      if (slot_retire) begin
        slot_busy_r[retire_ptr_r] <= 1'b0;
        retire_ptr_r              <= retire_ptr_r + 1'b1;
      end
      slot_count_r <= slot_count_r + (SLOT_W + 1)'(slot_alloc) - (SLOT_W + 1)'(slot_retire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_alloc) begin
      slot_vi_r[alloc_ptr_r]    <= s1_vi_r;
      slot_r[alloc_ptr_r].vi    <= VI_W'(s1_vi_r);
      slot_r[alloc_ptr_r].pdid  <= ctx_cur.pdid;
      slot_r[alloc_ptr_r].asid  <= ctx_cur.asid;
      slot_r[alloc_ptr_r].index <= ptr_cur.head;
    end
    if (i_dr_r_valid) begin
      slot_r[land_slot].fault     <= i_r.fault != MFLT_NONE;
      slot_r[land_slot].opcode    <= i_r.data[7:0];
      slot_r[land_slot].len       <= i_r.data[63:32];
      slot_r[land_slot].local_va  <= i_r.data[64+:VA_W];
      slot_r[land_slot].remote_va <= i_r.data[128+:VA_W];
      slot_r[land_slot].node      <= i_r.data[192+:NODE_W];
      slot_r[land_slot].remote_vi <= i_r.data[208+:VI_W];
      slot_r[land_slot].cookie    <= i_r.data[256+:64];
    end
  end

  // TEARDOWN
  always_comb begin
    o_td_busy = s1_fetch && VI_W'(s1_vi_r) == i_td_vi;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_busy_r[slot] && VI_W'(slot_vi_r[slot]) == i_td_vi) o_td_busy = 1'b1;
    end
  end

  // ASSERTIONS
  a_dr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dr_valid && !i_dr_ready |=> o_dr_valid && $stable(
      o_dr
  ));
  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(slot_count_r) <= SLOTS);
  a_land_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dr_r_valid |-> slot_busy_r[land_slot]);
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tail_commit && rsv_done));
  a_fetch_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_done |-> s1_written);
  a_dr_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dr_load_r |-> !dr_valid_r);
  // Enabling zeroes the pointer word, so no slot of the VI may still count against it
  a_enable_no_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_rise |-> s1_slots_busy == '0);

endmodule
