// Read table of locally initiated read chunks: offers, opens, completion bitmaps and closes.
module kh_rx_rtab
  import kh_pkg::*;
  import kh_rx_pkg::*;
#(
    parameter int unsigned NUM_RCHUNK = LARGE_NUM_RCHUNK,
    localparam int unsigned IDX_W = $clog2(NUM_RCHUNK)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic            [    TIME_W-1:0] i_time,
    input  logic            [    TIME_W-1:0] i_read_timeout,
    input  kh_teardown_t                     i_teardown,
    output logic                             o_td_busy,
    // Free entries offered to kh_tx
    output logic                             o_chunk_valid,
    input  logic                             i_chunk_ready,
    output kh_chunk_offer_t                  o_chunk,
    // kh_tx opens an offered entry
    input  logic                             i_open_valid,
    output logic                             o_open_ready,
    input  kh_chunk_open_t                   i_open,
    input  logic                             i_open_enable,        // VI enabled, not torn down now
    // READ_RESP head check, asked at the head and answered one cycle later
    input  logic                             i_look_valid,
    input  logic            [          31:0] i_look_tag,
    input  logic            [      VA_W-1:0] i_look_va,
    input  logic            [  RX_LEN_W-1:0] i_look_len,
    output logic                             o_look_match,
    output logic            [      VI_W-1:0] o_look_vi,
    output logic            [    ASID_W-1:0] o_look_asid,
    output kh_rx_cover_t                     o_look_cover,
    // Decision of a READ_RESP or READ_ERR
    input  logic            [          31:0] i_dec_tag,
    output logic                             o_dec_open,
    output logic            [NUM_RCHUNK-1:0] o_live,               // open now
    input  logic                             i_accept,             // READ_RESP taken for writing
    input  logic                             i_err_valid,          // READ_ERR for an open chunk
    input  kh_status_e                       i_err_status,
    // READ_RESP with every B response in
    input  logic                             i_wdone_valid,
    input  logic                             i_wdone_ok,
    input  kh_rx_cover_t                     i_wdone_cover,
    // Failed READ_REQ from kh_rel, taken every cycle
    input  logic                             i_abort_valid,
    input  kh_chunk_abort_t                  i_abort,
    // Closed chunks to kh_rel
    output logic                             o_chunk_done_valid,
    input  logic                             i_chunk_done_ready,
    output kh_msg_done_t                     o_chunk_done,
    // ECC report of the chunk RAM
    output logic                             o_ecc_corrected,
    output logic                             o_ecc_uncorrectable,
    output logic            [     IDX_W-1:0] o_ecc_index
);

  localparam int unsigned LEFT_W = $clog2(RX_NUM_ENTRY + 1);
  localparam int unsigned NUM_BLOCK = 1 << BLOCK_W;
  localparam int unsigned HI_W = VA_W - CHUNK_OFS_W;

  // Chunk fields read only by the head check
  typedef struct packed {
    logic [ASID_W-1:0]      asid;
    logic [HI_W-1:0]        va_hi;
    logic [CHUNK_OFS_W-1:0] start;
    logic [CHUNK_OFS_W:0]   stop;   // start plus length
  } chunk_word_t;

  typedef enum logic [1:0] {
    RT_FREE,
    RT_OFFERED,  // in the offer register or held by kh_tx
    RT_OPEN,
    RT_CLOSING   // status known, waiting for writes and the done port
  } rt_state_e;

  function automatic logic [IDX_W-1:0] lowest(input logic [NUM_RCHUNK-1:0] bits);
    logic [IDX_W-1:0] index;
    index = '0;
    for (int entry = NUM_RCHUNK - 1; entry >= 0; entry--) begin
      if (bits[entry]) begin
        index = IDX_W'(entry);
      end
    end
    return index;
  endfunction

  function automatic logic tag_in_table(input logic [RTAG_INDEX_W-1:0] index);
    return 32'(index) < NUM_RCHUNK;
  endfunction

  // The sum wraps for a whole 64 KiB chunk, which still gives block 63
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BLOCK_W-1:0] last_block(input logic [CHUNK_OFS_W-1:0] start,
                                                    input logic [RX_LEN_W-1:0] len);
    logic [CHUNK_OFS_W-1:0] last;
    last = start + CHUNK_OFS_W'(len) - 1'b1;
    return last[CHUNK_OFS_W-1-:BLOCK_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ====================================================================
  // TABLE
  // ====================================================================
  rt_state_e                   state_r     [NUM_RCHUNK];
  logic       [RTAG_GEN_W-1:0] gen_r       [NUM_RCHUNK];
  logic       [      VI_W-1:0] vi_r        [NUM_RCHUNK];
  logic       [ NUM_BLOCK-1:0] bitmap_r    [NUM_RCHUNK];
  logic       [    LEFT_W-1:0] left_r      [NUM_RCHUNK];  // writes outstanding
  logic       [    TIME_W-1:0] open_time_r [NUM_RCHUNK];
  kh_status_e                  status_r    [NUM_RCHUNK];
  logic       [           7:0] msg_slot_r  [NUM_RCHUNK];
  logic       [          15:0] msg_gen_r   [NUM_RCHUNK];
  logic       [NUM_RCHUNK-1:0] fenced_r;

  logic       [NUM_RCHUNK-1:0] free_mask;
  logic       [NUM_RCHUNK-1:0] report_mask;
  logic       [NUM_RCHUNK-1:0] complete;

  always_comb begin
    for (int entry = 0; entry < NUM_RCHUNK; entry++) begin
      free_mask[entry] = state_r[entry] == RT_FREE;
      report_mask[entry] = state_r[entry] == RT_CLOSING && left_r[entry] == '0;
      complete[entry] = state_r[entry] == RT_OPEN && left_r[entry] == '0 && (&bitmap_r[entry]);
    end
  end

  // ====================================================================
  // OPEN
  // ====================================================================
  // An open is captured as it arrives and applied in the next cycle, because the chunk-end add,
  // the RAM word's ECC and the bitmap behind kh_tx's launch choice missed the clock. The entry
  // stays offered for that cycle, so nothing else can take it or find it open.
  typedef struct packed {
    logic [IDX_W-1:0]      index;
    logic [RTAG_GEN_W-1:0] gen;
    logic [VA_W-1:0]       va;
    logic [RX_LEN_W-1:0]   len;
    logic [VI_W-1:0]       vi;
    logic [ASID_W-1:0]     asid;
    logic [7:0]            msg_slot;
    logic [15:0]           msg_gen;
    logic [TIME_W-1:0]     time_stamp;
    logic                  enable;      // VI enabled at the open
    logic                  fence;       // teardown of the VI at the open
  } open_stage_t;

  logic                          open_fire;
  logic                          open_pend_r;
  open_stage_t                   open_r;
  logic        [      IDX_W-1:0] open_index;
  logic        [CHUNK_OFS_W-1:0] open_start;
  logic        [  CHUNK_OFS_W:0] open_end;
  logic        [  NUM_BLOCK-1:0] open_bitmap;  // blocks outside the chunk count as done
  logic                          open_teardown;
  logic                          open_write;
  chunk_word_t                   open_word;

  assign o_open_ready = i_rst_n;
  assign open_fire = i_open_valid && o_open_ready;

  // Capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_pend_r <= 1'b0;
    end else begin
      open_pend_r <= open_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (open_fire) begin
      open_r.index      <= IDX_W'(i_open.index);
      open_r.gen        <= i_open.gen;
      open_r.va         <= i_open.va;
      open_r.len        <= RX_LEN_W'(i_open.len);
      open_r.vi         <= i_open.vi;
      open_r.asid       <= i_open.asid;
      open_r.msg_slot   <= i_open.msg_slot;
      open_r.msg_gen    <= i_open.msg_gen;
      open_r.time_stamp <= i_time;
      open_r.enable     <= i_open_enable;
      open_r.fence      <= i_teardown.valid && i_teardown.vi == i_open.vi;
    end
  end

  // Apply
  assign open_index = open_r.index;
  assign open_start = open_r.va[CHUNK_OFS_W-1:0];
  assign open_end = (CHUNK_OFS_W + 1)'(open_start) + (CHUNK_OFS_W + 1)'(open_r.len);
  assign open_teardown = i_teardown.valid && i_teardown.vi == open_r.vi;
  assign open_write = open_pend_r && state_r[open_index] == RT_OFFERED;
  assign open_word.asid = open_r.asid;
  assign open_word.va_hi = open_r.va[VA_W-1:CHUNK_OFS_W];
  assign open_word.start = open_start;
  assign open_word.stop = open_end;

  always_comb begin
    for (int block = 0; block < NUM_BLOCK; block++) begin
      open_bitmap[block] = BLOCK_W'(block) < open_start[CHUNK_OFS_W-1-:BLOCK_W]
          || BLOCK_W'(block) > last_block(open_start, open_r.len);
    end
  end

  // ====================================================================
  // OFFER AND REPORT REGISTERS
  // ====================================================================
  logic             offer_load;
  logic [IDX_W-1:0] offer_index;
  logic             report_load;
  logic [IDX_W-1:0] report_index;
  logic             report_fenced_r;

  assign offer_index  = lowest(free_mask);
  assign offer_load   = (!o_chunk_valid || i_chunk_ready) && free_mask != '0;
  assign report_index = lowest(report_mask);
  assign report_load  = (!o_chunk_done_valid || i_chunk_done_ready) && report_mask != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_chunk_valid      <= 1'b0;
      o_chunk_done_valid <= 1'b0;
      report_fenced_r    <= 1'b0;
    end else begin
      if (offer_load) begin
        o_chunk_valid <= 1'b1;
      end else if (i_chunk_ready) begin
        o_chunk_valid <= 1'b0;
      end
      if (report_load) begin
        o_chunk_done_valid <= 1'b1;
        report_fenced_r    <= fenced_r[report_index];
      end else if (i_chunk_done_ready) begin
        o_chunk_done_valid <= 1'b0;
        report_fenced_r    <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (offer_load) begin
      o_chunk.index <= RTAG_INDEX_W'(offer_index);
      o_chunk.gen   <= gen_r[offer_index];
    end
    if (report_load) begin
      o_chunk_done.slot   <= msg_slot_r[report_index];
      o_chunk_done.gen    <= msg_gen_r[report_index];
      o_chunk_done.status <= status_r[report_index];
    end
  end

  assign o_td_busy = (fenced_r & ~free_mask) != '0 || (o_chunk_done_valid && report_fenced_r)
      || (open_pend_r && open_r.fence);

  // ====================================================================
  // TIMEOUT SCAN
  // ====================================================================
  // One entry per cycle. The elapsed time is registered before the compare,
  // and the close checks that the entry still holds the same opening.
  logic [     IDX_W-1:0] scan_r;
  logic [     IDX_W-1:0] scan_index_r;
  logic [RTAG_GEN_W-1:0] scan_gen_r;
  logic                  scan_open_r;
  logic [    TIME_W-1:0] scan_elapsed_r;
  logic                  timeout_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r      <= '0;
      scan_open_r <= 1'b0;
    end else begin
      scan_r      <= (32'(scan_r) == NUM_RCHUNK - 1) ? '0 : scan_r + 1'b1;
      scan_open_r <= state_r[scan_r] == RT_OPEN;
    end
  end

  always_ff @(posedge i_clk) begin
    scan_index_r   <= scan_r;
    scan_gen_r     <= gen_r[scan_r];
    scan_elapsed_r <= i_time - open_time_r[scan_r];
  end

  assign timeout_hit = scan_open_r && scan_elapsed_r > i_read_timeout
      && state_r[scan_index_r] == RT_OPEN && gen_r[scan_index_r] == scan_gen_r;

  // ====================================================================
  // LOOKUPS
  // ====================================================================
  // The chunk RAM is read at the head. An open applied to the same entry in
  // that cycle is not yet in the read, so its word is forwarded.
  logic                          look_valid_r;
  logic        [           31:0] look_tag_r;
  logic        [       VA_W-1:0] look_va_r;
  logic        [   RX_LEN_W-1:0] look_len_r;
  logic                          open_fwd_r;
  logic        [      IDX_W-1:0] open_fwd_index_r;
  chunk_word_t                   open_fwd_word_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          ram_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  chunk_word_t                   ram_rd_data;
  logic                          ram_corrected;
  logic                          ram_uncorrectable;
  logic        [      IDX_W-1:0] look_index;
  logic                          look_open;
  logic                          look_from_ram;
  chunk_word_t                   look_word;
  logic        [CHUNK_OFS_W-1:0] look_start;
  logic        [  CHUNK_OFS_W:0] look_end;
  logic                          ecc_close;
  logic        [      IDX_W-1:0] dec_index;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_RCHUNK),
      .DATA_W ($bits(chunk_word_t)),
      .OUT_REG(1'b0)
  ) u_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (open_write),
      .i_wr_addr          (open_index),
      .i_wr_data          (open_word),
      .i_rd_en            (i_look_valid && tag_in_table(i_look_tag[RTAG_INDEX_W-1:0])),
      .i_rd_addr          (IDX_W'(i_look_tag[RTAG_INDEX_W-1:0])),
      .o_rd_valid         (ram_rd_valid),
      .o_rd_data          (ram_rd_data),
      .o_err_corrected    (ram_corrected),
      .o_err_uncorrectable(ram_uncorrectable)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
      open_fwd_r   <= 1'b0;
    end else begin
      look_valid_r <= i_look_valid;
      open_fwd_r   <= open_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_look_valid) begin
      look_tag_r <= i_look_tag;
      look_va_r  <= i_look_va;
      look_len_r <= i_look_len;
    end
    if (open_write) begin
      open_fwd_index_r <= open_index;
      open_fwd_word_r  <= open_word;
    end
  end

  assign look_index = IDX_W'(look_tag_r[RTAG_INDEX_W-1:0]);
  assign look_open = look_valid_r && tag_in_table(
      look_tag_r[RTAG_INDEX_W-1:0]
  ) && state_r[look_index] == RT_OPEN;
  assign look_from_ram = !(open_fwd_r && open_fwd_index_r == look_index);
  assign look_word = look_from_ram ? ram_rd_data : open_fwd_word_r;
  assign look_start = look_va_r[CHUNK_OFS_W-1:0];
  assign look_end = (CHUNK_OFS_W + 1)'(look_start) + (CHUNK_OFS_W + 1)'(look_len_r);

  // Only a word written by the current opening is checked
  assign ecc_close = look_open && look_from_ram && ram_uncorrectable;
  assign o_ecc_corrected = look_open && look_from_ram && ram_corrected;
  assign o_ecc_uncorrectable = ecc_close;
  assign o_ecc_index = look_index;

  assign o_look_match = look_open && !ecc_close
      && gen_r[look_index] == look_tag_r[31:RTAG_INDEX_W]
      && look_word.va_hi == look_va_r[VA_W-1:CHUNK_OFS_W] && look_start >= look_word.start
      && look_end <= look_word.stop && look_len_r != '0;
  assign o_look_vi = vi_r[look_index];
  assign o_look_asid = look_word.asid;
  assign o_look_cover.index = look_tag_r[RTAG_INDEX_W-1:0];
  assign o_look_cover.first = look_start[CHUNK_OFS_W-1-:BLOCK_W];
  assign o_look_cover.last = last_block(look_start, look_len_r);

  // Per-entry form of the open check, which the VC1 decision applies per slot
  always_comb begin
    for (int entry = 0; entry < NUM_RCHUNK; entry++) begin
      o_live[entry] = state_r[entry] == RT_OPEN;
    end
  end

  assign dec_index = IDX_W'(i_dec_tag[RTAG_INDEX_W-1:0]);
  assign o_dec_open = tag_in_table(
      i_dec_tag[RTAG_INDEX_W-1:0]
  ) && state_r[dec_index] == RT_OPEN && gen_r[dec_index] == i_dec_tag[31:RTAG_INDEX_W] &&
      !(i_teardown.valid && i_teardown.vi == vi_r[dec_index]);

  // ====================================================================
  // ENTRY UPDATE
  // ====================================================================
  logic         [IDX_W-1:0] wdone_index;
  logic         [IDX_W-1:0] abort_index;
  logic                     abort_hit;
  logic                     abort_same;

  // Finished writes are applied a cycle late, because the finish can come from a decision of
  // the same cycle and the bitmap and count updates then miss the clock. The count only stays
  // one higher for that cycle, which delays a close by one cycle.
  logic                     wdone_valid_r;
  logic                     wdone_ok_r;
  kh_rx_cover_t             wdone_cover_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdone_valid_r <= 1'b0;
    end else begin
      wdone_valid_r <= i_wdone_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wdone_valid) begin
      wdone_ok_r    <= i_wdone_ok;
      wdone_cover_r <= i_wdone_cover;
    end
  end

  assign wdone_index = IDX_W'(wdone_cover_r.index);

  // An abort names the entry by index, the low bits of its generation and its message, so one
  // for an entry that has since closed and reopened, for another message or for a later chunk
  // of the same READ, is ignored
  assign abort_index = IDX_W'(i_abort.index);
  assign abort_same = gen_r[abort_index][OWN_CHUNK_GEN_W-1:0] == i_abort.gen &&
      msg_slot_r[abort_index] == i_abort.msg_slot && msg_gen_r[abort_index] == i_abort.msg_gen;
  assign abort_hit = i_abort_valid && tag_in_table(
      i_abort.index
  ) && state_r[abort_index] == RT_OPEN && abort_same;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fenced_r <= '0;
      for (int entry = 0; entry < NUM_RCHUNK; entry++) begin
        state_r[entry] <= RT_FREE;
        gen_r[entry]   <= '0;
        left_r[entry]  <= '0;
      end
    end else begin
      for (int entry = 0; entry < NUM_RCHUNK; entry++) begin
        // Outstanding writes
        if (i_accept && dec_index == IDX_W'(entry)) begin
          if (!(wdone_valid_r && wdone_index == IDX_W'(entry))) begin
            left_r[entry] <= left_r[entry] + 1'b1;
          end
        end else if (wdone_valid_r && wdone_index == IDX_W'(entry)) begin
          left_r[entry] <= left_r[entry] - 1'b1;
        end

        // State
        case (state_r[entry])
          RT_FREE: begin
            if (offer_load && offer_index == IDX_W'(entry)) begin
              state_r[entry] <= RT_OFFERED;
            end
          end
          RT_OFFERED: begin
            if (open_pend_r && open_index == IDX_W'(entry)) begin
              if (!open_r.enable) begin
                state_r[entry]  <= RT_CLOSING;
                status_r[entry] <= ST_FLUSHED;
                fenced_r[entry] <= open_r.fence || open_teardown;
              end else if (open_teardown) begin
                state_r[entry]  <= RT_CLOSING;
                status_r[entry] <= i_teardown.ecc ? ST_ECC : ST_FLUSHED;
                fenced_r[entry] <= 1'b1;
              end else begin
                state_r[entry]  <= RT_OPEN;
                status_r[entry] <= ST_FLUSHED;
                fenced_r[entry] <= 1'b0;
              end
            end
          end
          RT_OPEN: begin
            if (i_teardown.valid && i_teardown.vi == vi_r[entry]) begin
              state_r[entry]  <= RT_CLOSING;
              status_r[entry] <= i_teardown.ecc ? ST_ECC : ST_FLUSHED;
              fenced_r[entry] <= 1'b1;
            end else if (ecc_close && look_index == IDX_W'(entry)) begin
              state_r[entry]  <= RT_CLOSING;
              status_r[entry] <= ST_ECC;
            end else if (i_err_valid && dec_index == IDX_W'(entry)) begin
              state_r[entry]  <= RT_CLOSING;
              status_r[entry] <= i_err_status;
            end else if (abort_hit && abort_index == IDX_W'(entry)) begin
              state_r[entry]  <= RT_CLOSING;
              status_r[entry] <= i_abort.status;
            end else if (timeout_hit && scan_index_r == IDX_W'(entry)) begin
              state_r[entry]  <= RT_CLOSING;
              status_r[entry] <= ST_TIMEOUT;
            end else if (complete[entry] && !(i_accept && dec_index == IDX_W'(entry))) begin
              state_r[entry]  <= RT_CLOSING;
              status_r[entry] <= ST_OK;
            end
          end
          default: begin
            if (report_load && report_index == IDX_W'(entry)) begin
              state_r[entry]  <= RT_FREE;
              gen_r[entry]    <= gen_r[entry] + 1'b1;
              fenced_r[entry] <= 1'b0;
            end else if (i_teardown.valid && i_teardown.vi == vi_r[entry]) begin
              fenced_r[entry] <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Chunk fields, written at the open and by READ_RESP completions
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < NUM_RCHUNK; entry++) begin
      if (open_pend_r && open_index == IDX_W'(entry) && state_r[entry] == RT_OFFERED) begin
        vi_r[entry]        <= open_r.vi;
        bitmap_r[entry]    <= open_bitmap;
        open_time_r[entry] <= open_r.time_stamp;
        msg_slot_r[entry]  <= open_r.msg_slot;
        msg_gen_r[entry]   <= open_r.msg_gen;
      end else if (wdone_valid_r && wdone_ok_r && wdone_index == IDX_W'(entry)) begin
        bitmap_r[entry][wdone_cover_r.first] <= 1'b1;
        bitmap_r[entry][wdone_cover_r.last]  <= 1'b1;
      end
    end
  end

  // ====================================================================
  // ASSERTIONS
  // ====================================================================
  a_open_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_fire |-> tag_in_table(
      i_open.index
  ) && state_r[IDX_W'(i_open.index)] == RT_OFFERED && gen_r[IDX_W'(i_open.index)] == i_open.gen);
  a_open_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_fire |-> i_open.len != '0
      && 33'(i_open.va[CHUNK_OFS_W-1:0]) + 33'(i_open.len) <= 33'(1 << CHUNK_OFS_W));
  a_open_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_pend_r |-> state_r[open_index] == RT_OFFERED && gen_r[open_index] == open_r.gen);
  a_open_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_fire && open_pend_r |-> IDX_W'(i_open.index) != open_index);
  a_fence_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_pend_r && open_r.fence |-> !open_r.enable);
  // Nothing can answer an opening before its READ_REQ has left, so the capture cycle needs no
  // look-up of it and the pending cycle no abort
  a_look_not_opening :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_fire && i_look_valid |-> i_look_tag != {i_open.gen, i_open.index});
  a_abort_not_opening :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_pend_r && i_abort_valid |-> !(IDX_W'(i_abort.index) == open_index
      && i_abort.gen == open_r.gen[OWN_CHUNK_GEN_W-1:0] && i_abort.msg_slot == open_r.msg_slot
      && i_abort.msg_gen == open_r.msg_gen));
  a_accept_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_dec_open);
  a_err_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid |-> o_dec_open);
  a_abort_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_valid |-> i_abort.status != ST_OK);
  a_wdone_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wdone_valid_r |-> left_r[wdone_index] != '0);
  a_left_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept |-> 32'(left_r[dec_index]) < RX_NUM_ENTRY);
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chunk_valid && !i_chunk_ready |=> o_chunk_valid && $stable(
      o_chunk
  ));
  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chunk_done_valid && !i_chunk_done_ready |=> o_chunk_done_valid && $stable(
      o_chunk_done
  ));

endmodule
