// Per-VI CQ context copy, ring pointers, slot reservation and the CQ_HEAD and CQ_TAIL registers.
module kh_cq_ctx
  import kh_pkg::*;
  import kh_cq_pkg::*;
#(
    parameter int unsigned NUM_VI = LARGE_NUM_VI
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  kh_rb_req_t                   i_rb_req,
    output kh_rb_rsp_t                   o_rb_rsp,
    // The cause of a teardown does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_teardown_t                 i_teardown,
    /* verilator lint_on UNUSEDSIGNAL */
    // Slot reservation
    input  logic                         i_rsv_valid,
    input  logic         [     VI_W-1:0] i_rsv_vi,
    output logic                         o_rsv_ready,
    // Record lookup, read in the intake cycle and answered one cycle later
    output logic                         o_rec_block,
    input  logic         [     VI_W-1:0] i_rec_vi,
    output logic                         o_rec_enable,
    input  logic                         i_rec_take,
    output logic                         o_rec_keep,
    output logic         [   ASID_W-1:0] o_rec_asid,
    output logic         [CQ_BASE_W-1:0] o_rec_base,
    output logic         [          4:0] o_rec_log2,
    output logic         [         31:0] o_rec_index,
    // Tail publication, blind write of the published record's index plus one
    output logic                         o_publish_block,
    input  logic                         i_publish_valid,
    // Upper VI bits are zero below NUM_VI
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [     VI_W-1:0] i_publish_vi,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [         31:0] i_publish_index,
    // ECC
    output kh_ecc_rpt_t                  o_ecc
);

  localparam int unsigned VI_IDX_W = $clog2(NUM_VI);
  localparam int unsigned CTX_W = $bits(kh_cq_ctx_word_t);
  localparam int unsigned HEAD_W = $bits(kh_cq_head_word_t);
  localparam int unsigned RSV_W = CQ_SPACE_W;

  function automatic logic in_range(input logic [VI_W-1:0] vi);
    return 32'(vi) < NUM_VI;
  endfunction

  // PER-VI FLOPS
  // room_r is "at least one free slot" and room2_r "at least two" while the VI is enabled.
  // A disabled VI answers every reservation, so there room_r means its words have been
  // written since reset and room2_r means a teardown request is still to be reported.
  logic [NUM_VI-1:0] enable_r;
  logic [NUM_VI-1:0] room_r;
  logic [NUM_VI-1:0] room2_r;

  // LAST WRITE OF EACH RAM
  // A read in the cycle of a write returns the old word, so the merge stage one cycle
  // later takes the word from here when the VI matches.
  typedef struct packed {
    logic                valid;
    logic [VI_IDX_W-1:0] index;
  } last_t;

  last_t                           last_ctx_r;
  last_t                           last_head_r;
  last_t                           last_tail_r;
  last_t                           last_index_r;
  last_t                           last_rsv_r;
  kh_cq_ctx_word_t                 last_ctx_data_r;
  kh_cq_head_word_t                last_head_data_r;
  logic             [        31:0] last_tail_data_r;
  logic             [        31:0] last_index_data_r;
  logic             [   RSV_W-1:0] last_rsv_data_r;

  // RAM PORTS
  logic                            ctx_wr_en;
  logic             [VI_IDX_W-1:0] ctx_wr_index;
  kh_cq_ctx_word_t                 ctx_wr_data;
  logic                            ctx_rd_en;
  logic             [VI_IDX_W-1:0] ctx_rd_index;
  logic             [   CTX_W-1:0] ctx_rd_data;
  logic                            ctx_corrected;
  logic                            ctx_bad;
  logic                            head_wr_en;
  logic             [VI_IDX_W-1:0] head_wr_index;
  kh_cq_head_word_t                head_wr_data;
  logic             [  HEAD_W-1:0] head_rd_data;
  logic                            head_corrected;
  logic                            head_bad;
  logic             [  HEAD_W-1:0] head_rsv_rd_data;
  logic                            head_rsv_corrected;
  logic                            head_rsv_bad;
  logic                            tail_wr_en;
  logic             [VI_IDX_W-1:0] tail_wr_index;
  logic             [        31:0] tail_wr_data;
  logic             [        31:0] tail_rd_data;
  logic                            tail_corrected;
  logic                            tail_bad;
  logic                            index_wr_en;
  logic             [VI_IDX_W-1:0] index_wr_index;
  logic             [        31:0] index_wr_data;
  logic             [        31:0] index_rd_data;
  logic                            index_corrected;
  logic                            index_bad;
  logic                            rsv_wr_en;
  logic             [VI_IDX_W-1:0] rsv_wr_index;
  logic             [   RSV_W-1:0] rsv_wr_data;
  logic             [   RSV_W-1:0] rsv_rd_data;
  logic                            rsv_corrected;
  logic                            rsv_bad;
  // Read valids are known from the stage registers
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [         5:0] rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // REGISTER PATH
  // A context write takes the context RAM read port and the index and reservation write
  // ports of the next cycle, so records and reservations wait for one cycle.
  logic                            rb_hit;
  logic                            rb_ctx_write_now;
  logic             [VI_IDX_W-1:0] rb_now_index;
  logic             [VI_IDX_W-1:0] rb_index;
  logic                            rb_ctx_write;
  logic                            rb_enabled;
  logic                            rb_head_used;
  logic                            rb_tail_used;
  logic                            rb_ctx_used;
  logic                            rb_head_bad;
  logic                            rb_tail_bad;
  logic                            rb_ctx_bad;
  logic                            rb_cq_bad;
  kh_cq_head_word_t                rb_head_word;
  logic             [        31:0] rb_tail;
  logic             [        31:0] head_new;
  logic                            head_commit;
  logic                            ctx_enable_nxt;
  logic                            ctx_enable_rise;
  kh_cq_ctx_word_t                 ctx_word_nxt;
  logic                            credit_valid;
  logic             [VI_IDX_W-1:0] credit_index;
  logic                            credit_two;  // two or more slots freed

  kh_cq_regs #(
      .NUM_VI(NUM_VI)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rb_req         (i_rb_req),
      .o_rb_rsp         (o_rb_rsp),
      .i_enable         (enable_r),
      .i_room           (room_r),
      .o_hit            (rb_hit),
      .o_ctx_write_now  (rb_ctx_write_now),
      .o_now_index      (rb_now_index),
      .i_head_data      (head_rd_data),
      .i_head_bad       (head_bad),
      .i_tail_data      (tail_rd_data),
      .i_tail_bad       (tail_bad),
      .i_ctx_data       (ctx_rd_data),
      .i_ctx_bad        (ctx_bad),
      .i_last_head_valid(last_head_r.valid),
      .i_last_head_index(last_head_r.index),
      .i_last_head_data (last_head_data_r),
      .i_last_tail_valid(last_tail_r.valid),
      .i_last_tail_index(last_tail_r.index),
      .i_last_tail_data (last_tail_data_r),
      .i_last_ctx_valid (last_ctx_r.valid),
      .i_last_ctx_index (last_ctx_r.index),
      .i_last_ctx_data  (last_ctx_data_r),
      .o_index          (rb_index),
      .o_ctx_write      (rb_ctx_write),
      .o_enabled        (rb_enabled),
      .o_head_used      (rb_head_used),
      .o_tail_used      (rb_tail_used),
      .o_ctx_used       (rb_ctx_used),
      .o_head_bad       (rb_head_bad),
      .o_tail_bad       (rb_tail_bad),
      .o_ctx_bad        (rb_ctx_bad),
      .o_cq_bad         (rb_cq_bad),
      .o_head_word      (rb_head_word),
      .o_tail           (rb_tail),
      .o_head_new       (head_new),
      .o_head_commit    (head_commit),
      .o_ctx_enable     (ctx_enable_nxt),
      .o_ctx_enable_rise(ctx_enable_rise),
      .o_ctx_word       (ctx_word_nxt),
      .o_credit_valid   (credit_valid),
      .o_credit_index   (credit_index),
      .o_credit_two     (credit_two)
  );

  assign o_rec_block = rb_ctx_write_now;

  // RESERVATION REQUEST
  // A disabled VI takes reservations without effect, so a launcher caught by a teardown
  // never waits on a ring that will not drain.
  logic [VI_IDX_W-1:0] rsv_index;
  logic                rsv_counted;
  logic                rsv_take;

  assign rsv_index = VI_IDX_W'(i_rsv_vi);
  assign rsv_counted = in_range(i_rsv_vi) && enable_r[rsv_index];
  assign o_rsv_ready = i_rst_n && !rb_ctx_write_now && (!rsv_counted || room_r[rsv_index]);
  assign rsv_take = i_rsv_valid && o_rsv_ready && rsv_counted;

  // RECORD REQUEST
  logic [VI_IDX_W-1:0] rec_index;

  assign rec_index = VI_IDX_W'(i_rec_vi);
  assign o_rec_enable = enable_r[rec_index] && in_range(i_rec_vi);

  // RAMS
  assign ctx_rd_en = rb_ctx_write_now || i_rec_take;
  assign ctx_rd_index = rb_ctx_write_now ? rb_now_index : rec_index;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (CTX_W),
      .OUT_REG(1'b0)
  ) u_ctx_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (ctx_wr_en),
      .i_wr_addr          (ctx_wr_index),
      .i_wr_data          (ctx_wr_data),
      .i_rd_en            (ctx_rd_en),
      .i_rd_addr          (ctx_rd_index),
      .o_rd_valid         (rd_valid[0]),
      .o_rd_data          (ctx_rd_data),
      .o_err_corrected    (ctx_corrected),
      .o_err_uncorrectable(ctx_bad)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (HEAD_W),
      .OUT_REG(1'b0)
  ) u_head_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (head_wr_en),
      .i_wr_addr          (head_wr_index),
      .i_wr_data          (head_wr_data),
      .i_rd_en            (rb_hit),
      .i_rd_addr          (rb_now_index),
      .o_rd_valid         (rd_valid[1]),
      .o_rd_data          (head_rd_data),
      .o_err_corrected    (head_corrected),
      .o_err_uncorrectable(head_bad)
  );

  // Same words as u_head_ram, so that reservations have their own read port
  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (HEAD_W),
      .OUT_REG(1'b0)
  ) u_head_rsv_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (head_wr_en),
      .i_wr_addr          (head_wr_index),
      .i_wr_data          (head_wr_data),
      .i_rd_en            (rsv_take),
      .i_rd_addr          (rsv_index),
      .o_rd_valid         (rd_valid[2]),
      .o_rd_data          (head_rsv_rd_data),
      .o_err_corrected    (head_rsv_corrected),
      .o_err_uncorrectable(head_rsv_bad)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (32),
      .OUT_REG(1'b0)
  ) u_tail_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (tail_wr_en),
      .i_wr_addr          (tail_wr_index),
      .i_wr_data          (tail_wr_data),
      .i_rd_en            (rb_hit),
      .i_rd_addr          (rb_now_index),
      .o_rd_valid         (rd_valid[3]),
      .o_rd_data          (tail_rd_data),
      .o_err_corrected    (tail_corrected),
      .o_err_uncorrectable(tail_bad)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (32),
      .OUT_REG(1'b0)
  ) u_index_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (index_wr_en),
      .i_wr_addr          (index_wr_index),
      .i_wr_data          (index_wr_data),
      .i_rd_en            (i_rec_take),
      .i_rd_addr          (rec_index),
      .o_rd_valid         (rd_valid[4]),
      .o_rd_data          (index_rd_data),
      .o_err_corrected    (index_corrected),
      .o_err_uncorrectable(index_bad)
  );

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_VI),
      .DATA_W (RSV_W),
      .OUT_REG(1'b0)
  ) u_rsv_ram (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (rsv_wr_en),
      .i_wr_addr          (rsv_wr_index),
      .i_wr_data          (rsv_wr_data),
      .i_rd_en            (rsv_take),
      .i_rd_addr          (rsv_index),
      .o_rd_valid         (rd_valid[5]),
      .o_rd_data          (rsv_rd_data),
      .o_err_corrected    (rsv_corrected),
      .o_err_uncorrectable(rsv_bad)
  );

  // RECORD LOOKUP STAGE
  logic                           rec_valid_r;
  logic            [VI_IDX_W-1:0] rec_index_r;
  logic                           rec_ctx_fwd;
  logic                           rec_index_fwd;
  logic                           rec_ctx_bad;
  logic                           rec_index_bad;
  logic                           rec_enabled;
  logic                           rec_report;
  kh_cq_ctx_word_t                rec_ctx_word;
  logic                           rec_off;
  last_t                          rb_off_r;  // VIs disabled for an error in the last cycle
  last_t                          rec_off_r;
  last_t                          vs_off_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      rec_index_r <= '0;
    end else begin
      rec_valid_r <= i_rec_take;
      rec_index_r <= rec_index;
    end
  end

  assign rec_ctx_fwd = last_ctx_r.valid && last_ctx_r.index == rec_index_r;
  assign rec_index_fwd = last_index_r.valid && last_index_r.index == rec_index_r;
  assign rec_ctx_word = rec_ctx_fwd ? last_ctx_data_r : kh_cq_ctx_word_t'(ctx_rd_data);
  assign rec_ctx_bad = rec_valid_r && !rec_ctx_fwd && ctx_bad;
  assign rec_index_bad = rec_valid_r && !rec_index_fwd && index_bad;

  // A VI torn down since the intake keeps its record, as one taken before the teardown.
  // A bad word drops it, and only a VI still enabled reports, so it is reported once.
  // A VI disabled for an error in the intake cycle drops the record, as a teardown
  // pulse in that cycle would.
  assign rec_enabled = enable_r[rec_index_r]
      && !(i_teardown.valid && i_teardown.vi == VI_W'(rec_index_r));
  assign rec_report = (rec_ctx_bad || rec_index_bad) && rec_enabled;
  assign rec_off = (rb_off_r.valid && rb_off_r.index == rec_index_r)
      || (rec_off_r.valid && rec_off_r.index == rec_index_r)
      || (vs_off_r.valid && vs_off_r.index == rec_index_r);

  assign o_rec_keep = rec_valid_r && !rec_ctx_bad && !rec_index_bad && !rec_off;
  assign o_rec_asid = rec_ctx_word.asid;
  assign o_rec_base = rec_ctx_word.base;
  assign o_rec_log2 = rec_ctx_word.log2;
  assign o_rec_index = rec_index_fwd ? last_index_data_r : index_rd_data;

  // RESERVATION COUNT STAGE
  // The count is read for every reservation taken. Room is then exact one cycle later,
  // for the VI of that reservation and with a new reservation of it in this cycle.
  logic                            vs_valid_r;
  logic             [VI_IDX_W-1:0] vs_index_r;
  logic                            vs_head_fwd;
  logic                            vs_rsv_fwd;
  logic                            vs_head_bad;
  logic                            vs_rsv_bad;
  logic                            vs_enabled;
  logic                            vs_update;
  logic                            vs_report;
  kh_cq_head_word_t                vs_head_word;
  logic             [   RSV_W-1:0] vs_count;
  logic             [   RSV_W-1:0] vs_count_new;
  logic             [   RSV_W-1:0] vs_used;
  logic             [   RSV_W-1:0] vs_busy;
  logic             [   RSV_W-1:0] vs_busy_next;
  logic             [   RSV_W-1:0] vs_size_mask;
  logic                            vs_same;
  logic                            vs_room;
  logic                            vs_room2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vs_valid_r <= 1'b0;
      vs_index_r <= '0;
    end else begin
      vs_valid_r <= rsv_take;
      vs_index_r <= rsv_index;
    end
  end

  assign vs_head_fwd = last_head_r.valid && last_head_r.index == vs_index_r;
  assign vs_rsv_fwd = last_rsv_r.valid && last_rsv_r.index == vs_index_r;
  assign vs_head_word = vs_head_fwd ? last_head_data_r : kh_cq_head_word_t'(head_rsv_rd_data);
  assign vs_count = vs_rsv_fwd ? last_rsv_data_r : rsv_rd_data;
  assign vs_head_bad = vs_valid_r && !vs_head_fwd && head_rsv_bad;
  assign vs_rsv_bad = vs_valid_r && !vs_rsv_fwd && rsv_bad;
  assign vs_enabled = enable_r[vs_index_r]
      && !(i_teardown.valid && i_teardown.vi == VI_W'(vs_index_r));
  assign vs_update = vs_valid_r && vs_enabled && !vs_head_bad && !vs_rsv_bad;
  assign vs_report = (vs_head_bad || vs_rsv_bad) && vs_enabled;

  // Slots in use after this reservation and a new one of the same VI, then a test
  // against the power-of-two ring size by mask instead of a compare
  assign vs_count_new = vs_count + RSV_W'(1);
  assign vs_used = vs_count_new - vs_head_word.head[RSV_W-1:0];
  assign vs_same = rsv_take && rsv_index == vs_index_r;
  assign vs_busy = vs_used + RSV_W'(vs_same);
  assign vs_busy_next = vs_busy + RSV_W'(1);
  assign vs_size_mask = ~((RSV_W'(1) << vs_head_word.log2) - RSV_W'(1));
  assign vs_room = (vs_busy & vs_size_mask) == '0;
  assign vs_room2 = (vs_busy_next & vs_size_mask) == '0;

  // WRITE PORTS
  // Context writes reach a VI only while it is disabled, so no record or reservation of
  // the VI is in flight, and the blocked cycle before leaves the index and reservation
  // write ports free.
  assign ctx_wr_en = rb_ctx_write;
  assign ctx_wr_index = rb_index;
  assign ctx_wr_data = ctx_word_nxt;

  assign head_wr_en = rb_ctx_write || head_commit;
  assign head_wr_index = rb_index;
  always_comb begin
    head_wr_data = rb_head_word;
    if (rb_ctx_write) begin
      head_wr_data.log2 = ctx_word_nxt.log2;
      if (ctx_enable_rise) begin
        head_wr_data.head = '0;
      end
    end else begin
      head_wr_data.head = head_new;
    end
  end

  assign o_publish_block = rb_ctx_write;
  assign tail_wr_en = rb_ctx_write || i_publish_valid;
  assign tail_wr_index = rb_ctx_write ? rb_index : VI_IDX_W'(i_publish_vi);
  assign tail_wr_data = rb_ctx_write ? (ctx_enable_rise ? '0 : rb_tail) : i_publish_index + 32'd1;

  assign index_wr_en = ctx_enable_rise || o_rec_keep;
  assign index_wr_index = ctx_enable_rise ? rb_index : rec_index_r;
  assign index_wr_data = ctx_enable_rise ? '0 : o_rec_index + 32'd1;

  assign rsv_wr_en = ctx_enable_rise || vs_update;
  assign rsv_wr_index = ctx_enable_rise ? rb_index : vs_index_r;
  assign rsv_wr_data = ctx_enable_rise ? '0 : vs_count_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_ctx_r   <= '0;
      last_head_r  <= '0;
      last_tail_r  <= '0;
      last_index_r <= '0;
      last_rsv_r   <= '0;
    end else begin
      last_ctx_r   <= '{valid: ctx_wr_en, index: ctx_wr_index};
      last_head_r  <= '{valid: head_wr_en, index: head_wr_index};
      last_tail_r  <= '{valid: tail_wr_en, index: tail_wr_index};
      last_index_r <= '{valid: index_wr_en, index: index_wr_index};
      last_rsv_r   <= '{valid: rsv_wr_en, index: rsv_wr_index};
    end
  end

  always_ff @(posedge i_clk) begin
    last_ctx_data_r   <= ctx_wr_data;
    last_head_data_r  <= head_wr_data;
    last_tail_data_r  <= tail_wr_data;
    last_index_data_r <= index_wr_data;
    last_rsv_data_r   <= rsv_wr_data;
  end

  // ECC REPORT
  // Counts cover every read whose word is used. One uncorrectable read is named, the one
  // of an enabled VI first. Other enabled VIs hit in the same cycle are disabled at once
  // and marked, and a scan reports them one per cycle when no new error is named.
  logic                rb_report;
  logic                rb_any_bad;
  logic [         2:0] corrected_now;
  logic [         2:0] bad_now;
  logic                scan_pending;
  logic [VI_IDX_W-1:0] scan_r;
  logic                scan_send;
  logic                report_rb;
  logic                report_rec;
  logic                report_vs;
  logic [         2:0] report_corrected_r;
  logic [         2:0] report_bad_r;
  logic [         2:0] report_ram_r;  // offset in the unit's range of RAM codes
  logic [VI_IDX_W-1:0] report_index_r;
  logic                report_disable_r;

  assign rb_any_bad = rb_cq_bad || (rb_ctx_write && (rb_ctx_bad || rb_head_bad || rb_tail_bad));
  assign rb_report = rb_cq_bad && rb_enabled
      && !(i_teardown.valid && i_teardown.vi == VI_W'(rb_index));

  always_comb begin
    corrected_now = '0;
    corrected_now += 3'(rb_head_used && head_corrected);
    corrected_now += 3'(rb_tail_used && tail_corrected);
    corrected_now += 3'(rb_ctx_used && ctx_corrected);
    corrected_now += 3'(rec_valid_r && !rec_ctx_fwd && ctx_corrected);
    corrected_now += 3'(rec_valid_r && !rec_index_fwd && index_corrected);
    corrected_now += 3'(vs_valid_r && !vs_head_fwd && head_rsv_corrected);
    corrected_now += 3'(vs_valid_r && !vs_rsv_fwd && rsv_corrected);
    // Reads of a VI disabled since its intake are not used and report nothing
    bad_now = '0;
    bad_now += 3'(rb_head_bad);
    bad_now += 3'(rb_tail_bad);
    bad_now += 3'(rb_ctx_bad);
    bad_now += 3'(rec_ctx_bad && rec_enabled);
    bad_now += 3'(rec_index_bad && rec_enabled);
    bad_now += 3'(vs_head_bad && vs_enabled);
    bad_now += 3'(vs_rsv_bad && vs_enabled);
  end

  // Named report: register path, then records, then reservations
  assign report_rb = rb_report || (rb_any_bad && !rec_report && !vs_report);
  assign report_rec = !rb_report && rec_report;
  assign report_vs = !rb_report && !rec_report && vs_report;

  assign scan_pending = !enable_r[scan_r] && room2_r[scan_r];
  assign scan_send = scan_pending && bad_now == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_off_r  <= '0;
      rec_off_r <= '0;
      vs_off_r  <= '0;
    end else begin
      rb_off_r  <= '{valid: rb_report, index: rb_index};
      rec_off_r <= '{valid: rec_report, index: rec_index_r};
      vs_off_r  <= '{valid: vs_report, index: vs_index_r};
    end
  end

  // Only the fields that change are registered, the constant bits of the RAM code and
  // index are added after the register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_corrected_r <= '0;
      report_bad_r       <= '0;
      report_ram_r       <= '0;
      report_index_r     <= '0;
      report_disable_r   <= 1'b0;
      scan_r             <= '0;
    end else begin
      report_corrected_r <= corrected_now;
      report_bad_r       <= bad_now;
      report_ram_r       <= '0;
      report_index_r     <= '0;
      report_disable_r   <= 1'b0;
      if (report_rb) begin
        report_ram_r <= rb_ctx_bad ? CQ_RAM_CTX[2:0] : (rb_head_bad ? CQ_RAM_HEAD[2:0] : CQ_RAM_TAIL[2:0]);
        report_index_r <= rb_index;
        report_disable_r <= rb_report;
      end else if (report_rec) begin
        report_ram_r <= rec_ctx_bad ? CQ_RAM_CTX[2:0] : CQ_RAM_INDEX[2:0];
        report_index_r <= rec_index_r;
        report_disable_r <= 1'b1;
      end else if (report_vs) begin
        report_ram_r <= vs_head_bad ? CQ_RAM_HEAD_RSV[2:0] : CQ_RAM_RSV[2:0];
        report_index_r <= vs_index_r;
        report_disable_r <= 1'b1;
      end else if (scan_send) begin
        report_ram_r <= CQ_RAM_CTX[2:0];
        report_index_r <= scan_r;
        report_disable_r <= 1'b1;
      end
      if (!scan_pending || scan_send) begin
        scan_r <= (32'(scan_r) == NUM_VI - 1) ? '0 : scan_r + 1'b1;
      end
    end
  end

  always_comb begin
    o_ecc = '0;
    o_ecc.corrected = report_corrected_r;
    o_ecc.uncorrected = report_bad_r;
    o_ecc.ram = {ECC_RAM_CQ_CTX[7:3], report_ram_r};
    o_ecc.index = ECC_INDEX_W'(report_index_r);
    o_ecc.disable_vi = report_disable_r;
  end

  // PER-VI FLOP UPDATE
  // Later statements win: a plain reservation, a head credit, the count stage, a context
  // write, then disabling.
  logic [VI_IDX_W-1:0] teardown_index;

  assign teardown_index = VI_IDX_W'(i_teardown.vi);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      room_r   <= '0;
      room2_r  <= '0;
    end else begin
      if (rsv_take) begin
        room_r[rsv_index]  <= room2_r[rsv_index];
        room2_r[rsv_index] <= 1'b0;
      end

      if (credit_valid && enable_r[credit_index]) begin
        room_r[credit_index] <= 1'b1;
        if (rsv_take && rsv_index == credit_index) begin
          room2_r[credit_index] <= credit_two || room2_r[credit_index];
        end else begin
          room2_r[credit_index] <= credit_two || room_r[credit_index];
        end
      end

      if (vs_update) begin
        room_r[vs_index_r]  <= vs_room;
        room2_r[vs_index_r] <= vs_room2;
      end

      if (rb_ctx_write) begin
        enable_r[rb_index] <= ctx_enable_nxt;
        room_r[rb_index]   <= 1'b1;
        room2_r[rb_index]  <= ctx_enable_rise && ctx_word_nxt.log2 != '0;
      end

      if (scan_send) begin
        room2_r[scan_r] <= 1'b0;
      end

      // Errors of enabled VIs that this cycle's report does not name
      if (rec_report && !report_rec) begin
        enable_r[rec_index_r] <= 1'b0;
        room_r[rec_index_r]   <= 1'b1;
        room2_r[rec_index_r]  <= 1'b1;
      end
      if (vs_report && !report_vs) begin
        enable_r[vs_index_r] <= 1'b0;
        room_r[vs_index_r]   <= 1'b1;
        room2_r[vs_index_r]  <= 1'b1;
      end

      // The named one is reported now
      if (rb_report) begin
        enable_r[rb_index] <= 1'b0;
        room_r[rb_index]   <= 1'b1;
        room2_r[rb_index]  <= 1'b0;
      end
      if (report_rec) begin
        enable_r[rec_index_r] <= 1'b0;
        room_r[rec_index_r]   <= 1'b1;
        room2_r[rec_index_r]  <= 1'b0;
      end
      if (report_vs) begin
        enable_r[vs_index_r] <= 1'b0;
        room_r[vs_index_r]   <= 1'b1;
        room2_r[vs_index_r]  <= 1'b0;
      end

      if (i_teardown.valid && in_range(i_teardown.vi)) begin
        enable_r[teardown_index] <= 1'b0;
        room_r[teardown_index]   <= 1'b1;
        room2_r[teardown_index]  <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  a_index_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ctx_enable_rise && rec_valid_r));
  a_rsv_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ctx_enable_rise && vs_valid_r));
  a_ctx_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rb_ctx_write_now && i_rec_take));
  a_tail_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rb_ctx_write && i_publish_valid));
  a_reserve_within_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vs_update |-> vs_used <= (RSV_W'(1) << vs_head_word.log2));
  a_reserve_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rsv_ready);
  a_one_report_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rb_report || rec_report || vs_report) |-> bad_now != '0);

endmodule
