// Message and served-job table, completion events and the packet scheduler.
module kh_tx_msg
  import kh_pkg::*;
  import kh_tx_pkg::*;
#(
    parameter int NUM_VI = LARGE_NUM_VI,
    parameter int NUM_MSG = LARGE_NUM_MSG,
    parameter int NUM_SERVED = LARGE_NUM_SERVED,
    parameter int NUM_RCHUNK = LARGE_NUM_RCHUNK,
    localparam int NUM_ENT = NUM_MSG + NUM_SERVED
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic         [           TIME_W-1:0] i_time,
    input  logic         [       DEADLINE_W-1:0] i_deadline,
    input  kh_teardown_t                         i_teardown,
    input  logic         [             VI_W-1:0] i_td_vi,
    output logic                                 o_td_busy,
    output logic                                 o_err_issue,
    output logic                                 o_err_drop,
    output kh_ecc_rpt_t                          o_ecc,
    input  logic         [           NUM_VI-1:0] i_enable,
    output logic         [$clog2(NUM_MSG+1)-1:0] o_free_count,

    input  logic           i_fetch_valid,
    output logic           o_fetch_ready,
    input  kh_tx_fetched_t i_fetch,

    input  logic           i_job_valid,
    output logic           o_job_ready,
    input  kh_served_job_t i_job,

    // Owner ASID of each served job, read from the context RAM
    output logic              o_look_valid,
    input  logic              i_look_ready,
    output logic [  VI_W-1:0] o_look_vi,
    input  logic              i_look_done,
    input  logic [ASID_W-1:0] i_look_asid,
    input  logic              i_look_bad,

    input  logic       i_resend_valid,
    output logic       o_resend_ready,
    input  kh_resend_t i_resend,

    output logic         o_final_valid,
    input  logic         i_final_ready,
    output kh_final_t    o_final,
    input  logic         i_msg_stop_valid,
    output logic         o_msg_stop_ready,
    input  kh_msg_ref_t  i_msg_stop,
    input  logic         i_msg_done_valid,
    output logic         o_msg_done_ready,
    input  kh_msg_done_t i_msg_done,

    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output kh_cq_rec_t o_rec,

    output logic                       o_plan_valid,
    input  logic                       i_plan_ready,
    output kh_tx_plan_t                o_plan,
    output logic         [ NUM_VC-1:0] o_resend_plan_valid,
    input  logic         [ NUM_VC-1:0] i_resend_plan_ready,
    output kh_tx_plan_t  [ NUM_VC-1:0] o_resend_plan,
    output logic         [NUM_ENT-1:0] o_stop,
    input  logic                       i_event_valid,
    input  kh_tx_event_t               i_event,

    output logic        o_log_valid,
    input  logic        i_log_ready,
    output kh_log_rec_t o_log,
    output logic        o_log_lost
);

  localparam int ENT_W = $clog2(NUM_ENT);
  localparam int MSG_W = $clog2(NUM_MSG);
  localparam int JOB_W = NUM_SERVED > 1 ? $clog2(NUM_SERVED) : 1;

  // ENTRY STATE
  logic       [NUM_ENT-1:0]           alloc;
  logic       [NUM_ENT-1:0][     1:0] kind;
  logic       [NUM_ENT-1:0][    15:0] gen;
  logic       [NUM_ENT-1:0][VI_W-1:0] vi;
  logic       [NUM_ENT-1:0]           imm;
  kh_tx_imm_e [NUM_ENT-1:0]           imm_code;
  logic       [NUM_ENT-1:0]           td;
  logic       [NUM_ENT-1:0]           td_ecc;
  logic       [NUM_ENT-1:0]           ecc;
  logic       [NUM_ENT-1:0]           fault_first;
  logic       [NUM_ENT-1:0]           halted;
  logic       [NUM_ENT-1:0]           work_req;
  logic       [NUM_ENT-1:0]           final_need;
  logic       [NUM_ENT-1:0]           td_free_need;
  logic       [NUM_ENT-1:0]           imm_need;
  logic       [NUM_ENT-1:0]           house_req;
  logic                               ent_td_busy;

  assign o_stop = halted;

  // FREE ENTRY PICKS
  logic               msg_free_valid_r;
  logic [  MSG_W-1:0] msg_free_r;
  logic               fetch_alloc;
  logic               job_alloc;
  logic [    MSG_W:0] free_count_r;

  logic [NUM_MSG-1:0] msg_avail;
  logic               msg_avail_any;
  logic [  MSG_W-1:0] msg_first;

  // The entry taken this cycle is still marked free in the allocation bits
  always_comb begin
    msg_avail = ~alloc[NUM_MSG-1:0];
    if (fetch_alloc) msg_avail[msg_free_r] = 1'b0;
  end

  kh_first_set #(
      .N(NUM_MSG)
  ) u_msg_first (
      .i_req  (msg_avail),
      .o_valid(msg_avail_any),
      .o_index(msg_first)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_free_valid_r <= 1'b0;
      msg_free_r       <= '0;
    end else begin
      msg_free_valid_r <= msg_avail_any;
      msg_free_r       <= msg_first;
    end
  end

  // SERVED JOBS
  logic                     job_free;
  kh_tx_entry_t             job_entry;
  logic         [NUM_W-1:0] job_total;
  logic         [ VI_W-1:0] job_vi;
  logic                     job_td;
  logic                     job_td_ecc;
  logic                     job_busy;
  logic         [JOB_W-1:0] job_free_r;
  logic                     reply_rd_en;
  logic         [JOB_W-1:0] reply_rd_job;
  kh_tx_reply_t             reply;
  logic                     reply_corrected;
  logic                     reply_uncorrectable;

  kh_tx_job #(
      .NUM_VI    (NUM_VI),
      .NUM_SERVED(NUM_SERVED)
  ) u_job (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_teardown       (i_teardown),
      .i_enable         (i_enable),
      .i_job_valid      (i_job_valid),
      .o_job_ready      (o_job_ready),
      .i_job            (i_job),
      .o_look_valid     (o_look_valid),
      .i_look_ready     (i_look_ready),
      .o_look_vi        (o_look_vi),
      .i_look_done      (i_look_done),
      .i_look_asid      (i_look_asid),
      .i_look_bad       (i_look_bad),
      .i_alloc          (alloc[NUM_ENT-1:NUM_MSG]),
      .i_free           (job_free),
      .o_alloc          (job_alloc),
      .o_alloc_job      (job_free_r),
      .o_entry          (job_entry),
      .o_total          (job_total),
      .o_vi             (job_vi),
      .o_td             (job_td),
      .o_td_ecc         (job_td_ecc),
      .o_busy           (job_busy),
      .i_reply_rd_en    (reply_rd_en),
      .i_reply_rd_job   (reply_rd_job),
      .o_reply          (reply),
      .o_reply_corrected(reply_corrected),
      .o_reply_bad      (reply_uncorrectable)
  );

  // Jobs win the table write port because kh_rx is already answered
  assign o_fetch_ready = msg_free_valid_r && !job_alloc;
  assign fetch_alloc   = i_fetch_valid && o_fetch_ready;
  assign o_free_count  = free_count_r;

  // New entry contents
  logic                     bad_desc;
  logic                     fetch_write;
  kh_tx_entry_t             fetch_entry;
  logic         [NUM_W-1:0] fetch_total;
  kh_tx_imm_e               fetch_imm_code;
  logic         [ENT_W-1:0] fetch_ent;
  logic         [ENT_W-1:0] job_ent;
  logic         [      1:0] fetch_kind;
  logic                     fetch_imm;
  logic                     fetch_td;

  always_comb begin
    bad_desc = (i_fetch.opcode != DESC_WRITE && i_fetch.opcode != DESC_READ) ||
        32'(i_fetch.remote_vi) >= NUM_VI || i_fetch.node == 16'hFFFF;
    fetch_write = i_fetch.opcode == DESC_WRITE;
    fetch_imm_code = i_fetch.fault ? IMM_SRC_FAULT : bad_desc ? IMM_BAD_DESC : IMM_OK;

    fetch_entry.cut_va = fetch_write ? i_fetch.remote_va : i_fetch.local_va;
    fetch_entry.other_va = fetch_write ? i_fetch.local_va : i_fetch.remote_va;
    fetch_entry.len = i_fetch.len;
    fetch_entry.node = i_fetch.node;
    fetch_entry.dst_vi = i_fetch.remote_vi;
    fetch_entry.src_vi = i_fetch.vi;
    fetch_entry.pdid = i_fetch.pdid;
    fetch_entry.asid = i_fetch.asid;
    fetch_entry.read_tag = '0;
    fetch_entry.peer_inc = '0;
    fetch_entry.cookie = i_fetch.cookie;
    fetch_entry.desc_index = i_fetch.index;
    fetch_entry.opcode = i_fetch.opcode;
    fetch_entry.alloc_time = '0;
    // The bytes of a faulted descriptor read are not the descriptor, so its record keeps only the
    // index
    if (i_fetch.fault) begin
      fetch_entry.cut_va = '0;
      fetch_entry.other_va = '0;
      fetch_entry.len = '0;
      fetch_entry.node = '0;
      fetch_entry.dst_vi = '0;
      fetch_entry.cookie = '0;
      fetch_entry.opcode = '0;
    end
    if (fetch_write) begin
      fetch_total = NUM_W'(({23'd0, fetch_entry.cut_va[PKT_SHIFT-1:0]} + 33'(i_fetch.len) +
                             33'((1 << PKT_SHIFT) - 1)) >> PKT_SHIFT);
    end else begin
      fetch_total = NUM_W'(({17'd0, fetch_entry.cut_va[CHUNK_SHIFT-1:0]} + 33'(i_fetch.len) +
                             33'((1 << CHUNK_SHIFT) - 1)) >> CHUNK_SHIFT);
    end

    fetch_kind = fetch_write ? EK_WRITE : EK_READ;
    fetch_imm = i_fetch.fault || bad_desc || i_fetch.len == '0;
    fetch_td = i_teardown.valid && i_teardown.vi == i_fetch.vi;

    fetch_ent = ENT_W'(msg_free_r);
    job_ent = ENT_W'(NUM_MSG) + ENT_W'(job_free_r);
  end

  // TABLE RAM
  logic                     table_wr_en;
  logic         [ENT_W-1:0] table_wr_addr;
  kh_tx_entry_t             table_wr_data;
  logic                     table_rd_en;
  logic         [ENT_W-1:0] table_rd_addr;
  kh_tx_entry_t             table_rd_data;

  assign table_wr_en   = job_alloc || fetch_alloc;
  assign table_wr_addr = job_alloc ? job_ent : fetch_ent;

  // Resends of an earlier occupant of the entry are told apart by this time
  always_comb begin
    table_wr_data = job_alloc ? job_entry : fetch_entry;
    table_wr_data.alloc_time = i_time;
  end

  // verilator lint_off UNUSEDSIGNAL
  logic table_rd_valid;  // every read is paired with its stage 1 item
  // verilator lint_on UNUSEDSIGNAL
  logic table_corrected;
  logic table_uncorrectable;

  kh_ram_ecc_1r1w #(
      .DEPTH  (NUM_ENT),
      .DATA_W ($bits(kh_tx_entry_t)),
      .OUT_REG(1'b0)
  ) u_table (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (table_wr_en),
      .i_wr_addr          (table_wr_addr),
      .i_wr_data          (table_wr_data),
      .i_rd_en            (table_rd_en),
      .i_rd_addr          (table_rd_addr),
      .o_rd_valid         (table_rd_valid),
      .o_rd_data          (table_rd_data),
      .o_err_corrected    (table_corrected),
      .o_err_uncorrectable(table_uncorrectable)
  );

  // Table ECC. A cancel does not use the word, and a word that failed once is not counted again.
  // A READ_ERR is built from the reply word and falls back to the table word only when the
  // reply word fails, so the table word is checked for it only then.
  logic                     s1_check_r;
  logic                     s1_known_r;
  logic                     s1_err_r;
  logic         [ENT_W-1:0] s1_entry_r;
  logic         [ VI_W-1:0] s1_vi_r;
  logic                     reply_used;
  logic                     reply_bad;
  logic                     reply_fixed;
  logic                     table_used;
  logic                     table_bad;
  logic                     table_fixed;
  logic                     entry_bad;
  kh_tx_entry_t             s1_entry;

  assign reply_used = s1_check_r && s1_err_r;
  assign reply_bad = reply_used && reply_uncorrectable;
  assign reply_fixed = reply_used && reply_corrected;
  assign table_used = s1_check_r && !s1_known_r && (!s1_err_r || reply_uncorrectable);
  assign table_bad = table_used && table_uncorrectable;
  assign table_fixed = table_used && table_corrected;
  assign entry_bad   = s1_check_r && (s1_known_r || table_uncorrectable) &&
      (!s1_err_r || reply_uncorrectable);

  always_comb begin
    s1_entry = table_rd_data;
    if (s1_err_r && !reply_uncorrectable) begin
      s1_entry          = '0;
      s1_entry.node     = reply.node;
      s1_entry.dst_vi   = reply.peer_vi;
      s1_entry.src_vi   = s1_vi_r;
      s1_entry.pdid     = reply.pdid;
      s1_entry.read_tag = reply.read_tag;
      s1_entry.peer_inc = reply.peer_inc;
      s1_entry.opcode   = OP_READ_RESP;
    end
  end

  // DEADLINES
  logic                      sched_done_valid;
  logic                      sched_done_ready;
  kh_msg_done_t              sched_done;
  logic                      dead_corrected;
  logic                      dead_bad;
  logic         [ ENT_W-1:0] dead_bad_ent;

  // SCHEDULER
  logic                      stale;
  logic         [ ENT_W-1:0] stale_ent;
  logic                      drop;
  logic         [ ENT_W-1:0] drop_ent;
  logic                      s0_valid;
  kh_tx_item_t               s0_item;
  logic                      credit_ok;
  logic         [NUM_VC-1:0] resend_credit_ok;
  logic                      free_en;
  logic         [ ENT_W-1:0] free_ent;
  logic         [ ENT_W-1:0] work_ent;
  logic                      work_take;
  logic         [ NUM_W-1:0] work_number;
  logic         [ ENT_W-1:0] house_ent;
  logic                      final_load;
  logic         [ NUM_W-1:0] house_launched;
  logic         [ ENT_W-1:0] resend_ent;
  logic                      resend_take;

  kh_tx_sched #(
      .NUM_MSG   (NUM_MSG),
      .NUM_SERVED(NUM_SERVED),
      .NUM_RCHUNK(NUM_RCHUNK)
  ) u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_time            (i_time),
      .i_alloc           (alloc),
      .i_kind            (kind),
      .i_gen             (gen),
      .i_vi              (vi),
      .i_imm             (imm),
      .i_imm_code        (imm_code),
      .i_td              (td),
      .i_td_ecc          (td_ecc),
      .i_ecc             (ecc),
      .i_fault_first     (fault_first),
      .i_halted          (halted),
      .i_work_req        (work_req),
      .i_final_need      (final_need),
      .i_td_free_need    (td_free_need),
      .i_imm_need        (imm_need),
      .i_house_req       (house_req),
      .o_free            (free_en),
      .o_free_ent        (free_ent),
      .o_work_ent        (work_ent),
      .o_work_take       (work_take),
      .i_work_number     (work_number),
      .o_house_ent       (house_ent),
      .o_final_load      (final_load),
      .i_house_launched  (house_launched),
      .o_resend_ent      (resend_ent),
      .o_resend_take     (resend_take),
      .i_resend_valid    (i_resend_valid),
      .o_resend_ready    (o_resend_ready),
      .i_resend          (i_resend),
      .i_msg_done_valid  (sched_done_valid),
      .o_msg_done_ready  (sched_done_ready),
      .i_msg_done        (sched_done),
      .o_final_valid     (o_final_valid),
      .i_final_ready     (i_final_ready),
      .o_final           (o_final),
      .i_event_valid     (i_event_valid),
      .i_event           (i_event),
      .i_table_bad       (table_bad),
      .i_table_ent       (s1_entry_r),
      .i_credit_ok       (credit_ok),
      .i_resend_credit_ok(resend_credit_ok),
      .o_item_valid      (s0_valid),
      .o_item            (s0_item)
  );

  // The deadline starts when kh_rel takes the final count
  kh_tx_dead #(
      .NUM_ENT(NUM_ENT)
  ) u_dead (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tick           (i_time[TIME_W-1:TICK_SHIFT]),
      .i_deadline       (i_deadline),
      .i_arm            (o_final_valid && i_final_ready),
      .i_arm_ent        (ENT_W'(o_final.slot)),
      .i_arm_gen        (o_final.gen),
      .i_alloc_valid    (fetch_alloc),
      .i_alloc_ent      (fetch_ent),
      .i_job_alloc_valid(job_alloc),
      .i_job_alloc_ent  (job_ent),
      .i_free           (free_en),
      .i_free_ent       (free_ent),
      .i_alloc          (alloc),
      .i_td             (td),
      .i_gen            (gen),
      .i_done_valid     (i_msg_done_valid),
      .o_done_ready     (o_msg_done_ready),
      .i_done           (i_msg_done),
      .o_done_valid     (sched_done_valid),
      .i_done_ready     (sched_done_ready),
      .o_done           (sched_done),
      .o_corrected      (dead_corrected),
      .o_bad            (dead_bad),
      .o_bad_ent        (dead_bad_ent)
  );

  assign job_free         = free_en && 32'(free_ent) >= NUM_MSG;
  assign o_err_issue      = s0_valid && s0_item.kind == IT_ERR;
  assign table_rd_en      = s0_valid;
  assign table_rd_addr    = ENT_W'(s0_item.entry);
  assign reply_rd_en      = s0_valid && s0_item.kind == IT_ERR;
  assign reply_rd_job     = JOB_W'(ENT_W'(s0_item.entry) - ENT_W'(NUM_MSG));
  assign o_msg_stop_ready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_check_r <= 1'b0;
    end else begin
      s1_check_r <= s0_valid && s0_item.kind != IT_CANCEL;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_known_r <= s0_item.ecc_known;
    s1_err_r   <= s0_item.kind == IT_ERR;
    s1_entry_r <= ENT_W'(s0_item.entry);
    s1_vi_r    <= s0_item.vi;
  end

  // Only the fields that can change are registered, so no report flop holds a constant
  localparam int REPORT_IDX_W = MSG_W > JOB_W ? MSG_W : JOB_W;

  logic [   ECC_CNT_W-1:0] report_corrected_r;
  logic [   ECC_CNT_W-1:0] report_uncorrected_r;
  logic                    report_job_r;
  logic [REPORT_IDX_W-1:0] report_index_r;
  logic                    report_dead_r;  // only the deadline word failed
  logic [       ENT_W-1:0] report_dead_ent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_corrected_r   <= '0;
      report_uncorrected_r <= '0;
      report_job_r         <= 1'b0;
      report_index_r       <= '0;
      report_dead_r        <= 1'b0;
      report_dead_ent_r    <= '0;
    end else begin
      report_corrected_r <= ECC_CNT_W'(table_fixed) + ECC_CNT_W'(reply_fixed) +
          ECC_CNT_W'(dead_corrected);
      report_uncorrected_r <= ECC_CNT_W'(table_bad) + ECC_CNT_W'(reply_bad) + ECC_CNT_W'(dead_bad);
      report_dead_r <= dead_bad && !table_bad && !reply_bad;
      report_dead_ent_r <= dead_bad_ent;
      report_job_r <= 32'(s1_entry_r) >= NUM_MSG;
      report_index_r       <= 32'(s1_entry_r) < NUM_MSG ? REPORT_IDX_W'(s1_entry_r) :
          REPORT_IDX_W'(s1_entry_r - ENT_W'(NUM_MSG));
    end
  end

  always_comb begin
    o_ecc             = '0;
    o_ecc.corrected   = report_corrected_r;
    o_ecc.uncorrected = report_uncorrected_r;
    if (report_dead_r) begin
      o_ecc.ram   = ECC_RAM_TX_DEAD;
      o_ecc.index = ECC_INDEX_W'(report_dead_ent_r);
    end else if (report_uncorrected_r != '0) begin
      o_ecc.ram   = report_job_r ? ECC_RAM_TX_JOB : ECC_RAM_TX_MSG;
      o_ecc.index = ECC_INDEX_W'(report_index_r);
    end
  end

  // ENTRY TABLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= (MSG_W + 1)'(NUM_MSG);
    end else begin
      free_count_r <= free_count_r - (MSG_W + 1)'(fetch_alloc) +
          (MSG_W + 1)'(free_en && 32'(free_ent) < NUM_MSG);
    end
  end

  kh_tx_ent #(
      .NUM_MSG   (NUM_MSG),
      .NUM_SERVED(NUM_SERVED)
  ) u_ent (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fetch_alloc   (fetch_alloc),
      .i_fetch_msg     (msg_free_r),
      .i_fetch_kind    (fetch_kind),
      .i_fetch_vi      (i_fetch.vi),
      .i_fetch_total   (fetch_total),
      .i_fetch_imm     (fetch_imm),
      .i_fetch_imm_code(fetch_imm_code),
      .i_fetch_td      (fetch_td),
      .i_job_alloc     (job_alloc),
      .i_job           (job_free_r),
      .i_job_vi        (job_vi),
      .i_job_total     (job_total),
      .i_job_td        (job_td),
      .i_job_td_ecc    (job_td_ecc),
      .i_free          (free_en),
      .i_free_ent      (free_ent),
      .i_work_ent      (work_ent),
      .i_work_take     (work_take),
      .o_work_number   (work_number),
      .i_house_ent     (house_ent),
      .i_final_load    (final_load),
      .o_house_launched(house_launched),
      .i_resend_ent    (resend_ent),
      .i_resend_take   (resend_take),
      .i_drop          (drop),
      .i_drop_ent      (drop_ent),
      .i_stale         (stale),
      .i_stale_ent     (stale_ent),
      .i_ecc_bad       (table_bad),
      .i_ecc_ent       (s1_entry_r),
      .i_stop_valid    (i_msg_stop_valid),
      .i_stop          (i_msg_stop),
      .i_event_valid   (i_event_valid),
      .i_event         (i_event),
      .i_teardown      (i_teardown),
      .i_td_vi         (i_td_vi),
      .o_td_busy       (ent_td_busy),
      .o_alloc         (alloc),
      .o_kind          (kind),
      .o_gen           (gen),
      .o_vi            (vi),
      .o_imm           (imm),
      .o_imm_code      (imm_code),
      .o_td            (td),
      .o_td_ecc        (td_ecc),
      .o_ecc           (ecc),
      .o_fault_first   (fault_first),
      .o_halted        (halted),
      .o_work_req      (work_req),
      .o_final_need    (final_need),
      .o_td_free_need  (td_free_need),
      .o_imm_need      (imm_need),
      .o_house_req     (house_req)
  );

  // PLAN STAGES AND OUTPUT QUEUES
  logic plan_busy;

  kh_tx_plan #(
      .NUM_VI    (NUM_VI),
      .NUM_ENT   (NUM_ENT),
      .NUM_RCHUNK(NUM_RCHUNK)
  ) u_plan (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_item_valid       (s0_valid),
      .i_item             (s0_item),
      .i_entry            (s1_entry),
      .i_entry_bad        (entry_bad),
      .o_err_drop         (o_err_drop),
      .o_credit_ok        (credit_ok),
      .o_resend_credit_ok (resend_credit_ok),
      .o_busy             (plan_busy),
      .o_stale            (stale),
      .o_stale_ent        (stale_ent),
      .o_drop             (drop),
      .o_drop_ent         (drop_ent),
      .o_plan_valid       (o_plan_valid),
      .i_plan_ready       (i_plan_ready),
      .o_plan             (o_plan),
      .o_resend_plan_valid(o_resend_plan_valid),
      .i_resend_plan_ready(i_resend_plan_ready),
      .o_resend_plan      (o_resend_plan),
      .o_rec_valid        (o_rec_valid),
      .i_rec_ready        (i_rec_ready),
      .o_rec              (o_rec),
      .o_log_valid        (o_log_valid),
      .i_log_ready        (i_log_ready),
      .o_log              (o_log),
      .o_log_lost         (o_log_lost)
  );

  // TEARDOWN
  assign o_td_busy = plan_busy || job_busy || ent_td_busy;

  // ASSERTIONS
  a_fetch_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_alloc |-> msg_free_valid_r);
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_count_r) <= NUM_MSG);

endmodule
