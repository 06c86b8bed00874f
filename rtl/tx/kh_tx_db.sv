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
    input kh_teardown_t i_teardown,
    input logic [VI_W-1:0] i_td_vi,
    output logic o_td_busy,
    output logic [NUM_VI-1:0] o_enable,
    output logic [NUM_VI-1:0][ASID_W-1:0] o_asid,
    input logic [$clog2(NUM_MSG+1)-1:0] i_free_count,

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
    output kh_tx_fetched_t o_fetch
);

  localparam int VI_IDX_W = $clog2(NUM_VI);
  localparam int SLOTS = 4;  // descriptor reads in flight
  localparam int SLOT_W = $clog2(SLOTS);

  // CONTEXT COPY AND RING POINTERS
  logic [  NUM_VI-1:0]             enable_r;
  logic [  NUM_VI-1:0][PDID_W-1:0] pdid_r;
  logic [  NUM_VI-1:0][ASID_W-1:0] asid_r;
  logic [  NUM_VI-1:0][  VA_W-1:0] base_r;  // descriptor ring base
  logic [  NUM_VI-1:0][       4:0] log2_r;
  logic [  NUM_VI-1:0][      31:0] tail_r;
  logic [  NUM_VI-1:0][      31:0] head_r;

  // Register bus pipeline
  logic                            rb_valid_r;
  logic                            rb_write_r;
  logic                            rb_doorbell_r;
  logic [VI_IDX_W-1:0]             rb_vi_r;
  logic [        31:0]             rb_tail_data_r;
  logic [         3:0]             rb_tail_strb_r;
  logic                            rsp_err_r;
  logic [        63:0]             rsp_tail_r;
  logic [        63:0]             rsp_head_r;

  logic [        31:0]             rb_tail_new;
  logic [        32:0]             rb_ring_size;
  logic                            rb_tail_err;
  logic                            rb_tail_commit;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      rb_tail_new[8*b+:8] = rb_tail_strb_r[b] ? rb_tail_data_r[8*b+:8] : tail_r[rb_vi_r][8*b+:8];
    end
    rb_ring_size = 33'(1) << log2_r[rb_vi_r];
    rb_tail_err = {1'b0, rb_tail_new - head_r[rb_vi_r]} > rb_ring_size;
    rb_tail_commit = rb_valid_r && rb_write_r && rb_doorbell_r && |rb_tail_strb_r && !rb_tail_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_valid_r <= 1'b0;
      rsp_err_r  <= 1'b0;
      rsp_tail_r <= '0;
      rsp_head_r <= '0;
    end else begin
      rb_valid_r <= i_rb_req.valid && (i_rb_req.region == RB_DOORBELL || i_rb_req.region == RB_CONTEXT);
      rsp_err_r <= rb_valid_r && rb_write_r && rb_doorbell_r && |rb_tail_strb_r && rb_tail_err;
      rsp_tail_r <= '0;
      rsp_head_r <= '0;
      if (rb_valid_r && !rb_write_r && rb_doorbell_r) begin
        rsp_tail_r <= {32'd0, tail_r[rb_vi_r]};
        rsp_head_r <= {32'd0, head_r[rb_vi_r]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rb_write_r     <= i_rb_req.write;
    rb_doorbell_r  <= i_rb_req.region == RB_DOORBELL;
    rb_vi_r        <= VI_IDX_W'(i_rb_req.vi);
    rb_tail_data_r <= i_rb_req.wdata[31:0];
    rb_tail_strb_r <= i_rb_req.wstrb[3:0];
  end

  assign o_rb_rsp.err   = rsp_err_r;
  assign o_rb_rsp.rdata = {384'd0, rsp_head_r, rsp_tail_r};

  // Context snoop, one request cycle ahead of the doorbell stage
  logic ctx_write;
  logic [VI_IDX_W-1:0] ctx_vi;
  logic enable_rise;

  assign ctx_write = i_rb_req.valid && i_rb_req.write && i_rb_req.region == RB_CONTEXT &&
      32'(i_rb_req.vi) < NUM_VI;
  assign ctx_vi = VI_IDX_W'(i_rb_req.vi);
  assign enable_rise = ctx_write && i_rb_req.wstrb[0] && i_rb_req.wdata[0] && !enable_r[ctx_vi];

  // FETCH PICK
  logic [  NUM_VI-1:0] pending;
  logic                pick_valid;
  logic [VI_IDX_W-1:0] pick_vi;
  logic                pick_accept;

  always_comb begin
    for (int vi = 0; vi < NUM_VI; vi++) begin
      pending[vi] = enable_r[vi] && tail_r[vi] != head_r[vi];
    end
  end

  kh_prio_enc2 #(
      .N    (NUM_VI),
      .GROUP(16)
  ) u_pick (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (pending),
      .i_accept(pick_accept),
      .o_valid (pick_valid),
      .o_index (pick_vi)
  );

  // Descriptor slots, retired in fetch order
  logic           [   SLOTS-1:0]               slot_busy_r;
  logic           [   SLOTS-1:0]               slot_landed_r;
  logic           [   SLOTS-1:0][VI_IDX_W-1:0] slot_vi_r;
  kh_tx_fetched_t                              slot_r        [SLOTS];
  logic           [  SLOT_W-1:0]               alloc_ptr_r;
  logic           [  SLOT_W-1:0]               retire_ptr_r;
  logic           [    SLOT_W:0]               slot_count_r;

  // Reservation and read request stages
  logic                                        rsv_valid_r;
  logic           [VI_IDX_W-1:0]               rsv_vi_r;
  logic                                        dr_valid_r;
  kh_mem_req_t                                 dr_r;
  logic                                        rsv_done;
  logic                                        slot_alloc;
  logic                                        slot_retire;

  // A pick needs a free slot and a free message entry for every slot in use
  assign pick_accept = pick_valid && pending[pick_vi] && !rsv_valid_r && !dr_valid_r &&
      slot_count_r < (SLOT_W + 1)'(SLOTS) &&
      32'(i_free_count) > 32'(slot_count_r);

  assign o_rsv_valid = rsv_valid_r;
  assign o_rsv_vi = VI_W'(rsv_vi_r);
  assign rsv_done = rsv_valid_r && i_rsv_ready && enable_r[rsv_vi_r] &&
      tail_r[rsv_vi_r] != head_r[rsv_vi_r];
  assign slot_alloc = rsv_done;

  assign o_dr_valid = dr_valid_r;
  assign o_dr = dr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_valid_r <= 1'b0;
      dr_valid_r  <= 1'b0;
    end else begin
      rsv_valid_r <= pick_accept;
      if (rsv_done) begin
        dr_valid_r <= 1'b1;
      end else if (i_dr_ready) begin
        dr_valid_r <= 1'b0;
      end
    end
  end

  logic [VA_W-1:0] desc_addr;
  logic [31:0] ring_mask;

  always_comb begin
    ring_mask = ~(32'hFFFF_FFFF << log2_r[rsv_vi_r]);
    desc_addr = {base_r[rsv_vi_r][VA_W-1:6], 6'd0} + VA_W'({head_r[rsv_vi_r] & ring_mask, 6'd0});
  end

  always_ff @(posedge i_clk) begin
    if (pick_accept) begin
      rsv_vi_r <= pick_vi;
    end
    if (rsv_done) begin
      dr_r.addr <= desc_addr;
      dr_r.len  <= 8'd0;
      dr_r.asid <= asid_r[rsv_vi_r];
      dr_r.tag  <= MEM_CLIENT_TAG_W'(alloc_ptr_r);
    end
  end

  // Slot bookkeeping
  logic [SLOT_W-1:0] land_slot;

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
      slot_vi_r[alloc_ptr_r]    <= rsv_vi_r;
      slot_r[alloc_ptr_r].vi    <= VI_W'(rsv_vi_r);
      slot_r[alloc_ptr_r].pdid  <= pdid_r[rsv_vi_r];
      slot_r[alloc_ptr_r].asid  <= asid_r[rsv_vi_r];
      slot_r[alloc_ptr_r].index <= head_r[rsv_vi_r];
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

  // CONTEXT AND POINTER REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      tail_r   <= '0;
      head_r   <= '0;
    end else begin
      if (rb_tail_commit) begin
        tail_r[rb_vi_r] <= rb_tail_new;
      end
      if (rsv_done) begin
        head_r[rsv_vi_r] <= head_r[rsv_vi_r] + 1'b1;
      end
      if (ctx_write && i_rb_req.wstrb[0]) begin
        enable_r[ctx_vi] <= i_rb_req.wdata[0];
      end
      if (enable_rise) begin
        tail_r[ctx_vi] <= '0;
        head_r[ctx_vi] <= '0;
      end
      if (i_teardown.valid && 32'(i_teardown.vi) < NUM_VI) begin
        enable_r[VI_IDX_W'(i_teardown.vi)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctx_write) begin
      for (int b = 0; b < 2; b++) begin
        if (i_rb_req.wstrb[2+b]) pdid_r[ctx_vi][8*b+:8] <= i_rb_req.wdata[16+8*b+:8];
        if (i_rb_req.wstrb[4+b]) asid_r[ctx_vi][8*b+:8] <= i_rb_req.wdata[32+8*b+:8];
      end
      for (int b = 0; b < 6; b++) begin
        if (i_rb_req.wstrb[8+b]) begin
          base_r[ctx_vi][8*b+:8] <= i_rb_req.wdata[64+8*b+:8];
        end
      end
      if (i_rb_req.wstrb[16]) log2_r[ctx_vi] <= i_rb_req.wdata[128+:5];
    end
  end

  assign o_enable = enable_r;
  assign o_asid   = asid_r;

  // TEARDOWN
  always_comb begin
    o_td_busy = rsv_valid_r && VI_W'(rsv_vi_r) == i_td_vi;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_busy_r[slot] && VI_W'(slot_vi_r[slot]) == i_td_vi) o_td_busy = 1'b1;
    end
  end

  // ASSERTIONS
  a_rsv_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dr_valid && !i_dr_ready |=> o_dr_valid && $stable(
      o_dr
  ));
  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(slot_count_r) <= SLOTS);
  a_land_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dr_r_valid |-> slot_busy_r[land_slot]);

endmodule
