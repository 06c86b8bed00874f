// Receive copy of the per-VI enable, PDID and ASID, kept by snooping context writes.
module kh_rx_ctx
  import kh_pkg::*;
  import kh_rx_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input logic i_clk,
    input logic i_rst_n,
    // Only context-line writes and the teardown's VI are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input kh_rb_req_t i_rb_req,
    input kh_teardown_t i_teardown,
    /* verilator lint_on UNUSEDSIGNAL */
    // VC0 head intake, read at the head flit and copied per slot
    output logic o_head_hold,  // RAM read port taken, no head now
    input logic i_head_take,
    input logic [VI_W-1:0] i_head_vi,
    input logic [RX_SLOT_W-1:0] i_head_slot,
    // VC0 decision, from the slot copy as it stands now
    input logic [RX_SLOT_W-1:0] i_dec_slot,
    input logic [VI_W-1:0] i_dec_vi,
    output logic o_dec_enable,  // cleared by a teardown of this cycle
    output logic [PDID_W-1:0] o_dec_pdid,
    output logic [ASID_W-1:0] o_dec_asid,
    // VC1 decision read, cleared by a teardown pulse of this cycle
    input logic [RX_NUM_SLOT-1:0][VI_W-1:0] i_vc1_slot_vi,  // VC1 slot heads, stable once taken
    input logic [RX_SLOT_W-1:0] i_vc1_dec_slot,
    input logic [VI_W-1:0] i_vc1_vi,
    output logic o_vc1_enable,
    // Read chunk open, cleared by a teardown pulse of this cycle
    input logic [VI_W-1:0] i_open_vi,
    output logic o_open_enable,
    // ECC report of the context RAM
    output logic o_ecc_corrected,
    output logic o_ecc_uncorrectable,
    output logic [VI_W-1:0] o_ecc_vi,
    output logic o_ecc_disable  // the VI was enabled, tear it down
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);
  localparam int unsigned WORD_W = PDID_W + ASID_W;
  localparam int unsigned WORD_BYTES = WORD_W / 8;

  // CTX_CTRL bytes: ENABLE in byte 0, PDID in bytes 2..3, ASID in bytes 4..5
  localparam int unsigned ENABLE_BYTE = 0;
  localparam int unsigned PDID_BYTE = 2;

  typedef struct packed {
    logic [ASID_W-1:0] asid;
    logic [PDID_W-1:0] pdid;
  } word_t;

  typedef struct packed {
    logic                  valid;
    logic [VI_IDX_W-1:0]   vi;
    word_t                 data;
    logic [WORD_BYTES-1:0] strb;
  } update_t;

  function automatic word_t merge(input word_t old, input word_t data,
                                  input logic [WORD_BYTES-1:0] strb);
    word_t out;
    for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
      out[byte_index*8+:8] = strb[byte_index] ? data[byte_index*8+:8] : old[byte_index*8+:8];
    end
    return out;
  endfunction

  // ====================================================================
  // CONTEXT WRITE
  // ====================================================================
  // A write with PDID or ASID bytes is registered, reads the RAM in the next
  // cycle and is merged and written in the cycle after. The read cycle holds
  // off VC0 heads, so the port is never shared.
  update_t live;
  update_t pend_r;
  update_t merge_r;
  logic    live_valid;

  assign live_valid = i_rb_req.valid && i_rb_req.write && i_rb_req.region == RB_CONTEXT
      && 32'(i_rb_req.vi) < NUM_VI;

  assign live.valid = live_valid && live.strb != '0;
  assign live.vi = VI_IDX_W'(i_rb_req.vi);
  assign live.data = i_rb_req.wdata[PDID_BYTE*8+:WORD_W];
  assign live.strb = i_rb_req.wstrb[PDID_BYTE+:WORD_BYTES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r.valid  <= 1'b0;
      merge_r.valid <= 1'b0;
    end else begin
      pend_r.valid  <= live.valid;
      merge_r.valid <= pend_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_r.vi    <= live.vi;
    pend_r.data  <= live.data;
    pend_r.strb  <= live.strb;
    merge_r.vi   <= pend_r.vi;
    merge_r.data <= pend_r.data;
    merge_r.strb <= pend_r.strb;
  end

  assign o_head_hold = pend_r.valid;

  // ====================================================================
  // RAM
  // ====================================================================
  // A word written in the previous cycle is not yet in a read issued then,
  // so the last write is kept for both readers.
  logic  [  NUM_VI-1:0] written_r;
  logic                 last_valid_r;
  logic  [VI_IDX_W-1:0] last_vi_r;
  word_t                last_word_r;
  logic                 ram_rd_en;
  logic  [VI_IDX_W-1:0] ram_rd_addr;
  logic                 ram_wr_en;
  word_t                ram_wr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 ram_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t                ram_rd_data;
  logic                 ram_corrected;
  logic                 ram_uncorrectable;

  assign ram_rd_en   = pend_r.valid || (i_head_take && 32'(i_head_vi) < NUM_VI);
  assign ram_rd_addr = pend_r.valid ? pend_r.vi : VI_IDX_W'(i_head_vi);

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (WORD_W),
      .OUT_REG(1'b0)
  ) u_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (ram_wr_en),
      .i_wr_addr          (merge_r.vi),
      .i_wr_data          (ram_wr_data),
      .i_rd_en            (ram_rd_en),
      .i_rd_addr          (ram_rd_addr),
      .o_rd_valid         (ram_rd_valid),
      .o_rd_data          (ram_rd_data),
      .o_err_corrected    (ram_corrected),
      .o_err_uncorrectable(ram_uncorrectable)
  );

  // Word as committed up to the previous cycle, for the VI read then
  function automatic word_t committed(input logic [VI_IDX_W-1:0] vi, input logic last_valid,
                                      input logic [VI_IDX_W-1:0] last_vi, input word_t last_word,
                                      input logic written, input word_t ram_word);
    word_t word;
    if (last_valid && last_vi == vi) begin
      word = last_word;
    end else begin
      word = written ? ram_word : '0;
    end
    return word;
  endfunction

  logic  merge_from_ram;
  word_t merge_base;

  assign merge_from_ram = merge_r.valid && written_r[merge_r.vi]
      && !(last_valid_r && last_vi_r == merge_r.vi);
  // An uncorrectable word is merged into zeros, as the master copy is
  assign merge_base = (merge_from_ram && ram_uncorrectable) ? '0 : committed(
      merge_r.vi, last_valid_r, last_vi_r, last_word_r, written_r[merge_r.vi], ram_rd_data
  );
  assign ram_wr_en = merge_r.valid;
  assign ram_wr_data = merge(merge_base, merge_r.data, merge_r.strb);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r    <= '0;
      last_valid_r <= 1'b0;
    end else begin
      last_valid_r <= merge_r.valid;
      if (merge_r.valid) begin
        written_r[merge_r.vi] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    last_vi_r   <= merge_r.vi;
    last_word_r <= ram_wr_data;
  end

  // ====================================================================
  // SLOT COPIES
  // ====================================================================
  // The copy is taken in the cycle after the head from the RAM word, with the
  // writes that were not yet in it merged on top. Later context writes to the
  // VI update it byte by byte, so a decision sees every write before its cycle.
  logic                    head_r;
  logic  [  RX_SLOT_W-1:0] head_slot_r;
  logic  [   VI_IDX_W-1:0] head_vi_r;
  logic  [   VI_IDX_W-1:0] slot_vi_r                                             [RX_NUM_SLOT];
  word_t                   slot_word_r                                           [RX_NUM_SLOT];
  logic  [RX_NUM_SLOT-1:0] slot_bad_r;  // context word uncorrectable at the head
  logic                    head_from_ram;
  word_t                   head_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= 1'b0;
    end else begin
      head_r <= i_head_take && 32'(i_head_vi) < NUM_VI;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_head_take) begin
      head_slot_r <= i_head_slot;
      head_vi_r   <= VI_IDX_W'(i_head_vi);
    end
  end

  assign head_from_ram = head_r && written_r[head_vi_r] && !(last_valid_r && last_vi_r == head_vi_r);

  always_comb begin
    head_word = committed(head_vi_r, last_valid_r, last_vi_r, last_word_r, written_r[head_vi_r],
                          ram_rd_data);
    if (pend_r.valid && pend_r.vi == head_vi_r) begin
      head_word = merge(head_word, pend_r.data, pend_r.strb);
    end
    if (live.valid && live.vi == head_vi_r) begin
      head_word = merge(head_word, live.data, live.strb);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_head_take) begin
      slot_vi_r[i_head_slot] <= VI_IDX_W'(i_head_vi);
    end
    for (int slot = 0; slot < RX_NUM_SLOT; slot++) begin
      if (head_r && head_slot_r == RX_SLOT_W'(slot)) begin
        slot_word_r[slot] <= head_word;
      end else if (live.valid && slot_vi_r[slot] == live.vi) begin
        slot_word_r[slot] <= merge(slot_word_r[slot], live.data, live.strb);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_bad_r <= '0;
    end else if (head_r) begin
      slot_bad_r[head_slot_r] <= head_from_ram && ram_uncorrectable;
    end
  end

  assign o_dec_pdid = slot_word_r[i_dec_slot].pdid;
  assign o_dec_asid = slot_word_r[i_dec_slot].asid;

  // ====================================================================
  // ENABLE
  // ====================================================================
  logic [NUM_VI-1:0] enable_r;
  logic              ecc_kill;

  assign ecc_kill = o_ecc_uncorrectable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
    end else begin
      if (live_valid && i_rb_req.wstrb[ENABLE_BYTE]) begin
        enable_r[live.vi] <= i_rb_req.wdata[ENABLE_BYTE*8];
      end
      // Teardown and a bad context word win over a context write of the same cycle
      if (i_teardown.valid && 32'(i_teardown.vi) < NUM_VI) begin
        enable_r[VI_IDX_W'(i_teardown.vi)] <= 1'b0;
      end
      if (ecc_kill) begin
        enable_r[VI_IDX_W'(o_ecc_vi)] <= 1'b0;
      end
    end
  end

  function automatic logic enabled(input logic [NUM_VI-1:0] enable, input logic [VI_W-1:0] vi,
                                   input logic td_valid, input logic [VI_W-1:0] td_vi);
    return enable[VI_IDX_W'(vi)] && 32'(vi) < NUM_VI && !(td_valid && td_vi == vi);
  endfunction

  assign o_dec_enable = enabled(
      enable_r, i_dec_vi, i_teardown.valid, i_teardown.vi
  ) && !slot_bad_r[i_dec_slot];
  // The VC1 decision takes ENABLE from a bit per VC1 slot, picked a cycle ahead from the
  // vector with that cycle's updates applied, because the 256-way select of the decision's VI
  // was the slowest path into the write engine at the large build. A decision comes two or more
  // cycles after its head, so the slot's VI has been stable for a cycle.
  logic [RX_NUM_SLOT-1:0] vc1_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vc1_enable_r <= '0;
    end else begin
      for (int slot = 0; slot < RX_NUM_SLOT; slot++) begin
        logic [VI_IDX_W-1:0] index;
        index = VI_IDX_W'(i_vc1_slot_vi[slot]);
        vc1_enable_r[slot] <= enable_r[index];
        if (live_valid && i_rb_req.wstrb[ENABLE_BYTE] && live.vi == index) begin
          vc1_enable_r[slot] <= i_rb_req.wdata[ENABLE_BYTE*8];
        end
        if (i_teardown.valid && 32'(i_teardown.vi) < NUM_VI
            && VI_IDX_W'(i_teardown.vi) == index) begin
          vc1_enable_r[slot] <= 1'b0;
        end
        if (ecc_kill && VI_IDX_W'(o_ecc_vi) == index) begin
          vc1_enable_r[slot] <= 1'b0;
        end
      end
    end
  end

  assign o_vc1_enable = vc1_enable_r[i_vc1_dec_slot] && 32'(i_vc1_vi) < NUM_VI
      && !(i_teardown.valid && i_teardown.vi == i_vc1_vi);
  assign o_open_enable = enabled(enable_r, i_open_vi, i_teardown.valid, i_teardown.vi);

  // ====================================================================
  // ECC REPORT
  // ====================================================================
  // Only reads of written words count, and a head read only while its VI is
  // enabled, so a VI already disabled by an error is not reported again. The
  // head read and the merge read never fall in one cycle.
  logic ecc_check;

  assign ecc_check = (head_from_ram && enable_r[head_vi_r]) || merge_from_ram;
  assign o_ecc_corrected = ecc_check && ram_corrected;
  assign o_ecc_uncorrectable = ecc_check && ram_uncorrectable;
  assign o_ecc_vi = VI_W'(merge_r.valid ? merge_r.vi : head_vi_r);
  assign o_ecc_disable = enable_r[merge_r.valid?merge_r.vi : head_vi_r];

  // ====================================================================
  // ASSERTIONS
  // ====================================================================
  a_teardown_disables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_teardown.valid && 32'(i_teardown.vi) < NUM_VI |=> !enable_r[VI_IDX_W'($past(
      i_teardown.vi
  ))]);
  for (genvar slot = 0; slot < RX_NUM_SLOT; slot++) begin : g_vc1_enable_check
    a_vc1_enable_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
        i_vc1_slot_vi[slot]
    ) |-> vc1_enable_r[slot] == enable_r[VI_IDX_W'(i_vc1_slot_vi[slot])]);
  end
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pend_r.valid && i_head_take));
  a_head_not_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(head_r && merge_r.valid));
  a_ecc_disables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ecc_uncorrectable |=> !enable_r[VI_IDX_W'($past(
      o_ecc_vi
  ))]);

endmodule
